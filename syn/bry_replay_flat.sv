// bry_replay with flat ports for layout

module bry_replay_flat
  import bry_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Payload rows from bry_pack
    input  logic                           payload_valid,
    output logic                           payload_ready,
    input  logic                           payload_row,
    input  logic [               RowW-1:0] payload_slots,
    // Sequenced rows to bry_protect
    output logic                           tx_valid,
    output logic                           tx_row,
    output logic [  $bits(flit_hdr_t)-1:0] tx_hdr,
    output logic [               RowW-1:0] tx_slots,
    // Peer header
    input  logic                           peer_valid,
    input  logic [  $bits(flit_hdr_t)-1:0] peer_hdr,
    // Receive state
    input  logic [               SeqW-1:0] rxstate_ack,
    input  logic                           rxstate_nak_valid,
    input  logic [  $bits(nak_mode_e)-1:0] rxstate_nak_mode,
    input  logic [               SeqW-1:0] rxstate_nak_seq,
    // Freed receive entries
    input  logic [   Channels*CreditW-1:0] credit_freed,
    // Link control
    input  logic                           link_clear,
    input  logic                           link_open,
    input  logic                           link_data_ok,
    input  logic                           link_full_resend,
    input  logic [$bits(link_state_e)-1:0] link_state,
    input  logic [                    3:0] link_resp_weight,
    input  logic [                   11:0] link_nak_holdoff,
    input  logic [                   15:0] link_replay_timeout,
    // Events
    output logic                           evt_nak_rx,
    output logic                           evt_resend,
    output logic                           evt_full_resend,
    output logic                           evt_replay_proto_err
);

  bry_payload_if payload ();
  bry_flit_if tx ();
  bry_peer_if peer ();
  bry_rxstate_if rxstate ();
  bry_credit_if credit ();
  bry_link_if link ();
  bry_event_if evt ();

  // Inputs to the interfaces
  assign payload.valid = payload_valid;
  assign payload.row = payload_row;
  assign payload.slots = payload_slots;
  assign peer.valid = peer_valid;
  assign peer.hdr = flit_hdr_t'(peer_hdr);
  assign rxstate.ack = rxstate_ack;
  assign rxstate.nak_valid = rxstate_nak_valid;
  assign rxstate.nak_mode = nak_mode_e'(rxstate_nak_mode);
  assign rxstate.nak_seq = rxstate_nak_seq;
  assign credit.freed = credit_freed;
  assign link.clear = link_clear;
  assign link.open = link_open;
  assign link.data_ok = link_data_ok;
  assign link.full_resend = link_full_resend;
  assign link.state = link_state_e'(link_state);
  assign link.resp_weight = link_resp_weight;
  assign link.nak_holdoff = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  // Outputs from the interfaces
  assign payload_ready = payload.ready;
  assign tx_valid = tx.valid;
  assign tx_row = tx.row;
  assign tx_hdr = tx.hdr;
  assign tx_slots = tx.slots;
  assign evt_nak_rx = evt.nak_rx;
  assign evt_resend = evt.resend;
  assign evt_full_resend = evt.full_resend;
  assign evt_replay_proto_err = evt.replay_proto_err;

  bry_replay #(
      .SeqW       (SeqW),
      .ReplayDepth(ReplayDepth)
  ) u_replay (
      .clk    (clk),
      .rst_n  (rst_n),
      .payload(payload),
      .tx     (tx),
      .peer   (peer),
      .rxstate(rxstate),
      .credit (credit),
      .link   (link),
      .evt    (evt)
  );

endmodule
