// Testbench package

package bry_tb_pkg;
  import bry_regs_pkg::*;

  // Responses and burst types
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;
  localparam logic [1:0] FIXED = 2'd0;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;

  localparam int LineBytes = 128;

  // STATUS fields
  function automatic int status_lsm_state(logic [31:0] status);
    return int'((status & STATUS_LSM_STATE_MASK) >> STATUS_LSM_STATE_SHIFT);
  endfunction

  function automatic int status_hs_state(logic [31:0] status);
    return int'((status & STATUS_HS_STATE_MASK) >> STATUS_HS_STATE_SHIFT);
  endfunction

  // STATUS of a running link: UP, RUN and EVER_UP
  localparam logic [31:0] StatusRunning = STATUS_LINK_UP_MASK
      | (32'(LSM_UP) << STATUS_LSM_STATE_SHIFT) | (32'(HS_RUN) << STATUS_HS_STATE_SHIFT)
      | STATUS_EVER_UP_MASK;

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
