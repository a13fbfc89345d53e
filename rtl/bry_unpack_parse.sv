// Message boundaries of released flits

module bry_unpack_parse
  import bry_pkg::*;
#(
    localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1),
    localparam int unsigned SpanW = $clog2(SlotsPerFlit + MaxMsgSlots)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,
    input  logic                               in_valid,
    input  logic [SlotsPerFlit-1:0][SlotW-1:0] in_slots,
    output logic                               out_valid,
    output logic [SlotsPerFlit-1:0][SlotW-1:0] out_slots,
    output logic [SlotsPerFlit-1:0]            out_hdr,
    output logic [       SpanW-1:0]            out_skip_in,
    output logic [       SpanW-1:0]            out_skip_out
);

  localparam int unsigned PosW = $clog2(SlotsPerFlit + 1);
  localparam logic [PosW-1:0] NoPos = PosW'(SlotsPerFlit);
  localparam logic [SpanW-1:0] FlitSpan = SpanW'(SlotsPerFlit);
  localparam int unsigned RHdrW = $bits(r_msg_hdr_t);
  localparam int unsigned WHdrW = $bits(w_msg_hdr_t);

  typedef logic [SlotsPerFlit-1:0][SlotW-1:0] flit_t;

  // Register the released flit
  logic  a_valid;
  flit_t a_slots;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_slots <= in_slots;
    end
  end

  // Size a message as if it started at each slot
  logic [SlotsPerFlit-1:0] a_long;
  logic [SlotsPerFlit-1:0][SpanW-1:0] a_len;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag, beat count and full flags size a message.
    r_msg_hdr_t r_hdr;
    w_msg_hdr_t w_hdr;
    // verilator lint_on UNUSEDSIGNAL
    logic [SpanW-1:0] strobes;
    for (int p = 0; p < SlotsPerFlit; p++) begin
      r_hdr   = r_msg_hdr_t'(a_slots[p][RHdrW-1:0]);
      w_hdr   = w_msg_hdr_t'(a_slots[p][WHdrW-1:0]);
      strobes = '0;
      for (int b = 0; b < MaxMsgBeats; b++) begin
        if ((2'(b) <= w_hdr.beats) && !w_hdr.full[b]) begin
          strobes = strobes + 1'b1;
        end
      end
      a_long[p] = (r_hdr.tag == MsgR) || (r_hdr.tag == MsgW);
      if (r_hdr.tag == MsgR) begin
        a_len[p] = 1'b1 + SpanW'(BeatSlots) * (SpanW'(r_hdr.beats) + 1'b1);
      end else if (r_hdr.tag == MsgW) begin
        a_len[p] = 1'b1 + SpanW'(BeatSlots) * (SpanW'(w_hdr.beats) + 1'b1) + strobes;
      end else begin
        a_len[p] = SpanW'(1);
      end
    end
  end

  logic b_valid;
  flit_t b_slots;
  logic [SlotsPerFlit-1:0] b_long;
  logic [SlotsPerFlit-1:0][SpanW-1:0] b_len;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_slots <= a_slots;
      b_long  <= a_long;
      b_len   <= a_len;
    end
  end

  // Walk the headers from every start position
  //
  // Every long message takes at least nine slots, so a walk meets at most two
  // of them in one flit and the headers form two runs: from the start to the
  // first long header, and from its end to the second.
  logic [SlotsPerFlit-1:0][SlotsPerFlit-1:0] b_chain_hdr;
  logic [SlotsPerFlit-1:0][SpanW-1:0] b_chain_carry;

  always_comb begin
    logic [SlotsPerFlit:0][PosW-1:0] first_long;
    logic [PosW-1:0] first;
    logic [PosW-1:0] second;
    logic [PosW-1:0] resume;
    logic [SpanW-1:0] first_end;
    logic [SpanW-1:0] last_end;
    logic in_first;
    logic in_second;

    first_long[SlotsPerFlit] = NoPos;
    for (int p = SlotsPerFlit - 1; p >= 0; p--) begin
      first_long[p] = b_long[p] ? PosW'(p) : first_long[p+1];
    end

    for (int j = 0; j < SlotsPerFlit; j++) begin
      first = first_long[j];
      first_end = FlitSpan;
      if (first != NoPos) begin
        first_end = SpanW'(first) + b_len[first];
      end
      resume   = (first_end >= FlitSpan) ? NoPos : PosW'(first_end);
      second   = first_long[resume];
      last_end = first_end;
      if (second != NoPos) begin
        last_end = SpanW'(second) + b_len[second];
      end

      for (int p = 0; p < SlotsPerFlit; p++) begin
        in_first = (p >= j) && (p <= int'(first));
        in_second = (p >= int'(resume)) && (p <= int'(second));
        b_chain_hdr[j][p] = in_first || in_second;
      end
      b_chain_carry[j] = (last_end > FlitSpan) ? last_end - FlitSpan : '0;
    end
  end

  logic c_valid;
  flit_t c_slots;
  logic [SlotsPerFlit-1:0][SlotsPerFlit-1:0] c_chain_hdr;
  logic [SlotsPerFlit-1:0][SpanW-1:0] c_chain_carry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_slots <= b_slots;
      c_chain_hdr <= b_chain_hdr;
      c_chain_carry <= b_chain_carry;
    end
  end

  // Pick the walk that starts where the carried message ends
  //
  // This select is the only logic on the loop through the carried count.
  logic [SpanW-1:0] skip_q;
  logic [SpanW-1:0] skip_next;
  logic [SlotsPerFlit-1:0] c_hdr;

  always_comb begin
    if (skip_q >= FlitSpan) begin
      c_hdr = '0;
      skip_next = skip_q - FlitSpan;
    end else begin
      c_hdr = c_chain_hdr[skip_q[PosW-1:0]];
      skip_next = c_chain_carry[skip_q[PosW-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      skip_q <= '0;
    end else if (c_valid) begin
      skip_q <= skip_next;
    end
  end

  // Register the parse results
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
      out_hdr <= '0;
      out_skip_in <= '0;
      out_skip_out <= '0;
    end else begin
      out_valid <= c_valid;
      out_hdr <= c_valid ? c_hdr : '0;
      out_skip_in <= skip_q;
      out_skip_out <= skip_next;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      out_slots <= c_slots;
    end
  end

endmodule
