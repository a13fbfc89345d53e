// bry_replay sequencing and resend control for layout on its own

module bry_replay_ctrl_flat
  import bry_pkg::*;
#(
    localparam int unsigned MapW   = $clog2(SendWindow),
    localparam int unsigned EntryW = $clog2(ReplayDepth)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Payload handshake with bry_pack
    input  logic                           payload_valid,
    output logic                           payload_ready,
    input  logic                           payload_row,
    // Transmit row control and header to bry_protect
    output logic                           tx_valid,
    output logic                           tx_row,
    output logic [  $bits(flit_hdr_t)-1:0] tx_hdr,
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
    input  logic                           link_data_ok,
    input  logic                           link_full_resend,
    input  logic [$bits(link_state_e)-1:0] link_state,
    input  logic [                   11:0] link_nak_holdoff,
    input  logic [                   15:0] link_replay_timeout,
    // Events
    output logic                           evt_nak_rx,
    output logic                           evt_resend,
    output logic                           evt_full_resend,
    output logic                           evt_replay_proto_err,
    // Slot choice to the send path
    output logic                           phase,
    output logic                           row0_resend,
    output logic                           new_go,
    output logic                           slot_resend,
    output logic                           slot_new,
    output logic [               SeqW-1:0] slot_seq,
    output logic [             EntryW-1:0] slot_entry,
    output logic                           take_resend,
    output logic [             EntryW-1:0] cand_entry,
    output logic                           bypass,
    input  logic                           hold_valid,
    input  logic [             EntryW-1:0] hold_entry,
    // Map lookups and the resend scan
    output logic [               MapW-1:0] set_index,
    output logic                           free_en,
    output logic [               MapW-1:0] free_idx,
    input  logic                           free_valid,
    output logic [               MapW-1:0] nak_index,
    input  logic                           nak_seq_valid,
    input  logic [             EntryW-1:0] nak_seq_entry,
    output logic [               MapW-1:0] recent_index,
    input  logic                           recent_next_valid,
    input  logic [             EntryW-1:0] recent_next_entry,
    output logic [               MapW-1:0] scan_index,
    input  logic                           scan_found1,
    input  logic [               MapW-1:0] scan_first,
    input  logic                           scan_found2,
    input  logic [               MapW-1:0] scan_second,
    output logic [               MapW-1:0] first_index,
    input  logic [             EntryW-1:0] first_entry,
    output logic [               MapW-1:0] second_index,
    input  logic [             EntryW-1:0] second_entry,
    // Free list
    input  logic                           free_any,
    input  logic [             EntryW-1:0] new_entry
);

  bry_peer_if peer ();
  bry_rxstate_if rxstate ();
  bry_credit_if credit ();
  bry_link_if link ();
  bry_event_if evt ();

  // Inputs to the interfaces
  assign peer.valid = peer_valid;
  assign peer.hdr = flit_hdr_t'(peer_hdr);
  assign rxstate.ack = rxstate_ack;
  assign rxstate.nak_valid = rxstate_nak_valid;
  assign rxstate.nak_mode = nak_mode_e'(rxstate_nak_mode);
  assign rxstate.nak_seq = rxstate_nak_seq;
  assign credit.freed = credit_freed;
  assign link.clear = link_clear;
  assign link.data_ok = link_data_ok;
  assign link.full_resend = link_full_resend;
  assign link.state = link_state_e'(link_state);
  assign link.nak_holdoff = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  // Outputs from the interfaces
  assign evt_nak_rx = evt.nak_rx;
  assign evt_resend = evt.resend;
  assign evt_full_resend = evt.full_resend;
  assign evt_replay_proto_err = evt.replay_proto_err;

  // Leave open the state that only the checkers and proofs read
  bry_replay_ctrl #(
      .SeqW       (SeqW),
      .ReplayDepth(ReplayDepth)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .payload_valid    (payload_valid),
      .payload_ready    (payload_ready),
      .payload_row      (payload_row),
      .tx_valid         (tx_valid),
      .tx_row           (tx_row),
      .tx_hdr           (tx_hdr),
      .peer             (peer),
      .rxstate          (rxstate),
      .credit           (credit),
      .link             (link),
      .evt              (evt),
      .phase            (phase),
      .row0_resend      (row0_resend),
      .new_go           (new_go),
      .slot_resend      (slot_resend),
      .slot_new         (slot_new),
      .slot_seq         (slot_seq),
      .slot_entry       (slot_entry),
      .take_resend      (take_resend),
      .cand_entry       (cand_entry),
      .bypass           (bypass),
      .hold_valid       (hold_valid),
      .hold_entry       (hold_entry),
      .set_index        (set_index),
      .free_en          (free_en),
      .free_idx         (free_idx),
      .free_valid       (free_valid),
      .nak_index        (nak_index),
      .nak_seq_valid    (nak_seq_valid),
      .nak_seq_entry    (nak_seq_entry),
      .recent_index     (recent_index),
      .recent_next_valid(recent_next_valid),
      .recent_next_entry(recent_next_entry),
      .scan_index       (scan_index),
      .scan_found1      (scan_found1),
      .scan_first       (scan_first),
      .scan_found2      (scan_found2),
      .scan_second      (scan_second),
      .first_index      (first_index),
      .first_entry      (first_entry),
      .second_index     (second_index),
      .second_entry     (second_entry),
      .free_any         (free_any),
      .new_entry        (new_entry),
      .next_seq         (),
      .base             (),
      .cum              (),
      .sack_on          (),
      .sack_pos         (),
      .sack_end         (),
      .held_span        (),
      .window_open      (),
      .new_ok           (),
      .hdr_use          (),
      .hdr_ok           (),
      .cum_adv          (),
      .target           (),
      .timeout_cnt      (),
      .peer_ack         (),
      .peer_nak_seq     (),
      .peer_single      (),
      .nak_act          (),
      .nak_new          (),
      .resend_on        (),
      .fire_full        (),
      .full_retrain_q   (),
      .cand_seq         ()
  );

endmodule
