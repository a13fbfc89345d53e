// Link register map

package bry_regs_pkg;

  // Register offsets
  localparam logic [11:0] CTRL = 12'h000;
  localparam logic [11:0] STATUS = 12'h004;
  localparam logic [11:0] RETRAIN_THRESH = 12'h010;
  localparam logic [11:0] RETRAIN_LIMIT = 12'h014;
  localparam logic [11:0] RECOVER_FLITS = 12'h018;
  localparam logic [11:0] TRAIN_TIMEOUT = 12'h01C;
  localparam logic [11:0] ALIGN_TIMEOUT = 12'h020;
  localparam logic [11:0] SILENCE_TIMEOUT = 12'h024;
  localparam logic [11:0] REPLAY_TIMEOUT = 12'h028;
  localparam logic [11:0] NAK_HOLDOFF = 12'h02C;
  localparam logic [11:0] RESP_WEIGHT = 12'h030;
  localparam logic [11:0] ERR_CNT = 12'h040;
  localparam logic [11:0] CNT_CORRECTED = 12'h044;
  localparam logic [11:0] CNT_BAD_FLIT = 12'h048;
  localparam logic [11:0] CNT_NAK_TX = 12'h04C;
  localparam logic [11:0] CNT_NAK_RX = 12'h050;
  localparam logic [11:0] CNT_RESEND = 12'h054;
  localparam logic [11:0] CNT_FULL_RESEND = 12'h058;
  localparam logic [11:0] CNT_RETRAIN = 12'h05C;
  localparam logic [11:0] CNT_LINK_FAIL = 12'h060;
  localparam logic [11:0] CNT_PEER_RESET = 12'h064;
  localparam logic [11:0] CNT_PROTO_ERR = 12'h068;
  localparam logic [11:0] CNT_ILLEGAL_BURST = 12'h06C;

  // CTRL fields
  localparam int CTRL_TRAIN_EN_SHIFT = 0;
  localparam logic [31:0] CTRL_TRAIN_EN_MASK = 32'h0000_0001;

  // STATUS fields
  localparam int STATUS_LINK_UP_SHIFT = 0;
  localparam logic [31:0] STATUS_LINK_UP_MASK = 32'h0000_0001;
  localparam int STATUS_FAILED_SHIFT = 1;
  localparam logic [31:0] STATUS_FAILED_MASK = 32'h0000_0002;
  localparam int STATUS_LSM_STATE_SHIFT = 2;
  localparam logic [31:0] STATUS_LSM_STATE_MASK = 32'h0000_001C;
  localparam int STATUS_HS_STATE_SHIFT = 5;
  localparam logic [31:0] STATUS_HS_STATE_MASK = 32'h0000_0060;
  localparam int STATUS_EVER_UP_SHIFT = 7;
  localparam logic [31:0] STATUS_EVER_UP_MASK = 32'h0000_0080;

  // STATUS.LSM_STATE values
  localparam int LSM_DISABLED = 0;
  localparam int LSM_TRAIN = 1;
  localparam int LSM_ALIGN = 2;
  localparam int LSM_UP = 3;
  localparam int LSM_FAILED = 4;

  // STATUS.HS_STATE values
  localparam int HS_FRESH = 0;
  localparam int HS_SYNC = 1;
  localparam int HS_RUN = 2;

  // Settings fields at bit 0
  localparam logic [31:0] RETRAIN_THRESH_MASK = 32'h0000_00FF;
  localparam logic [31:0] RETRAIN_LIMIT_MASK = 32'h0000_00FF;
  localparam logic [31:0] RECOVER_FLITS_MASK = 32'h0000_FFFF;
  localparam logic [31:0] TRAIN_TIMEOUT_MASK = 32'h000F_FFFF;
  localparam logic [31:0] ALIGN_TIMEOUT_MASK = 32'h0000_FFFF;
  localparam logic [31:0] SILENCE_TIMEOUT_MASK = 32'h0000_FFFF;
  localparam logic [31:0] REPLAY_TIMEOUT_MASK = 32'h0000_FFFF;
  localparam logic [31:0] NAK_HOLDOFF_MASK = 32'h0000_0FFF;
  localparam logic [31:0] RESP_WEIGHT_MASK = 32'h0000_000F;

  // Reset values
  localparam logic [31:0] CTRL_RESET = 32'h0000_0000;
  localparam logic [31:0] STATUS_RESET = 32'h0000_0000;
  localparam logic [31:0] RETRAIN_THRESH_RESET = 32'd4;
  localparam logic [31:0] RETRAIN_LIMIT_RESET = 32'd3;
  localparam logic [31:0] RECOVER_FLITS_RESET = 32'd64;
  localparam logic [31:0] TRAIN_TIMEOUT_RESET = 32'd32768;
  localparam logic [31:0] ALIGN_TIMEOUT_RESET = 32'd2048;
  localparam logic [31:0] SILENCE_TIMEOUT_RESET = 32'd4096;
  localparam logic [31:0] REPLAY_TIMEOUT_RESET = 32'd1024;
  localparam logic [31:0] NAK_HOLDOFF_RESET = 32'd256;
  localparam logic [31:0] RESP_WEIGHT_RESET = 32'd4;
  localparam logic [31:0] ERR_CNT_RESET = 32'd0;
  localparam logic [31:0] CNT_CORRECTED_RESET = 32'd0;
  localparam logic [31:0] CNT_BAD_FLIT_RESET = 32'd0;
  localparam logic [31:0] CNT_NAK_TX_RESET = 32'd0;
  localparam logic [31:0] CNT_NAK_RX_RESET = 32'd0;
  localparam logic [31:0] CNT_RESEND_RESET = 32'd0;
  localparam logic [31:0] CNT_FULL_RESEND_RESET = 32'd0;
  localparam logic [31:0] CNT_RETRAIN_RESET = 32'd0;
  localparam logic [31:0] CNT_LINK_FAIL_RESET = 32'd0;
  localparam logic [31:0] CNT_PEER_RESET_RESET = 32'd0;
  localparam logic [31:0] CNT_PROTO_ERR_RESET = 32'd0;
  localparam logic [31:0] CNT_ILLEGAL_BURST_RESET = 32'd0;

  // Firmware names of the bring-up sequence
  localparam logic [31:0] TRAIN_EN = CTRL_TRAIN_EN_MASK;
  localparam logic [31:0] LINK_UP = STATUS_LINK_UP_MASK;

endpackage
