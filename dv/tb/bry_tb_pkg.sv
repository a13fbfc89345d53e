// Testbench package

package bry_tb_pkg;

  // Registers
  localparam logic [11:0] CTRL = 12'h000;
  localparam logic [11:0] STATUS = 12'h004;
  localparam logic [11:0] ERR_CNT = 12'h040;
  localparam logic [11:0] CNT_CORRECTED = 12'h044;
  localparam logic [11:0] CNT_BAD_FLIT = 12'h048;
  localparam logic [11:0] CNT_RETRAIN = 12'h05C;
  localparam logic [11:0] CNT_LINK_FAIL = 12'h060;
  localparam logic [11:0] CNT_PROTO_ERR = 12'h068;
  localparam logic [11:0] CNT_ILLEGAL_BURST = 12'h06C;

  localparam logic [31:0] TRAIN_EN = 32'h1;
  localparam logic [31:0] LINK_UP = 32'h1;
  localparam logic [31:0] STATUS_FAILED = 32'h2;
  localparam logic [31:0] LSM_STATE_MASK = 32'h1C;
  localparam int LSM_STATE_LSB = 2;
  localparam int HS_STATE_LSB = 5;
  localparam logic [31:0] EVER_UP = 32'h80;

  // Responses and burst types
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;
  localparam logic [1:0] FIXED = 2'd0;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;

  localparam int LineBytes = 128;

  typedef logic [1023:0] beat_t;
  typedef logic [127:0] strb_t;

  typedef struct {
    int          tag;
    int          phase;
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
    logic [3:0]  region;
  } req_t;

  // Initial memory content, the same function as the model's init_word
  function automatic logic [63:0] init_word(int salt, int seed, logic [63:0] word);
    logic [63:0] value;
    value = word * 64'h9E3779B97F4A7C15 + 64'(seed) * 64'hD1B54A32D192ED03 +
        64'(salt) * 64'h94D049BB133111EB;
    value = value ^ (value >> 29);
    value = value * 64'hBF58476D1CE4E5B9;
    value = value ^ (value >> 32);
    return value;
  endfunction

  function automatic beat_t init_line(int salt, int seed, logic [40:0] line);
    beat_t data;
    for (int k = 0; k < 16; k++) begin
      data[64*k+:64] = init_word(salt, seed, {19'd0, line, 4'(k)});
    end
    return data;
  endfunction

  // Beat address from the burst address equations
  function automatic logic [47:0] beat_addr(logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                            logic [1:0] burst, int beat);
    logic [47:0] number_bytes;
    logic [47:0] aligned;
    logic [47:0] span;
    logic [47:0] boundary;
    number_bytes = 48'd1 << size;
    aligned = (addr >> size) << size;
    if (burst == FIXED || beat == 0) return addr;
    if (burst == WRAP) begin
      span = number_bytes * (48'(len) + 48'd1);
      boundary = (addr / span) * span;
      return boundary + ((aligned - boundary + 48'(beat) * number_bytes) % span);
    end
    return aligned + 48'(beat) * number_bytes;
  endfunction

  // Address region answered with an error by the far memory
  function automatic logic [1:0] region_resp(logic [47:0] addr);
    case (addr[47:44])
      4'hE: return SLVERR;
      4'hD: return DECERR;
      default: return OKAY;
    endcase
  endfunction

  function automatic string hex_head(beat_t data);
    return $sformatf("%032h..", data[1023:896]);
  endfunction

endpackage
