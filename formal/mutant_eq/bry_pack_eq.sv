// Flat-port shell for bry_pack

module bry_pack_eq
  import bry_pkg::*;
#(
    parameter int unsigned RBufBeats  = 512,
    parameter int unsigned WBufBeats  = 512,
    parameter int unsigned QueueDepth = 64
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          aw_valid,
    input  axi_ax_t                       aw_ax,
    output logic                          aw_ready,
    input  logic                          ar_valid,
    input  axi_ax_t                       ar_ax,
    output logic                          ar_ready,
    input  logic        [MaxMsgBeats-1:0] w_valid,
    input  logic        [MaxMsgBeats-1:0] w_last,
    input  logic        [MaxMsgBeats-1:0] w_full,
    input  logic        [      DataW-1:0] w_data,
    input  logic        [      StrbW-1:0] w_strb,
    output logic                          w_pop,
    input  logic        [MaxMsgBeats-1:0] r_valid,
    input  r_side_t     [MaxMsgBeats-1:0] r_side,
    input  logic        [      DataW-1:0] r_data,
    output logic                          r_pop,
    input  logic                          b_valid,
    input  axi_b_t                        b_b,
    output logic                          b_ready,
    output logic                          payload_valid,
    input  logic                          payload_ready,
    output logic                          payload_row,
    output logic        [       RowW-1:0] payload_slots,
    input  logic                          peer_valid,
    input  flit_hdr_t                     peer_hdr,
    input  logic                          link_clear,
    input  logic                          link_open,
    input  logic                          link_data_ok,
    input  logic                          link_full_resend,
    input  link_state_e                   link_state,
    input  logic        [            3:0] link_resp_weight,
    input  logic        [           11:0] link_nak_holdoff,
    input  logic        [           15:0] link_replay_timeout
);

  bry_ax_if aw ();
  bry_ax_if ar ();
  bry_wstage_if w ();
  bry_rstage_if r ();
  bry_b_if b ();
  bry_payload_if payload ();
  bry_peer_if peer ();
  bry_link_if link ();

  // Drive the inputs
  assign aw.valid            = aw_valid;
  assign aw.ax               = aw_ax;
  assign ar.valid            = ar_valid;
  assign ar.ax               = ar_ax;
  assign w.valid             = w_valid;
  assign w.last              = w_last;
  assign w.full              = w_full;
  assign w.data              = w_data;
  assign w.strb              = w_strb;
  assign r.valid             = r_valid;
  assign r.side              = r_side;
  assign r.data              = r_data;
  assign b.valid             = b_valid;
  assign b.b                 = b_b;
  assign payload.ready       = payload_ready;
  assign peer.valid          = peer_valid;
  assign peer.hdr            = peer_hdr;
  assign link.clear          = link_clear;
  assign link.open           = link_open;
  assign link.data_ok        = link_data_ok;
  assign link.full_resend    = link_full_resend;
  assign link.state          = link_state;
  assign link.resp_weight    = link_resp_weight;
  assign link.nak_holdoff    = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  bry_pack #(
      .RBufBeats (RBufBeats),
      .WBufBeats (WBufBeats),
      .QueueDepth(QueueDepth)
  ) u_pack (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw     (aw),
      .ar     (ar),
      .w      (w),
      .r      (r),
      .b      (b),
      .payload(payload),
      .peer   (peer),
      .link   (link)
  );

  // Bring out every output
  assign aw_ready      = aw.ready;
  assign ar_ready      = ar.ready;
  assign w_pop         = w.pop;
  assign r_pop         = r.pop;
  assign b_ready       = b.ready;
  assign payload_valid = payload.valid;
  assign payload_row   = payload.row;
  assign payload_slots = payload.slots;

endmodule
