// Manager port list bounds

module bry_axi_mgr_bounds_sva #(
    parameter  int unsigned MaxOutstanding = 64,
    parameter  int unsigned RStageDepth    = 64,
    parameter  int unsigned BStageDepth    = 4,
    localparam int unsigned OwedW          = $clog2(2 * MaxOutstanding + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             len_push,
    input logic                             len_in_ready,
    input logic                             r_push,
    input logic                             r_full,
    input logic [$clog2(RStageDepth+1)-1:0] r_count,
    input logic [$clog2(BStageDepth+1)-1:0] b_count,
    input logic [                OwedW-1:0] reads_owed_q,
    input logic [                OwedW-1:0] writes_owed_q
);

  // Keep the internal lists within bounds
  a_len_room :
  assert property (@(posedge clk) disable iff (!rst_n) len_push |-> len_in_ready);
  a_r_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_push |-> !r_full);
  a_r_count :
  assert property (@(posedge clk) disable iff (!rst_n) r_count <= ($clog2(
      RStageDepth + 1
  ))'(RStageDepth));
  a_b_count :
  assert property (@(posedge clk) disable iff (!rst_n) b_count <= ($clog2(
      BStageDepth + 1
  ))'(BStageDepth));
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reads_owed_q < OwedW'(2 * MaxOutstanding)) && (writes_owed_q < OwedW'(2 * MaxOutstanding)));

endmodule

bind bry_axi_mgr bry_axi_mgr_bounds_sva #(
    .MaxOutstanding(MaxOutstanding),
    .RStageDepth   (RStageDepth),
    .BStageDepth   (BStageDepth)
) u_bounds_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .len_push     (len_push),
    .len_in_ready (len_in_ready),
    .r_push       (r_push),
    .r_full       (r_full),
    .r_count      (r_count),
    .b_count      (b_count),
    .reads_owed_q (reads_owed_q),
    .writes_owed_q(writes_owed_q)
);
