// Link register file and error counters

module bry_lsm_regs
  import bry_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // APB
    input  logic        [ApbAddrW-1:0] apb_paddr,
    input  logic                       apb_psel,
    input  logic                       apb_penable,
    input  logic                       apb_pwrite,
    input  logic        [        31:0] apb_pwdata,
    input  logic        [         3:0] apb_pstrb,
    input  logic        [         2:0] apb_pprot,
    output logic        [        31:0] apb_prdata,
    output logic                       apb_pready,
    output logic                       apb_pslverr,
    // Status
    input  logic                       link_up,
    input  lsm_state_e                 lsm_state,
    input  link_state_e                hs_state,
    input  logic                       ever_up,
    // Unit events
    input  logic                       fec_flit,
    input  logic                       fec_bad,
    input  logic        [         1:0] fec_corrected,
    input  logic                       nak_tx,
    input  logic                       nak_rx,
    input  logic                       resend,
    input  logic                       full_resend,
    input  logic                       replay_proto_err,
    input  logic                       unpack_proto_err,
    input  logic                       illegal_burst,
    // Link state machine events
    input  logic                       retrain,
    input  logic                       link_fail,
    input  logic                       peer_reset,
    input  logic                       header_err,
    // Settings
    output logic                       train_en,
    output logic        [         7:0] retrain_thresh,
    output logic        [         7:0] retrain_limit,
    output logic        [        15:0] recover_flits,
    output logic        [        19:0] train_timeout,
    output logic        [        15:0] align_timeout,
    output logic        [        15:0] silence_timeout,
    output logic        [        15:0] replay_timeout,
    output logic        [        11:0] nak_holdoff,
    output logic        [         3:0] resp_weight
);

  // Counter indices
  typedef enum int unsigned {
    CntErr,
    CntCorrected,
    CntBadFlit,
    CntNakTx,
    CntNakRx,
    CntResend,
    CntFullResend,
    CntRetrain,
    CntLinkFail,
    CntPeerReset,
    CntProtoErr,
    CntIllegalBurst,
    Counters
  } counter_e;

  logic access;
  logic write;
  logic mapped;
  logic [31:0] read_data;
  logic [31:0] status;
  logic [Counters-1:0] counter_clear;
  logic [Counters-1:0][31:0] counts;

  logic bad_flit;
  logic [1:0] corrected;
  logic [1:0] proto_errors;
  logic [3:0] errors;

  // pstrb, pprot and the upper write bits do not change any access
  logic unused_apb;
  assign unused_apb = ^{apb_pstrb, apb_pprot, apb_pwdata[31:20]};

  // Decode the access phase
  assign access = apb_psel && apb_penable && rst_n;
  assign write = access && apb_pwrite;
  assign apb_pready = access;
  assign apb_pslverr = access && !mapped;
  assign apb_prdata = (access && !apb_pwrite) ? read_data : '0;

  // Pack status
  assign status = {24'd0, ever_up, hs_state, lsm_state, lsm_state == LsmFailed, link_up};

  // Write settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_en        <= 1'b0;
      retrain_thresh  <= RetrainThreshReset;
      retrain_limit   <= RetrainLimitReset;
      recover_flits   <= RecoverFlitsReset;
      train_timeout   <= TrainTimeoutReset;
      align_timeout   <= AlignTimeoutReset;
      silence_timeout <= SilenceTimeoutReset;
      replay_timeout  <= ReplayTimeoutReset;
      nak_holdoff     <= NakHoldoffReset;
      resp_weight     <= RespWeightReset;
    end else if (write) begin
      unique case (apb_paddr)
        RegCtrl:           train_en <= apb_pwdata[0];
        RegRetrainThresh:  retrain_thresh <= apb_pwdata[7:0];
        RegRetrainLimit:   retrain_limit <= apb_pwdata[7:0];
        RegRecoverFlits:   recover_flits <= apb_pwdata[15:0];
        RegTrainTimeout:   train_timeout <= apb_pwdata[19:0];
        RegAlignTimeout:   align_timeout <= apb_pwdata[15:0];
        RegSilenceTimeout: silence_timeout <= apb_pwdata[15:0];
        RegReplayTimeout:  replay_timeout <= apb_pwdata[15:0];
        RegNakHoldoff:     nak_holdoff <= apb_pwdata[11:0];
        RegRespWeight:     resp_weight <= apb_pwdata[3:0];
        default:           ;
      endcase
    end
  end

  // Select read data
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    unique case (apb_paddr)
      RegCtrl:            read_data = {31'd0, train_en};
      RegStatus:          read_data = status;
      RegRetrainThresh:   read_data = {24'd0, retrain_thresh};
      RegRetrainLimit:    read_data = {24'd0, retrain_limit};
      RegRecoverFlits:    read_data = {16'd0, recover_flits};
      RegTrainTimeout:    read_data = {12'd0, train_timeout};
      RegAlignTimeout:    read_data = {16'd0, align_timeout};
      RegSilenceTimeout:  read_data = {16'd0, silence_timeout};
      RegReplayTimeout:   read_data = {16'd0, replay_timeout};
      RegNakHoldoff:      read_data = {20'd0, nak_holdoff};
      RegRespWeight:      read_data = {28'd0, resp_weight};
      RegErrCnt:          read_data = counts[CntErr];
      RegCntCorrected:    read_data = counts[CntCorrected];
      RegCntBadFlit:      read_data = counts[CntBadFlit];
      RegCntNakTx:        read_data = counts[CntNakTx];
      RegCntNakRx:        read_data = counts[CntNakRx];
      RegCntResend:       read_data = counts[CntResend];
      RegCntFullResend:   read_data = counts[CntFullResend];
      RegCntRetrain:      read_data = counts[CntRetrain];
      RegCntLinkFail:     read_data = counts[CntLinkFail];
      RegCntPeerReset:    read_data = counts[CntPeerReset];
      RegCntProtoErr:     read_data = counts[CntProtoErr];
      RegCntIllegalBurst: read_data = counts[CntIllegalBurst];
      default:            mapped = 1'b0;
    endcase
  end

  // Clear a counter on any write to it
  always_comb begin
    counter_clear = '0;
    if (write) begin
      unique case (apb_paddr)
        RegErrCnt:          counter_clear[CntErr] = 1'b1;
        RegCntCorrected:    counter_clear[CntCorrected] = 1'b1;
        RegCntBadFlit:      counter_clear[CntBadFlit] = 1'b1;
        RegCntNakTx:        counter_clear[CntNakTx] = 1'b1;
        RegCntNakRx:        counter_clear[CntNakRx] = 1'b1;
        RegCntResend:       counter_clear[CntResend] = 1'b1;
        RegCntFullResend:   counter_clear[CntFullResend] = 1'b1;
        RegCntRetrain:      counter_clear[CntRetrain] = 1'b1;
        RegCntLinkFail:     counter_clear[CntLinkFail] = 1'b1;
        RegCntPeerReset:    counter_clear[CntPeerReset] = 1'b1;
        RegCntProtoErr:     counter_clear[CntProtoErr] = 1'b1;
        RegCntIllegalBurst: counter_clear[CntIllegalBurst] = 1'b1;
        default:            ;
      endcase
    end
  end

  // Sum the events of one cycle
  assign bad_flit = fec_flit && fec_bad;
  assign corrected = fec_flit ? fec_corrected : 2'd0;
  assign proto_errors = 2'(replay_proto_err) + 2'(unpack_proto_err) + 2'(header_err);
  assign errors = 4'(bad_flit) + 4'(proto_errors) + 4'(retrain) + 4'(link_fail)
      + 4'(peer_reset) + 4'(illegal_burst);

  // Count events
  bry_lsm_counter #(
      .IncW(4)
  ) u_err (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntErr]),
      .inc  (errors),
      .count(counts[CntErr])
  );

  bry_lsm_counter #(
      .IncW(2)
  ) u_corrected (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntCorrected]),
      .inc  (corrected),
      .count(counts[CntCorrected])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_bad_flit (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntBadFlit]),
      .inc  (bad_flit),
      .count(counts[CntBadFlit])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_nak_tx (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntNakTx]),
      .inc  (nak_tx),
      .count(counts[CntNakTx])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_nak_rx (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntNakRx]),
      .inc  (nak_rx),
      .count(counts[CntNakRx])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_resend (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntResend]),
      .inc  (resend),
      .count(counts[CntResend])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_full_resend (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntFullResend]),
      .inc  (full_resend),
      .count(counts[CntFullResend])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_retrain (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntRetrain]),
      .inc  (retrain),
      .count(counts[CntRetrain])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_link_fail (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntLinkFail]),
      .inc  (link_fail),
      .count(counts[CntLinkFail])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_peer_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntPeerReset]),
      .inc  (peer_reset),
      .count(counts[CntPeerReset])
  );

  bry_lsm_counter #(
      .IncW(2)
  ) u_proto_err (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntProtoErr]),
      .inc  (proto_errors),
      .count(counts[CntProtoErr])
  );

  bry_lsm_counter #(
      .IncW(1)
  ) u_illegal_burst (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(counter_clear[CntIllegalBurst]),
      .inc  (illegal_burst),
      .count(counts[CntIllegalBurst])
  );

endmodule
