// Flat-port shell for bry_protect_rx

module bry_protect_rx_eq
  import bry_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rx_valid,
    input  logic                  rx_half,
    input  logic      [HalfW-1:0] rx_bytes,
    output logic                  out_valid,
    output logic                  out_row,
    output flit_hdr_t             out_hdr,
    output logic      [ RowW-1:0] out_slots,
    output logic                  fec_flit,
    output logic                  fec_bad,
    output logic      [      1:0] fec_corrected
);

  bry_wire_if rx_in ();
  bry_flit_if rx_out ();
  bry_event_if evt ();

  // Drive the input side
  assign rx_in.valid = rx_valid;
  assign rx_in.half  = rx_half;
  assign rx_in.bytes = rx_bytes;

  bry_protect_rx u_rx (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_in (rx_in),
      .rx_out(rx_out),
      .evt   (evt)
  );

  // Bring out every output
  assign out_valid     = rx_out.valid;
  assign out_row       = rx_out.row;
  assign out_hdr       = rx_out.hdr;
  assign out_slots     = rx_out.slots;
  assign fec_flit      = evt.fec_flit;
  assign fec_bad       = evt.fec_bad;
  assign fec_corrected = evt.fec_corrected;

endmodule
