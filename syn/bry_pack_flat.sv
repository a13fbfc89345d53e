// bry_pack with flat ports for layout

module bry_pack_flat
  import bry_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Requests from bry_axi_sub
    input  logic                           aw_stage_valid,
    output logic                           aw_stage_ready,
    input  logic [                AxW-1:0] aw_stage_ax,
    input  logic                           ar_stage_valid,
    output logic                           ar_stage_ready,
    input  logic [                AxW-1:0] ar_stage_ax,
    input  logic [        MaxMsgBeats-1:0] w_stage_valid,
    input  logic [        MaxMsgBeats-1:0] w_stage_last,
    input  logic [        MaxMsgBeats-1:0] w_stage_full,
    input  logic [              DataW-1:0] w_stage_data,
    input  logic [              StrbW-1:0] w_stage_strb,
    output logic                           w_stage_pop,
    // Responses from bry_axi_mgr
    input  logic [        MaxMsgBeats-1:0] r_stage_valid,
    input  logic [ MaxMsgBeats*RSideW-1:0] r_stage_side,
    input  logic [              DataW-1:0] r_stage_data,
    output logic                           r_stage_pop,
    input  logic                           b_stage_valid,
    output logic                           b_stage_ready,
    input  logic [     $bits(axi_b_t)-1:0] b_stage_b,
    // Payload rows to bry_replay
    output logic                           payload_valid,
    input  logic                           payload_ready,
    output logic                           payload_row,
    output logic [               RowW-1:0] payload_slots,
    // Peer header
    input  logic                           peer_valid,
    input  logic [  $bits(flit_hdr_t)-1:0] peer_hdr,
    // Link control
    input  logic                           link_clear,
    input  logic                           link_open,
    input  logic                           link_data_ok,
    input  logic                           link_full_resend,
    input  logic [$bits(link_state_e)-1:0] link_state,
    input  logic [                    3:0] link_resp_weight,
    input  logic [                   11:0] link_nak_holdoff,
    input  logic [                   15:0] link_replay_timeout
);

  bry_ax_if aw_stage ();
  bry_ax_if ar_stage ();
  bry_wstage_if w_stage ();
  bry_rstage_if r_stage ();
  bry_b_if b_stage ();
  bry_payload_if payload ();
  bry_peer_if peer ();
  bry_link_if link ();

  // Inputs to the interfaces
  assign aw_stage.valid = aw_stage_valid;
  assign aw_stage.ax = axi_ax_t'(aw_stage_ax);
  assign ar_stage.valid = ar_stage_valid;
  assign ar_stage.ax = axi_ax_t'(ar_stage_ax);
  assign w_stage.valid = w_stage_valid;
  assign w_stage.last = w_stage_last;
  assign w_stage.full = w_stage_full;
  assign w_stage.data = w_stage_data;
  assign w_stage.strb = w_stage_strb;
  assign r_stage.valid = r_stage_valid;
  assign r_stage.side = r_stage_side;
  assign r_stage.data = r_stage_data;
  assign b_stage.valid = b_stage_valid;
  assign b_stage.b = axi_b_t'(b_stage_b);
  assign payload.ready = payload_ready;
  assign peer.valid = peer_valid;
  assign peer.hdr = flit_hdr_t'(peer_hdr);
  assign link.clear = link_clear;
  assign link.open = link_open;
  assign link.data_ok = link_data_ok;
  assign link.full_resend = link_full_resend;
  assign link.state = link_state_e'(link_state);
  assign link.resp_weight = link_resp_weight;
  assign link.nak_holdoff = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  // Outputs from the interfaces
  assign aw_stage_ready = aw_stage.ready;
  assign ar_stage_ready = ar_stage.ready;
  assign w_stage_pop = w_stage.pop;
  assign r_stage_pop = r_stage.pop;
  assign b_stage_ready = b_stage.ready;
  assign payload_valid = payload.valid;
  assign payload_row = payload.row;
  assign payload_slots = payload.slots;

  bry_pack #(
      .RBufBeats (RBufBeats),
      .WBufBeats (WBufBeats),
      .QueueDepth(QueueDepth)
  ) u_pack (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw     (aw_stage),
      .ar     (ar_stage),
      .w      (w_stage),
      .r      (r_stage),
      .b      (b_stage),
      .payload(payload),
      .peer   (peer),
      .link   (link)
  );

endmodule
