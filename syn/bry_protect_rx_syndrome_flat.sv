// bry_protect_rx flit assembly and syndromes for layout on its own

module bry_protect_rx_syndrome_flat
  import bry_pkg::*;
  import bry_fec_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Receive halves from bry_lsm
    input  logic                   rx_valid,
    input  logic                   rx_half,
    input  logic [      HalfW-1:0] rx_bytes,
    // Assembled flit to the correct stage
    output logic                   syndrome_valid,
    output logic                   syndrome_missing,
    output logic [  SyndromeW-1:0] syndrome,
    output logic [CheckedBits-1:0] received
);

  bry_protect_rx_syndrome u_syndrome (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid),
      .rx_half         (rx_half),
      .rx_bytes        (rx_bytes),
      .syndrome_valid  (syndrome_valid),
      .syndrome_missing(syndrome_missing),
      .syndrome        (syndrome),
      .received        (received)
  );

endmodule
