// bry_lsm with flat ports for layout

module bry_lsm_flat
  import bry_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // APB
    input  logic [           ApbAddrW-1:0] apb_paddr,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic [                   31:0] apb_pwdata,
    input  logic [                    3:0] apb_pstrb,
    input  logic [                    2:0] apb_pprot,
    output logic [                   31:0] apb_prdata,
    output logic                           apb_pready,
    output logic                           apb_pslverr,
    // PHY
    output logic                           phy_train_req,
    input  logic                           phy_train_done,
    output logic [        Lanes*LaneW-1:0] phy_tx_data,
    output logic                           phy_tx_valid,
    output logic                           phy_tx_sos,
    input  logic [        Lanes*LaneW-1:0] phy_rx_data,
    input  logic                           phy_rx_valid,
    input  logic                           phy_rx_sos,
    // Transmit halves
    input  logic                           tx_in_valid,
    input  logic                           tx_in_half,
    input  logic [              HalfW-1:0] tx_in_bytes,
    // Receive halves
    output logic                           rx_out_valid,
    output logic                           rx_out_half,
    output logic [              HalfW-1:0] rx_out_bytes,
    // Peer header
    input  logic                           peer_valid,
    input  logic [  $bits(flit_hdr_t)-1:0] peer_hdr,
    // Events
    input  logic                           evt_fec_flit,
    input  logic                           evt_fec_bad,
    input  logic [                    1:0] evt_fec_corrected,
    input  logic                           evt_nak_tx,
    input  logic                           evt_nak_rx,
    input  logic                           evt_resend,
    input  logic                           evt_full_resend,
    input  logic                           evt_replay_proto_err,
    input  logic                           evt_unpack_proto_err,
    input  logic                           evt_illegal_burst,
    // Link control
    output logic                           link_clear,
    output logic                           link_open,
    output logic                           link_data_ok,
    output logic                           link_full_resend,
    output logic [$bits(link_state_e)-1:0] link_state,
    output logic [                    3:0] link_resp_weight,
    output logic [                   11:0] link_nak_holdoff,
    output logic [                   15:0] link_replay_timeout
);

  bry_wire_if tx_in ();
  bry_wire_if rx_out ();
  bry_peer_if peer ();
  bry_event_if evt ();
  bry_link_if link ();

  // Inputs to the interfaces
  assign tx_in.valid = tx_in_valid;
  assign tx_in.half = tx_in_half;
  assign tx_in.bytes = tx_in_bytes;
  assign peer.valid = peer_valid;
  assign peer.hdr = flit_hdr_t'(peer_hdr);
  assign evt.fec_flit = evt_fec_flit;
  assign evt.fec_bad = evt_fec_bad;
  assign evt.fec_corrected = evt_fec_corrected;
  assign evt.nak_tx = evt_nak_tx;
  assign evt.nak_rx = evt_nak_rx;
  assign evt.resend = evt_resend;
  assign evt.full_resend = evt_full_resend;
  assign evt.replay_proto_err = evt_replay_proto_err;
  assign evt.unpack_proto_err = evt_unpack_proto_err;
  assign evt.illegal_burst = evt_illegal_burst;

  // Outputs from the interfaces
  assign rx_out_valid = rx_out.valid;
  assign rx_out_half = rx_out.half;
  assign rx_out_bytes = rx_out.bytes;
  assign link_clear = link.clear;
  assign link_open = link.open;
  assign link_data_ok = link.data_ok;
  assign link_full_resend = link.full_resend;
  assign link_state = link.state;
  assign link_resp_weight = link.resp_weight;
  assign link_nak_holdoff = link.nak_holdoff;
  assign link_replay_timeout = link.replay_timeout;

  bry_lsm u_lsm (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_paddr     (apb_paddr),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .phy_train_req (phy_train_req),
      .phy_train_done(phy_train_done),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_valid  (phy_tx_valid),
      .phy_tx_sos    (phy_tx_sos),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_sos    (phy_rx_sos),
      .tx_in         (tx_in),
      .rx_out        (rx_out),
      .peer          (peer),
      .evt           (evt),
      .link          (link)
  );

endmodule
