// Write table order checks

module bry_axi_sub_wtab_sva #(
    parameter  int unsigned Entries = 64,
    localparam int unsigned IndexW  = $clog2(Entries)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc,
    input logic               order_in_ready,
    input logic               order_valid,
    input logic [ IndexW-1:0] order_index,
    input logic [Entries-1:0] valid,
    input logic [Entries-1:0] wlast_seen_q
);

  // The W order queue never overflows
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> order_in_ready);
  // W bursts belong to a live entry whose WLAST is still due
  a_w_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_valid |-> valid[order_index] && !wlast_seen_q[order_index]);

endmodule

bind bry_axi_sub_wtab bry_axi_sub_wtab_sva #(
    .Entries(Entries)
) u_wtab_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc         (alloc),
    .order_in_ready(order_in_ready),
    .order_valid   (order_valid),
    .order_index   (order_index),
    .valid         (valid),
    .wlast_seen_q  (wlast_seen_q)
);
