// Subordinate port illegal-burst pulse bound

module bry_axi_sub_owed_sva #(
    parameter  int unsigned MaxOutstanding = 64,
    localparam int unsigned OwedW          = $clog2(2 * MaxOutstanding + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [OwedW-1:0] illegal_owed_q
);

  // Owed pulses stay below the counter range
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) illegal_owed_q < OwedW'(2 * MaxOutstanding));

endmodule

bind bry_axi_sub bry_axi_sub_owed_sva #(
    .MaxOutstanding(MaxOutstanding)
) u_owed_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .illegal_owed_q(illegal_owed_q)
);
