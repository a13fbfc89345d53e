// PHY interface, link state machine and registers

module bry_lsm
  import bry_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // APB
    input  logic            [   ApbAddrW-1:0] apb_paddr,
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic            [           31:0] apb_pwdata,
    input  logic            [            3:0] apb_pstrb,
    input  logic            [            2:0] apb_pprot,
    output logic            [           31:0] apb_prdata,
    output logic                              apb_pready,
    output logic                              apb_pslverr,
    // PHY
    output logic                              phy_train_req,
    input  logic                              phy_train_done,
    output logic            [Lanes*LaneW-1:0] phy_tx_data,
    output logic                              phy_tx_valid,
    output logic                              phy_tx_sos,
    input  logic            [Lanes*LaneW-1:0] phy_rx_data,
    input  logic                              phy_rx_valid,
    input  logic                              phy_rx_sos,
    // Link layer
           bry_wire_if.dst                    tx_in,
           bry_wire_if.src                    rx_out,
           bry_peer_if.dst                    peer,
           bry_event_if.lsm                   evt,
           bry_link_if.src                    link
);

  localparam int unsigned QuietW = $clog2(QuietCycles + 1);

  logic train_en;
  logic [7:0] retrain_thresh;
  logic [7:0] retrain_limit;
  logic [15:0] recover_flits;
  logic [19:0] train_timeout;
  logic [15:0] align_timeout;
  logic [15:0] silence_timeout;

  lsm_state_e state;
  lsm_state_e state_next;
  link_state_e hs_state;
  logic link_up;
  logic ever_up;
  logic tx_run_next;
  logic rx_start;
  logic flit_good;
  logic flit_bad;
  logic retrain_event;
  logic fail_event;
  logic peer_reset_event;
  logic header_err_event;
  logic [QuietW-1:0] quiet_count;
  logic quiet_done;

  // Classify decoded flits
  assign flit_good = evt.fec_flit && !evt.fec_bad;
  assign flit_bad  = evt.fec_flit && evt.fec_bad;
  assign rx_start  = phy_rx_valid && phy_rx_sos && quiet_done;

  // Ignore the receive side for QuietCycles after reset, so that flits sent to
  // this instance before its reset can never reach the new session
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_count <= '0;
    end else if (!quiet_done) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  assign quiet_done  = (quiet_count == QuietW'(QuietCycles));

  // Transmit in ALIGN and UP
  assign tx_run_next = (state_next == LsmAlign) || (state_next == LsmUp);

  // Link state machine
  bry_lsm_fsm u_fsm (
      .clk             (clk),
      .rst_n           (rst_n),
      .train_en        (train_en),
      .retrain_thresh  (retrain_thresh),
      .retrain_limit   (retrain_limit),
      .recover_flits   (recover_flits),
      .train_timeout   (train_timeout),
      .align_timeout   (align_timeout),
      .silence_timeout (silence_timeout),
      .phy_train_req   (phy_train_req),
      .phy_train_done  (phy_train_done),
      .rx_start        (rx_start),
      .flit_good       (flit_good),
      .flit_bad        (flit_bad),
      .peer_valid      (peer.valid),
      .peer_state      (peer.hdr.link_state),
      .peer_credit_ch  (peer.hdr.credit_ch),
      .proto_fail      (evt.unpack_proto_err || evt.replay_proto_err),
      .state           (state),
      .state_next      (state_next),
      .hs_state        (hs_state),
      .link_up         (link_up),
      .ever_up         (ever_up),
      .clear           (link.clear),
      .open            (link.open),
      .full_resend     (link.full_resend),
      .retrain_event   (retrain_event),
      .fail_event      (fail_event),
      .peer_reset_event(peer_reset_event),
      .header_err_event(header_err_event)
  );

  assign link.state   = hs_state;
  assign link.data_ok = link_up;

  // Lanes
  bry_lsm_lanes u_lanes (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_run_next (tx_run_next),
      .rx_aligning (state == LsmAlign && quiet_done),
      .rx_running  (state == LsmUp && quiet_done),
      .tx_valid    (tx_in.valid),
      .tx_half     (tx_in.half),
      .tx_bytes    (tx_in.bytes),
      .phy_tx_data (phy_tx_data),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_sos  (phy_tx_sos),
      .phy_rx_data (phy_rx_data),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_sos  (phy_rx_sos),
      .rx_valid    (rx_out.valid),
      .rx_half     (rx_out.half),
      .rx_bytes    (rx_out.bytes)
  );

  // Registers and counters
  bry_lsm_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_paddr       (apb_paddr),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .link_up         (link_up),
      .lsm_state       (state),
      .hs_state        (hs_state),
      .ever_up         (ever_up),
      .fec_flit        (evt.fec_flit),
      .fec_bad         (evt.fec_bad),
      .fec_corrected   (evt.fec_corrected),
      .nak_tx          (evt.nak_tx),
      .nak_rx          (evt.nak_rx),
      .resend          (evt.resend),
      .full_resend     (evt.full_resend),
      .replay_proto_err(evt.replay_proto_err),
      .unpack_proto_err(evt.unpack_proto_err),
      .illegal_burst   (evt.illegal_burst),
      .retrain         (retrain_event),
      .link_fail       (fail_event),
      .peer_reset      (peer_reset_event),
      .header_err      (header_err_event),
      .train_en        (train_en),
      .retrain_thresh  (retrain_thresh),
      .retrain_limit   (retrain_limit),
      .recover_flits   (recover_flits),
      .train_timeout   (train_timeout),
      .align_timeout   (align_timeout),
      .silence_timeout (silence_timeout),
      .replay_timeout  (link.replay_timeout),
      .nak_holdoff     (link.nak_holdoff),
      .resp_weight     (link.resp_weight)
  );

endmodule
