// Outstanding table invariants

module bry_axi_sub_order_sva #(
    parameter int unsigned Entries = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic [Entries-1:0] rx_match,
    input logic               engine_busy_q,
    input logic [Entries-1:0] engine_sel_q,
    input logic [Entries-1:0] valid_q,
    input logic [Entries-1:0] local_q,
    input logic [Entries-1:0] head,
    input logic [Entries-1:0] ready_mask,
    input logic               alloc,
    input logic               full,
    input logic               free_any,
    input logic [Entries-1:0] engine_id_eq,
    input logic               rx_valid,
    input logic [Entries-1:0] rx_id_eq
);

  // Check table invariants
  a_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_match));
  a_engine_entry :
  assert property (@(posedge clk) disable iff (!rst_n) engine_busy_q |-> $onehot(
      engine_sel_q & valid_q & local_q & head & ready_mask
  ));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !full && free_any);
  a_one_head_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) engine_busy_q |-> $onehot(
      valid_q & head & engine_id_eq
  ));
  // A receive head belongs to a remote entry that may answer
  a_rx_known_id :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rx_valid |-> |(valid_q & ~local_q & ready_mask & rx_id_eq));

endmodule

bind bry_axi_sub_order bry_axi_sub_order_sva #(
    .Entries(Entries)
) u_order_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .rx_match     (rx_match),
    .engine_busy_q(engine_busy_q),
    .engine_sel_q (engine_sel_q),
    .valid_q      (valid_q),
    .local_q      (local_q),
    .head         (head),
    .ready_mask   (ready_mask),
    .alloc        (alloc),
    .full         (full),
    .free_any     (free_any),
    .engine_id_eq (engine_id_eq),
    .rx_valid     (rx_valid),
    .rx_id_eq     (rx_id_eq)
);
