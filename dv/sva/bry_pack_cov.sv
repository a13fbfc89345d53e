// Packer cover points

module bry_pack_cov #(
    parameter int unsigned RBufBeats  = 512,
    parameter int unsigned WBufBeats  = 512,
    parameter int unsigned QueueDepth = 64
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               issue,
    input logic                                               take_r,
    input logic                                               take_w,
    input logic                                               take_aw,
    input logic                                               take_ar,
    input logic                                               take_b,
    input logic [                  1:0]                       r_beats,
    input logic [                  1:0]                       w_beats,
    input logic [bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] in_use
);

  import bry_pkg::*;

  localparam int unsigned PoolW = CreditW + 1;

  logic r_msg;
  logic w_msg;

  assign r_msg = issue && take_r;
  assign w_msg = issue && take_w;

  // Every credit pool at zero
  c_pool_zero_r :
  cover property (@(posedge clk) disable iff (!rst_n) PoolW'(in_use[ChR]) == PoolW'(RBufBeats));
  c_pool_zero_w :
  cover property (@(posedge clk) disable iff (!rst_n) PoolW'(in_use[ChW]) == PoolW'(WBufBeats));
  c_pool_zero_aw :
  cover property (@(posedge clk) disable iff (!rst_n) PoolW'(in_use[ChAw]) == PoolW'(QueueDepth));
  c_pool_zero_ar :
  cover property (@(posedge clk) disable iff (!rst_n) PoolW'(in_use[ChAr]) == PoolW'(QueueDepth));
  c_pool_zero_b :
  cover property (@(posedge clk) disable iff (!rst_n) PoolW'(in_use[ChB]) == PoolW'(QueueDepth));

  // Every message length
  c_msg_r1 :
  cover property (@(posedge clk) disable iff (!rst_n) r_msg && r_beats == 2'd0);
  c_msg_r2 :
  cover property (@(posedge clk) disable iff (!rst_n) r_msg && r_beats == 2'd1);
  c_msg_r3 :
  cover property (@(posedge clk) disable iff (!rst_n) r_msg && r_beats == 2'd2);
  c_msg_r4 :
  cover property (@(posedge clk) disable iff (!rst_n) r_msg && r_beats == 2'd3);
  c_msg_w1 :
  cover property (@(posedge clk) disable iff (!rst_n) w_msg && w_beats == 2'd0);
  c_msg_w2 :
  cover property (@(posedge clk) disable iff (!rst_n) w_msg && w_beats == 2'd1);
  c_msg_w3 :
  cover property (@(posedge clk) disable iff (!rst_n) w_msg && w_beats == 2'd2);
  c_msg_w4 :
  cover property (@(posedge clk) disable iff (!rst_n) w_msg && w_beats == 2'd3);
  c_msg_aw :
  cover property (@(posedge clk) disable iff (!rst_n) issue && take_aw);
  c_msg_ar :
  cover property (@(posedge clk) disable iff (!rst_n) issue && take_ar);
  c_msg_b :
  cover property (@(posedge clk) disable iff (!rst_n) issue && take_b);

endmodule

bind bry_pack bry_pack_cov #(
    .RBufBeats (RBufBeats),
    .WBufBeats (WBufBeats),
    .QueueDepth(QueueDepth)
) u_pack_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .issue  (issue),
    .take_r (take_r),
    .take_w (take_w),
    .take_aw(take_aw),
    .take_ar(take_ar),
    .take_b (take_b),
    .r_beats(u_select.r_hdr_new.beats),
    .w_beats(u_select.w_hdr_new.beats),
    .in_use (in_use)
);
