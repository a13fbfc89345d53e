// bry_pack row decision for layout on its own

module bry_pack_select_flat
  import bry_pkg::*;
  import bry_pack_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Requests from bry_axi_sub
    input  logic                                     aw_stage_valid,
    output logic                                     aw_stage_ready,
    input  logic [                          AxW-1:0] aw_stage_ax,
    input  logic                                     ar_stage_valid,
    output logic                                     ar_stage_ready,
    input  logic [                          AxW-1:0] ar_stage_ax,
    input  logic [                  MaxMsgBeats-1:0] w_stage_valid,
    input  logic [                  MaxMsgBeats-1:0] w_stage_last,
    input  logic [                  MaxMsgBeats-1:0] w_stage_full,
    output logic                                     w_stage_pop,
    // Responses from bry_axi_mgr
    input  logic [                  MaxMsgBeats-1:0] r_stage_valid,
    input  logic [           MaxMsgBeats*RSideW-1:0] r_stage_side,
    output logic                                     r_stage_pop,
    input  logic                                     b_stage_valid,
    output logic                                     b_stage_ready,
    input  logic [               $bits(axi_b_t)-1:0] b_stage_b,
    // Link control
    input  logic                                     link_clear,
    input  logic [          $bits(link_state_e)-1:0] link_state,
    input  logic [                              3:0] link_resp_weight,
    // Credit returns from the far side
    input  logic                                     peer_valid,
    input  logic [          $bits(link_state_e)-1:0] peer_link_state,
    input  logic [           $bits(credit_ch_e)-1:0] peer_credit_ch,
    input  logic [                      CreditW-1:0] peer_credit_cnt,
    // Second stage to the datapath slices
    output logic                                     sb_valid,
    output logic                                     sb_row,
    output logic                                     sb_buf,
    output logic [SlotsPerRow*$bits(slot_sel_t)-1:0] sb_sel,
    output logic [         SlotsPerRow*HdrSlotW-1:0] hdr_slots,
    output logic                                     pop_r_late,
    output logic                                     pop_w_late,
    output logic                                     rd_buf,
    output logic                                     out_row1,
    // Payload handshake with bry_replay
    input  logic                                     payload_ready,
    output logic                                     payload_valid,
    output logic                                     payload_row
);

  bry_ax_if aw_stage ();
  bry_ax_if ar_stage ();
  bry_wstage_if w_stage ();
  bry_rstage_if r_stage ();
  bry_b_if b_stage ();
  bry_link_if link ();
  bry_peer_if peer ();
  flit_hdr_t peer_hdr;

  // Inputs to the interfaces, with the datapath fields that the row decision never reads at zero
  assign aw_stage.valid = aw_stage_valid;
  assign aw_stage.ax = axi_ax_t'(aw_stage_ax);
  assign ar_stage.valid = ar_stage_valid;
  assign ar_stage.ax = axi_ax_t'(ar_stage_ax);
  assign w_stage.valid = w_stage_valid;
  assign w_stage.last = w_stage_last;
  assign w_stage.full = w_stage_full;
  assign w_stage.data = '0;
  assign w_stage.strb = '0;
  assign r_stage.valid = r_stage_valid;
  assign r_stage.side = r_stage_side;
  assign r_stage.data = '0;
  assign b_stage.valid = b_stage_valid;
  assign b_stage.b = axi_b_t'(b_stage_b);
  assign link.clear = link_clear;
  assign link.open = 1'b0;
  assign link.data_ok = 1'b0;
  assign link.full_resend = 1'b0;
  assign link.state = link_state_e'(link_state);
  assign link.resp_weight = link_resp_weight;
  assign link.nak_holdoff = '0;
  assign link.replay_timeout = '0;

  // Received header with only the credit return and link state fields
  always_comb begin
    peer_hdr = '0;
    peer_hdr.link_state = link_state_e'(peer_link_state);
    peer_hdr.credit_ch = credit_ch_e'(peer_credit_ch);
    peer_hdr.credit_cnt = peer_credit_cnt;
  end
  assign peer.valid = peer_valid;
  assign peer.hdr = peer_hdr;

  // Outputs from the interfaces
  assign aw_stage_ready = aw_stage.ready;
  assign ar_stage_ready = ar_stage.ready;
  assign w_stage_pop = w_stage.pop;
  assign r_stage_pop = r_stage.pop;
  assign b_stage_ready = b_stage.ready;

  // Leave open the credit counts and row choices that only the checkers read
  bry_pack_select u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .aw           (aw_stage),
      .ar           (ar_stage),
      .w            (w_stage),
      .r            (r_stage),
      .b            (b_stage),
      .link         (link),
      .peer         (peer),
      .consumed     (),
      .returned     (),
      .in_use       (),
      .issue        (),
      .take_b       (),
      .take_aw      (),
      .take_ar      (),
      .take_r       (),
      .take_w       (),
      .sb_valid     (sb_valid),
      .sb_row       (sb_row),
      .sb_buf       (sb_buf),
      .sb_sel       (sb_sel),
      .hdr_slots    (hdr_slots),
      .pop_r_late   (pop_r_late),
      .pop_w_late   (pop_w_late),
      .rd_buf       (rd_buf),
      .out_row1     (out_row1),
      .payload_ready(payload_ready),
      .payload_valid(payload_valid),
      .payload_row  (payload_row)
  );

endmodule
