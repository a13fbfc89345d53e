// Berehynia-LL package

package bry_pkg;

  // AXI widths
  localparam int unsigned DataW = 1024;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned AddrW = 48;
  localparam int unsigned IdW = 8;
  localparam int unsigned LenW = 8;

  // AXI encodings
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // Flit geometry
  localparam int unsigned FlitBytes = 256;
  localparam int unsigned HalfBytes = 128;
  localparam int unsigned HalfW = HalfBytes * 8;
  localparam int unsigned HdrBytes = 6;
  localparam int unsigned HdrW = HdrBytes * 8;
  localparam int unsigned SlotBytes = 16;
  localparam int unsigned SlotW = SlotBytes * 8;
  localparam int unsigned SlotsPerFlit = 15;
  localparam int unsigned SlotsPerRow = 8;
  localparam int unsigned RowW = SlotsPerRow * SlotW;
  localparam int unsigned CrcOffset = 246;
  localparam int unsigned FecOffset = 250;
  localparam int unsigned Codewords = 3;
  localparam int unsigned BeatSlots = DataW / SlotW;
  localparam int unsigned MaxMsgBeats = 4;

  // Lanes
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneW = 128;

  // Sequence and credit counters
  localparam int unsigned SeqW = 10;
  localparam int unsigned CreditW = 10;
  localparam int unsigned Channels = 5;

  // Default sizes
  localparam int unsigned ReplayDepth = 256;
  localparam int unsigned ReorderDepth = 256;
  localparam int unsigned RBufBeats = 512;
  localparam int unsigned WBufBeats = 512;
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned MaxOutstanding = 64;
  localparam int unsigned SosPeriodFlits = 64;
  localparam int unsigned QuietCycles = 1024;

  // Send window, min(2 x replay depth, a quarter of the sequence space)
  function automatic int unsigned send_window(int unsigned replay_depth, int unsigned seq_w);
    return (2 * replay_depth < (1 << (seq_w - 2))) ? 2 * replay_depth : (1 << (seq_w - 2));
  endfunction

  localparam int unsigned SendWindow = send_window(ReplayDepth, SeqW);

  // Stage R and W at 64 beats, the shallowest depth that maps onto register-file
  // macros. Eight beats of 1,152 bits would otherwise sit in flops.
  localparam int unsigned StageBeats = 64;

  // Flit header fields
  typedef enum logic [0:0] {
    FlitNull = 1'b0,
    FlitData = 1'b1
  } flit_type_e;

  typedef enum logic [1:0] {
    LinkFresh = 2'd0,
    LinkSync  = 2'd1,
    LinkRun   = 2'd2,
    LinkRsvd  = 2'd3
  } link_state_e;

  typedef enum logic [0:0] {
    NakSingle = 1'b0,
    NakRange  = 1'b1
  } nak_mode_e;

  typedef enum logic [2:0] {
    ChR  = 3'd0,
    ChW  = 3'd1,
    ChAw = 3'd2,
    ChAr = 3'd3,
    ChB  = 3'd4
  } credit_ch_e;

  // Header, bit 0 first on the wire (byte k holds bits 8k+7..8k)
  typedef struct packed {
    logic [CreditW-1:0] credit_cnt;  // 47:38
    credit_ch_e         credit_ch;   // 37:35
    logic [SeqW-1:0]    nak_seq;     // 34:25
    nak_mode_e          nak_mode;    // 24
    logic               nak_valid;   // 23
    logic [SeqW-1:0]    ack;         // 22:13
    logic [SeqW-1:0]    seq;         // 12:3
    link_state_e        link_state;  // 2:1
    flit_type_e         flit_type;   // 0
  } flit_hdr_t;

  // Message tag in bits 2:0 of a message's first slot
  typedef enum logic [2:0] {
    MsgPad = 3'd0,
    MsgAw  = 3'd1,
    MsgW   = 3'd2,
    MsgAr  = 3'd3,
    MsgR   = 3'd4,
    MsgB   = 3'd5
  } msg_tag_e;

  localparam int unsigned TagW = 3;

  // AW and AR request, 85 bits, placed at slot bits 87:3
  typedef struct packed {
    logic [3:0]       region;
    logic [3:0]       qos;
    logic [2:0]       prot;
    logic [3:0]       cache;
    logic             lock;
    logic [1:0]       burst;
    logic [2:0]       size;
    logic [LenW-1:0]  len;
    logic [AddrW-1:0] addr;
    logic [IdW-1:0]   id;
  } axi_ax_t;

  localparam int unsigned AxW = $bits(axi_ax_t);

  // B response, placed at slot bits 12:3
  typedef struct packed {
    logic [1:0]     resp;
    logic [IdW-1:0] id;
  } axi_b_t;

  // R beat sideband, one entry per beat of the R buffer
  typedef struct packed {
    logic           last;
    logic [1:0]     resp;
    logic [IdW-1:0] id;
  } r_side_t;

  localparam int unsigned RSideW = $bits(r_side_t);

  // R message header slot, bits 21:0
  typedef struct packed {
    logic                        last;   // 21: final beat carries RLAST
    logic [MaxMsgBeats-1:0][1:0] resp;   // 20:13, beat j at 14+2j:13+2j
    logic [1:0]                  beats;  // 12:11, beat count minus one
    logic [IdW-1:0]              id;     // 10:3
    msg_tag_e                    tag;    // 2:0
  } r_msg_hdr_t;

  // W message header slot, bits 9:0
  typedef struct packed {
    logic                   last;   // 9: final beat carries WLAST
    logic [MaxMsgBeats-1:0] full;   // 8:5, beat j has every strobe set
    logic [1:0]             beats;  // 4:3, beat count minus one
    msg_tag_e               tag;    // 2:0
  } w_msg_hdr_t;

  // Handshake of one stream, as a monitor sees it
  typedef struct packed {
    logic valid;
    logic ready;
  } handshake_t;

  // Replay and reorder row: the sequence number sits in slot 7 of row 1
  localparam int unsigned RowSeqLsb = 7 * SlotW;

  // Link state machine
  typedef enum logic [2:0] {
    LsmDisabled = 3'd0,
    LsmTrain    = 3'd1,
    LsmAlign    = 3'd2,
    LsmUp       = 3'd3,
    LsmFailed   = 3'd4
  } lsm_state_e;

  // APB register map
  localparam int unsigned ApbAddrW = 12;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] RegRetrainThresh = 12'h010;
  localparam logic [ApbAddrW-1:0] RegRetrainLimit = 12'h014;
  localparam logic [ApbAddrW-1:0] RegRecoverFlits = 12'h018;
  localparam logic [ApbAddrW-1:0] RegTrainTimeout = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegAlignTimeout = 12'h020;
  localparam logic [ApbAddrW-1:0] RegSilenceTimeout = 12'h024;
  localparam logic [ApbAddrW-1:0] RegReplayTimeout = 12'h028;
  localparam logic [ApbAddrW-1:0] RegNakHoldoff = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegRespWeight = 12'h030;
  localparam logic [ApbAddrW-1:0] RegErrCnt = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCntCorrected = 12'h044;
  localparam logic [ApbAddrW-1:0] RegCntBadFlit = 12'h048;
  localparam logic [ApbAddrW-1:0] RegCntNakTx = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegCntNakRx = 12'h050;
  localparam logic [ApbAddrW-1:0] RegCntResend = 12'h054;
  localparam logic [ApbAddrW-1:0] RegCntFullResend = 12'h058;
  localparam logic [ApbAddrW-1:0] RegCntRetrain = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegCntLinkFail = 12'h060;
  localparam logic [ApbAddrW-1:0] RegCntPeerReset = 12'h064;
  localparam logic [ApbAddrW-1:0] RegCntProtoErr = 12'h068;
  localparam logic [ApbAddrW-1:0] RegCntIllegalBurst = 12'h06C;

  // Register reset values
  localparam logic [7:0] RetrainThreshReset = 8'd4;
  localparam logic [7:0] RetrainLimitReset = 8'd3;
  localparam logic [15:0] RecoverFlitsReset = 16'd64;
  localparam logic [19:0] TrainTimeoutReset = 20'd32768;
  localparam logic [15:0] AlignTimeoutReset = 16'd2048;
  localparam logic [15:0] SilenceTimeoutReset = 16'd4096;
  localparam logic [15:0] ReplayTimeoutReset = 16'd1024;
  localparam logic [11:0] NakHoldoffReset = 12'd256;
  localparam logic [3:0] RespWeightReset = 4'd4;

endpackage
