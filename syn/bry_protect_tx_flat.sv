// bry_protect transmit half with flat ports for layout

module bry_protect_tx_flat
  import bry_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Sequenced rows from bry_replay
    input  logic                         tx_in_valid,
    input  logic                         tx_in_row,
    input  logic [$bits(flit_hdr_t)-1:0] tx_in_hdr,
    input  logic [             RowW-1:0] tx_in_slots,
    // Transmit halves to bry_lsm
    output logic                         tx_out_valid,
    output logic                         tx_out_half,
    output logic [            HalfW-1:0] tx_out_bytes
);

  bry_flit_if tx_in ();
  bry_wire_if tx_out ();

  // Inputs to the interfaces
  assign tx_in.valid = tx_in_valid;
  assign tx_in.row = tx_in_row;
  assign tx_in.hdr = flit_hdr_t'(tx_in_hdr);
  assign tx_in.slots = tx_in_slots;

  // Outputs from the interfaces
  assign tx_out_valid = tx_out.valid;
  assign tx_out_half = tx_out.half;
  assign tx_out_bytes = tx_out.bytes;

  bry_protect_tx u_tx (
      .clk   (clk),
      .rst_n (rst_n),
      .tx_in (tx_in),
      .tx_out(tx_out)
  );

endmodule
