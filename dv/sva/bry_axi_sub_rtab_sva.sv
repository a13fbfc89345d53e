// Read table RLAST check

module bry_axi_sub_rtab_sva (
    input logic clk,
    input logic rst_n,
    input logic r_rx_valid,
    input logic r_rx_ready,
    input logic r_rx_side_last,
    input logic rx_last
);

  // RLAST of a remote beat agrees with the beat count
  a_rx_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_rx_valid && r_rx_ready |-> r_rx_side_last == rx_last);

endmodule

bind bry_axi_sub_rtab bry_axi_sub_rtab_sva u_rtab_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .r_rx_valid    (r_rx.valid),
    .r_rx_ready    (r_rx.ready),
    .r_rx_side_last(r_rx.side.last),
    .rx_last       (rx_last)
);
