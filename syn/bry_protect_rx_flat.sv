// bry_protect receive half with flat ports for layout

module bry_protect_rx_flat
  import bry_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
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

  bry_wire_if rx_in ();
  bry_flit_if rx_out ();
  bry_event_if evt ();

  // Inputs to the interfaces
  assign rx_in.valid = rx_in_valid;
  assign rx_in.half = rx_in_half;
  assign rx_in.bytes = rx_in_bytes;

  // Outputs from the interfaces
  assign rx_out_valid = rx_out.valid;
  assign rx_out_row = rx_out.row;
  assign rx_out_hdr = rx_out.hdr;
  assign rx_out_slots = rx_out.slots;
  assign evt_fec_flit = evt.fec_flit;
  assign evt_fec_bad = evt.fec_bad;
  assign evt_fec_corrected = evt.fec_corrected;

  bry_protect_rx u_rx (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_in (rx_in),
      .rx_out(rx_out),
      .evt   (evt)
  );

endmodule
