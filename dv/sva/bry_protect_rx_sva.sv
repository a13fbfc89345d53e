// Receive protection row spacing

module bry_protect_rx_sva (
    input logic clk,
    input logic rst_n,
    input logic check_valid,
    input logic row1_pending
);

  // A flit never ends in the cycle after a whole flit, so row 1 never meets the next check
  a_rows_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(check_valid && row1_pending));

endmodule

bind bry_protect_rx_check bry_protect_rx_sva u_rx_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .check_valid (check_valid),
    .row1_pending(row1_pending)
);
