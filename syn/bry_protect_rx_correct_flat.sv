// bry_protect_rx error location and correction for layout on its own

module bry_protect_rx_correct_flat
  import bry_pkg::*;
  import bry_fec_pkg::*;
#(
    localparam int unsigned CountW = $clog2(Codewords + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Assembled flit from the syndrome stage
    input  logic                   syndrome_valid,
    input  logic                   syndrome_missing,
    input  logic [  SyndromeW-1:0] syndrome,
    input  logic [CheckedBits-1:0] received,
    // Corrected flit to the check stage
    output logic                   fixed_valid,
    output logic                   fixed_bad,
    output logic [     CountW-1:0] fixed_count,
    output logic [CheckedBits-1:0] fixed
);

  bry_protect_rx_correct u_correct (
      .clk             (clk),
      .rst_n           (rst_n),
      .syndrome_valid  (syndrome_valid),
      .syndrome_missing(syndrome_missing),
      .syndrome        (syndrome),
      .received        (received),
      .fixed_valid     (fixed_valid),
      .fixed_bad       (fixed_bad),
      .fixed_count     (fixed_count),
      .fixed           (fixed)
  );

endmodule
