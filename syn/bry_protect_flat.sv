// bry_protect with flat ports for layout

module bry_protect_flat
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
    output logic [            HalfW-1:0] tx_out_bytes,
    // Receive halves from bry_lsm
    input  logic                         rx_in_valid,
    input  logic                         rx_in_half,
    input  logic [            HalfW-1:0] rx_in_bytes,
    // Checked rows to bry_reorder
    output logic                         rx_out_valid,
    output logic                         rx_out_row,
    output logic [$bits(flit_hdr_t)-1:0] rx_out_hdr,
    output logic [             RowW-1:0] rx_out_slots,
    // Events
    output logic                         evt_fec_flit,
    output logic                         evt_fec_bad,
    output logic [                  1:0] evt_fec_corrected
);

  bry_flit_if tx_in ();
  bry_wire_if tx_out ();
  bry_wire_if rx_in ();
  bry_flit_if rx_out ();
  bry_event_if evt ();

  // Inputs to the interfaces
  assign tx_in.valid = tx_in_valid;
  assign tx_in.row = tx_in_row;
  assign tx_in.hdr = flit_hdr_t'(tx_in_hdr);
  assign tx_in.slots = tx_in_slots;
  assign rx_in.valid = rx_in_valid;
  assign rx_in.half = rx_in_half;
  assign rx_in.bytes = rx_in_bytes;

  // Outputs from the interfaces
  assign tx_out_valid = tx_out.valid;
  assign tx_out_half = tx_out.half;
  assign tx_out_bytes = tx_out.bytes;
  assign rx_out_valid = rx_out.valid;
  assign rx_out_row = rx_out.row;
  assign rx_out_hdr = rx_out.hdr;
  assign rx_out_slots = rx_out.slots;
  assign evt_fec_flit = evt.fec_flit;
  assign evt_fec_bad = evt.fec_bad;
  assign evt_fec_corrected = evt.fec_corrected;

  bry_protect u_protect (
      .clk   (clk),
      .rst_n (rst_n),
      .tx_in (tx_in),
      .tx_out(tx_out),
      .rx_in (rx_in),
      .rx_out(rx_out),
      .evt   (evt)
  );

endmodule
