// Link credit bound checker

module bry_link_credit_sva #(
    parameter string Name = "link",
    parameter int unsigned RBufBeats = bry_pkg::RBufBeats,
    parameter int unsigned WBufBeats = bry_pkg::WBufBeats,
    parameter int unsigned QueueDepth = bry_pkg::QueueDepth
) (
    input logic                                               clk,
    input logic                                               send_rst_n,
    input logic                                               send_clear,
    input logic                                               recv_rst_n,
    input logic                                               recv_clear,
    input logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] in_use,
    input logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] held
);

  import bry_pkg::*;

  localparam int unsigned PoolW = CreditW + 1;
  localparam logic [Channels-1:0][PoolW-1:0] Pool = {
    PoolW'(QueueDepth), PoolW'(QueueDepth), PoolW'(QueueDepth), PoolW'(WBufBeats), PoolW'(RBufBeats)
  };

  // Skip the checks from a clear of one side until the other side has cleared too, because the
  // far buffer keeps its entries until its own clear
  logic send_fresh;
  logic recv_fresh;
  logic send_done_q;
  logic recv_done_q;
  logic checking;

  assign send_fresh = !send_rst_n || send_clear;
  assign recv_fresh = !recv_rst_n || recv_clear;
  assign checking   = send_rst_n && recv_rst_n && !send_done_q && !recv_done_q;

  always_ff @(posedge clk) begin
    if ((send_fresh || send_done_q) && (recv_fresh || recv_done_q)) begin
      send_done_q <= 1'b0;
      recv_done_q <= 1'b0;
    end else begin
      send_done_q <= send_done_q || send_fresh;
      recv_done_q <= recv_done_q || recv_fresh;
    end
  end

  for (genvar ch = 0; ch < Channels; ch++) begin : g_ch
    a_in_use_bound :
    assert property (@(posedge clk) disable iff (!checking) {1'b0, in_use[ch]} <= Pool[ch])
    else $error("%s: channel %0d has %0d credits in use, pool %0d", Name, ch, in_use[ch], Pool[ch]);

    a_held_bound :
    assert property (@(posedge clk) disable iff (!checking) held[ch] <= in_use[ch])
    else
      $error(
          "%s: channel %0d far buffer holds %0d, sender counts %0d in use",
          Name,
          ch,
          held[ch],
          in_use[ch]
      );

    c_pool_full :
    cover property (@(posedge clk) disable iff (!checking) {1'b0, in_use[ch]} == Pool[ch]);
  end

endmodule

// Check both directions of the two-instance testbench
bind bry_tb_top bry_link_credit_sva #(
    .Name("A to B")
) u_credit_ab_sva (
    .clk(clk),
    .send_rst_n(u_a.rst_n),
    .send_clear(u_a.link.clear),
    .recv_rst_n(u_b.rst_n),
    .recv_clear(u_b.link.clear),
    .in_use(u_a.u_pack.in_use),
    .held({
      bry_pkg::CreditW'(u_b.u_unpack.b_count),
      bry_pkg::CreditW'(u_b.u_unpack.ar_count),
      bry_pkg::CreditW'(u_b.u_unpack.aw_count),
      bry_pkg::CreditW'(u_b.u_unpack.w_count),
      bry_pkg::CreditW'(u_b.u_unpack.r_count)
    })
);

bind bry_tb_top bry_link_credit_sva #(
    .Name("B to A")
) u_credit_ba_sva (
    .clk(clk),
    .send_rst_n(u_b.rst_n),
    .send_clear(u_b.link.clear),
    .recv_rst_n(u_a.rst_n),
    .recv_clear(u_a.link.clear),
    .in_use(u_b.u_pack.in_use),
    .held({
      bry_pkg::CreditW'(u_a.u_unpack.b_count),
      bry_pkg::CreditW'(u_a.u_unpack.ar_count),
      bry_pkg::CreditW'(u_a.u_unpack.aw_count),
      bry_pkg::CreditW'(u_a.u_unpack.w_count),
      bry_pkg::CreditW'(u_a.u_unpack.r_count)
    })
);
