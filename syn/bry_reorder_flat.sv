// bry_reorder with flat ports for layout

module bry_reorder_flat
  import bry_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Checked rows from bry_protect
    input  logic                           rx_valid,
    input  logic                           rx_row,
    input  logic [  $bits(flit_hdr_t)-1:0] rx_hdr,
    input  logic [  SlotsPerRow*SlotW-1:0] rx_slots,
    // Peer header
    output logic                           peer_valid,
    output logic [  $bits(flit_hdr_t)-1:0] peer_hdr,
    // Receive state
    output logic [               SeqW-1:0] rxstate_ack,
    output logic                           rxstate_nak_valid,
    output logic [  $bits(nak_mode_e)-1:0] rxstate_nak_mode,
    output logic [               SeqW-1:0] rxstate_nak_seq,
    // Whole-flit release to bry_unpack
    output logic                           release_valid,
    output logic [               SeqW-1:0] release_seq,
    output logic [ SlotsPerFlit*SlotW-1:0] release_slots,
    // Link control
    input  logic                           link_clear,
    input  logic                           link_open,
    input  logic                           link_data_ok,
    input  logic                           link_full_resend,
    input  logic [$bits(link_state_e)-1:0] link_state,
    input  logic [                    3:0] link_resp_weight,
    input  logic [                   11:0] link_nak_holdoff,
    input  logic [                   15:0] link_replay_timeout,
    // Event
    output logic                           evt_nak_tx
);

  bry_flit_if rx ();
  bry_peer_if peer ();
  bry_rxstate_if rxstate ();
  bry_release_if release_out ();
  bry_link_if link ();
  bry_event_if evt ();

  // Inputs to the interfaces
  assign rx.valid = rx_valid;
  assign rx.row = rx_row;
  assign rx.hdr = flit_hdr_t'(rx_hdr);
  assign rx.slots = rx_slots;
  assign link.clear = link_clear;
  assign link.open = link_open;
  assign link.data_ok = link_data_ok;
  assign link.full_resend = link_full_resend;
  assign link.state = link_state_e'(link_state);
  assign link.resp_weight = link_resp_weight;
  assign link.nak_holdoff = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  // Outputs from the interfaces
  assign peer_valid = peer.valid;
  assign peer_hdr = peer.hdr;
  assign rxstate_ack = rxstate.ack;
  assign rxstate_nak_valid = rxstate.nak_valid;
  assign rxstate_nak_mode = rxstate.nak_mode;
  assign rxstate_nak_seq = rxstate.nak_seq;
  assign release_valid = release_out.valid;
  assign release_seq = release_out.seq;
  assign release_slots = release_out.slots;
  assign evt_nak_tx = evt.nak_tx;

  bry_reorder #(
      .SeqW        (SeqW),
      .ReorderDepth(ReorderDepth)
  ) u_reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx         (rx),
      .peer       (peer),
      .rxstate    (rxstate),
      .release_out(release_out),
      .link       (link),
      .evt        (evt)
  );

endmodule
