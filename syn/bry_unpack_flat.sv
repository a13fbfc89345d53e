// bry_unpack with flat ports for layout

module bry_unpack_flat
  import bry_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Whole-flit release from bry_reorder
    input  logic                           release_valid,
    input  logic [               SeqW-1:0] release_seq,
    input  logic [ SlotsPerFlit*SlotW-1:0] release_slots,
    // R beats to bry_axi_sub
    output logic                           r_out_valid,
    input  logic                           r_out_ready,
    output logic [              DataW-1:0] r_out_data,
    output logic [             RSideW-1:0] r_out_side,
    // B responses to bry_axi_sub
    output logic                           b_out_valid,
    input  logic                           b_out_ready,
    output logic [     $bits(axi_b_t)-1:0] b_out_b,
    // Requests to bry_axi_mgr
    output logic                           aw_out_valid,
    input  logic                           aw_out_ready,
    output logic [                AxW-1:0] aw_out_ax,
    output logic                           ar_out_valid,
    input  logic                           ar_out_ready,
    output logic [                AxW-1:0] ar_out_ax,
    output logic                           w_out_valid,
    input  logic                           w_out_ready,
    output logic [              DataW-1:0] w_out_data,
    output logic [              StrbW-1:0] w_out_strb,
    output logic                           w_out_last,
    // Freed receive entries
    output logic [   Channels*CreditW-1:0] credit_freed,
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
    output logic                           evt_unpack_proto_err
);

  bry_release_if release_in ();
  bry_r_if r_out ();
  bry_b_if b_out ();
  bry_ax_if aw_out ();
  bry_ax_if ar_out ();
  bry_w_if w_out ();
  bry_credit_if credit ();
  bry_link_if link ();
  bry_event_if evt ();

  // Inputs to the interfaces
  assign release_in.valid = release_valid;
  assign release_in.seq = release_seq;
  assign release_in.slots = release_slots;
  assign r_out.ready = r_out_ready;
  assign b_out.ready = b_out_ready;
  assign aw_out.ready = aw_out_ready;
  assign ar_out.ready = ar_out_ready;
  assign w_out.ready = w_out_ready;
  assign link.clear = link_clear;
  assign link.open = link_open;
  assign link.data_ok = link_data_ok;
  assign link.full_resend = link_full_resend;
  assign link.state = link_state_e'(link_state);
  assign link.resp_weight = link_resp_weight;
  assign link.nak_holdoff = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  // Outputs from the interfaces
  assign r_out_valid = r_out.valid;
  assign r_out_data = r_out.data;
  assign r_out_side = r_out.side;
  assign b_out_valid = b_out.valid;
  assign b_out_b = b_out.b;
  assign aw_out_valid = aw_out.valid;
  assign aw_out_ax = aw_out.ax;
  assign ar_out_valid = ar_out.valid;
  assign ar_out_ax = ar_out.ax;
  assign w_out_valid = w_out.valid;
  assign w_out_data = w_out.data;
  assign w_out_strb = w_out.strb;
  assign w_out_last = w_out.last;
  assign credit_freed = credit.freed;
  assign evt_unpack_proto_err = evt.unpack_proto_err;

  bry_unpack #(
      .RBufBeats (RBufBeats),
      .WBufBeats (WBufBeats),
      .QueueDepth(QueueDepth)
  ) u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .release_in(release_in),
      .r_out     (r_out),
      .b_out     (b_out),
      .aw_out    (aw_out),
      .ar_out    (ar_out),
      .w_out     (w_out),
      .credit    (credit),
      .link      (link),
      .evt       (evt)
  );

endmodule
