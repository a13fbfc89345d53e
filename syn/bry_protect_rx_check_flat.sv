// bry_protect_rx CRC check and output rows for layout on its own

module bry_protect_rx_check_flat
  import bry_pkg::*;
  import bry_fec_pkg::*;
#(
    localparam int unsigned CountW = $clog2(Codewords + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Corrected flit from the correct stage
    input  logic                         fixed_valid,
    input  logic                         fixed_bad,
    input  logic [           CountW-1:0] fixed_count,
    input  logic [      CheckedBits-1:0] fixed,
    // Checked rows to bry_reorder
    output logic                         out_valid,
    output logic                         out_row,
    output logic [$bits(flit_hdr_t)-1:0] out_hdr,
    output logic [             RowW-1:0] out_slots,
    // Events
    output logic                         fec_flit,
    output logic                         fec_bad,
    output logic [           CountW-1:0] fec_corrected
);

  bry_protect_rx_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .fixed_valid  (fixed_valid),
      .fixed_bad    (fixed_bad),
      .fixed_count  (fixed_count),
      .fixed        (fixed),
      .out_valid    (out_valid),
      .out_row      (out_row),
      .out_hdr      (out_hdr),
      .out_slots    (out_slots),
      .fec_flit     (fec_flit),
      .fec_bad      (fec_bad),
      .fec_corrected(fec_corrected)
  );

endmodule
