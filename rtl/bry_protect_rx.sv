// Flit protection, receive side

module bry_protect_rx
  import bry_pkg::*;
  import bry_fec_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          bry_wire_if.dst      rx_in,
          bry_flit_if.src      rx_out,
          bry_event_if.protect evt
);

  localparam int unsigned CountW = $clog2(Codewords + 1);

  // Syndrome stage
  logic                   syndrome_valid;
  logic                   syndrome_missing;
  logic [  SyndromeW-1:0] syndrome;
  logic [CheckedBits-1:0] received;

  // Correct stage
  logic                   fixed_valid;
  logic                   fixed_bad;
  logic [     CountW-1:0] fixed_count;
  logic [CheckedBits-1:0] fixed;

  // Assemble the flit and its syndromes
  bry_protect_rx_syndrome u_syndrome (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_in.valid),
      .rx_half         (rx_in.half),
      .rx_bytes        (rx_in.bytes),
      .syndrome_valid  (syndrome_valid),
      .syndrome_missing(syndrome_missing),
      .syndrome        (syndrome),
      .received        (received)
  );

  // Locate and correct one byte per codeword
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

  // Check the CRC and present the rows
  bry_protect_rx_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .fixed_valid  (fixed_valid),
      .fixed_bad    (fixed_bad),
      .fixed_count  (fixed_count),
      .fixed        (fixed),
      .out_valid    (rx_out.valid),
      .out_row      (rx_out.row),
      .out_hdr      (rx_out.hdr),
      .out_slots    (rx_out.slots),
      .fec_flit     (evt.fec_flit),
      .fec_bad      (evt.fec_bad),
      .fec_corrected(evt.fec_corrected)
  );

endmodule
