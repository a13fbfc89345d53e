// Lanes, message checks and queue entries of parsed flits

module bry_unpack_place_control
  import bry_pkg::*;
#(
    localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1),
    localparam int unsigned SpanW = $clog2(SlotsPerFlit + MaxMsgSlots),
    localparam int unsigned FieldW = TagW + AxW,
    localparam int unsigned PosW = $clog2(SlotsPerFlit + 1),
    localparam int unsigned BW = $bits(axi_b_t)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                in_valid,
    input  logic [SlotsPerFlit-1:0][FieldW-1:0] in_fields,
    input  logic [SlotsPerFlit-1:0]             in_hdr,
    input  logic [       SpanW-1:0]             in_skip_in,
    input  logic [       SpanW-1:0]             in_skip_out,
    output logic                                e_valid,
    output logic [        PosW-1:0]             lane0_pos,
    output logic                                lane0_strobe,
    output logic [        PosW-2:0]             lane1_end,
    output logic                                lane1_strobe,
    output logic                                lane0_r,
    output logic                                lane0_w,
    output logic [             1:0]             r_push,
    output logic [             1:0][RSideW-1:0] r_side,
    output logic [             1:0]             w_push,
    output logic [             1:0]             w_last,
    output logic [             1:0]             aw_push,
    output logic [             1:0][   AxW-1:0] aw_req,
    output logic [             1:0]             ar_push,
    output logic [             1:0][   AxW-1:0] ar_req,
    output logic [             1:0]             b_push,
    output logic [             1:0][    BW-1:0] b_resp,
    output logic                                proto_err
);

  localparam logic [SpanW-1:0] FlitSpan = SpanW'(SlotsPerFlit);
  localparam int unsigned RHdrW = $bits(r_msg_hdr_t);
  localparam int unsigned WHdrW = $bits(w_msg_hdr_t);
  localparam int unsigned RowSlots = SlotsPerRow;

  typedef logic [SlotsPerFlit-1:0][FieldW-1:0] fields_t;

  // Fields of a long message that its beats need
  typedef struct packed {
    logic                        is_w;
    logic                        last;
    logic [1:0]                  beats;
    logic [MaxMsgBeats-1:0]      full;
    logic [MaxMsgBeats-1:0][1:0] resp;
    logic [IdW-1:0]              id;
  } msg_t;

  // One beat that completes in the flit, by the slot of its last data
  typedef struct packed {
    logic            valid;
    logic            is_w;
    logic [PosW-1:0] pos;
    logic            strobe;
    logic            last;
    logic [1:0]      resp;
    logic [IdW-1:0]  id;
  } lane_t;

  function automatic msg_t decode(logic [RHdrW-1:0] slot);
    r_msg_hdr_t r_hdr;
    // verilator lint_off UNUSEDSIGNAL
    // The W view shares its tag with the R view, which alone decodes it.
    w_msg_hdr_t w_hdr;
    // verilator lint_on UNUSEDSIGNAL
    msg_t msg;
    r_hdr = r_msg_hdr_t'(slot);
    w_hdr = w_msg_hdr_t'(slot[WHdrW-1:0]);
    msg.is_w = (r_hdr.tag == MsgW);
    msg.last = msg.is_w ? w_hdr.last : r_hdr.last;
    msg.beats = msg.is_w ? w_hdr.beats : r_hdr.beats;
    msg.full = msg.is_w ? w_hdr.full : '1;
    msg.resp = msg.is_w ? '0 : r_hdr.resp;
    msg.id = msg.is_w ? '0 : r_hdr.id;
    return msg;
  endfunction

  // Count the slots from the end of each beat to the end of the message,
  // the end slot included
  function automatic logic [MaxMsgBeats-1:0][SpanW-1:0] tails(logic [1:0] beats,
                                                              logic [MaxMsgBeats-1:0] full);
    logic [MaxMsgBeats-1:0][SpanW-1:0] tail;
    tail[MaxMsgBeats-1] = SpanW'(1);
    for (int b = MaxMsgBeats - 2; b >= 0; b--) begin
      tail[b] = tail[b+1];
      if (2'(b + 1) <= beats) begin
        tail[b] = tail[b+1] + SpanW'(BeatSlots) + SpanW'(!full[b+1]);
      end
    end
    return tail;
  endfunction

  // Classify the header slots
  logic [SlotsPerFlit-1:0] long_hdr;
  logic [SlotsPerFlit-1:0] aw_hit;
  logic [SlotsPerFlit-1:0] ar_hit;
  logic [SlotsPerFlit-1:0] b_hit;
  logic [SlotsPerFlit-1:0] rsvd_hit;

  always_comb begin
    logic [TagW-1:0] tag;
    for (int p = 0; p < SlotsPerFlit; p++) begin
      tag = in_fields[p][TagW-1:0];
      long_hdr[p] = in_valid && in_hdr[p] && ((tag == MsgR) || (tag == MsgW));
      aw_hit[p] = in_valid && in_hdr[p] && (tag == MsgAw);
      ar_hit[p] = in_valid && in_hdr[p] && (tag == MsgAr);
      b_hit[p] = in_valid && in_hdr[p] && (tag == MsgB);
      rsvd_hit[p] = in_valid && in_hdr[p] && (tag > MsgB);
    end
  end

  // Pick the first and the last long header of the flit
  logic [ PosW-1:0] first_pos;
  logic [RHdrW-1:0] first_slot;
  logic [RHdrW-1:0] last_slot;

  always_comb begin
    first_pos  = '0;
    first_slot = '0;
    last_slot  = '0;
    for (int p = SlotsPerFlit - 1; p >= 0; p--) begin
      if (long_hdr[p]) begin
        first_pos  = PosW'(p);
        first_slot = in_fields[p][RHdrW-1:0];
      end
    end
    for (int p = 0; p < SlotsPerFlit; p++) begin
      if (long_hdr[p]) begin
        last_slot = in_fields[p][RHdrW-1:0];
      end
    end
  end

  // Hold the message that runs into the next flit
  msg_t carried_q;
  logic [MaxMsgBeats-1:0][SpanW-1:0] carried_tail_q;
  msg_t last_msg;

  assign last_msg = decode(last_slot);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      carried_q <= '0;
      carried_tail_q <= '1;
    end else if (in_valid && (in_skip_in < FlitSpan) && (in_skip_out != '0)) begin
      carried_q <= last_msg;
      carried_tail_q <= tails(last_msg.beats, last_msg.full);
    end
  end

  // Find the beats that complete in this flit
  //
  // A beat takes eight slots, so at most two complete in one flit: up to two
  // of the carried message, or one of each, or the first beat of a new one.
  logic [MaxMsgBeats:0] carried_done;
  lane_t [MaxMsgBeats:0] carried_lane;
  msg_t first_msg;
  logic [SpanW-1:0] first_end;
  lane_t first_lane;
  lane_t lane0;
  lane_t lane1;

  assign first_msg = decode(first_slot);
  assign first_end = SpanW'(first_pos) + SpanW'(BeatSlots) + SpanW'(!first_msg.full[0]);

  always_comb begin
    logic [SpanW-1:0] left;
    for (int b = 0; b < MaxMsgBeats; b++) begin
      left = in_skip_in - carried_tail_q[b];
      carried_done[b] = in_valid && (2'(b) <= carried_q.beats) &&
          (in_skip_in >= carried_tail_q[b]) && (left < FlitSpan);
      carried_lane[b].valid = carried_done[b];
      carried_lane[b].is_w = carried_q.is_w;
      carried_lane[b].pos = left[PosW-1:0];
      carried_lane[b].strobe = !carried_q.full[b];
      carried_lane[b].last = carried_q.last && (2'(b) == carried_q.beats);
      carried_lane[b].resp = carried_q.resp[b];
      carried_lane[b].id = carried_q.id;
    end
    carried_done[MaxMsgBeats] = 1'b0;
    carried_lane[MaxMsgBeats] = '0;

    first_lane.valid = (|long_hdr) && (first_end < FlitSpan);
    first_lane.is_w = first_msg.is_w;
    first_lane.pos = first_end[PosW-1:0];
    first_lane.strobe = !first_msg.full[0];
    first_lane.last = first_msg.last && (first_msg.beats == 2'd0);
    first_lane.resp = first_msg.resp[0];
    first_lane.id = first_msg.id;

    // Put the carried beats first, in order
    lane0 = first_lane;
    lane1 = '0;
    for (int b = MaxMsgBeats - 1; b >= 0; b--) begin
      if (carried_done[b]) begin
        lane0 = carried_lane[b];
        lane1 = carried_done[b+1] ? carried_lane[b+1] : first_lane;
      end
    end
  end

  // Pick one request of each tag per row, row 0 first
  function automatic logic [1:0][FieldW-1:0] row_pick(logic [SlotsPerFlit-1:0] hit,
                                                      fields_t fields);
    logic [1:0][FieldW-1:0] pick;
    pick = '0;
    for (int p = 0; p < SlotsPerFlit; p++) begin
      if (p < RowSlots) begin
        pick[0] = pick[0] | (hit[p] ? fields[p] : '0);
      end else begin
        pick[1] = pick[1] | (hit[p] ? fields[p] : '0);
      end
    end
    return pick;
  endfunction

  logic [1:0] aw_row;
  logic [1:0] ar_row;
  logic [1:0] b_row;
  logic [1:0][FieldW-1:0] aw_pick;
  logic [1:0][FieldW-1:0] ar_pick;
  logic [1:0][FieldW-1:0] b_pick;

  assign aw_row  = {|aw_hit[SlotsPerFlit-1:RowSlots], |aw_hit[RowSlots-1:0]};
  assign ar_row  = {|ar_hit[SlotsPerFlit-1:RowSlots], |ar_hit[RowSlots-1:0]};
  assign b_row   = {|b_hit[SlotsPerFlit-1:RowSlots], |b_hit[RowSlots-1:0]};
  assign aw_pick = row_pick(aw_hit, in_fields);
  assign ar_pick = row_pick(ar_hit, in_fields);
  assign b_pick  = row_pick(b_hit, in_fields);

  // Check the message rules
  //
  // A flit with a reserved tag or two headers of one tag in a row is dropped
  // whole, as is every flit after it until the clear that follows, because a
  // partial unpack would leave the credits and the W-to-AW pairing wrong. The
  // check gates only the push registers, so it stays off the parse loop.
  function automatic logic [1:0] row_twice(logic [SlotsPerFlit-1:0] hit);
    logic [1:0] twice;
    twice = '0;
    for (int p = 0; p < SlotsPerFlit; p++) begin
      for (int q = p + 1; q < SlotsPerFlit; q++) begin
        if (q < RowSlots) begin
          twice[0] = twice[0] | (hit[p] & hit[q]);
        end else if (p >= RowSlots) begin
          twice[1] = twice[1] | (hit[p] & hit[q]);
        end
      end
    end
    return twice;
  endfunction

  logic [1:0] aw_twice;
  logic [1:0] ar_twice;
  logic [1:0] b_twice;
  logic malformed;
  logic halt_q;
  logic drop;

  assign aw_twice = row_twice(aw_hit);
  assign ar_twice = row_twice(ar_hit);
  assign b_twice = row_twice(b_hit);
  assign malformed = (|rsvd_hit) || (|aw_twice) || (|ar_twice) || (|b_twice);
  assign drop = malformed || halt_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      halt_q <= 1'b0;
    end else if (malformed) begin
      halt_q <= 1'b1;
    end
  end

  // Register beats and queue entries
  lane_t lane0_q;
  lane_t lane1_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      e_valid <= 1'b0;
      lane0_q <= '0;
      lane1_q <= '0;
      aw_push <= '0;
      ar_push <= '0;
      b_push <= '0;
      proto_err <= 1'b0;
    end else begin
      e_valid <= in_valid;
      lane0_q <= lane0;
      lane1_q <= lane1;
      lane0_q.valid <= lane0.valid && !drop;
      lane1_q.valid <= lane1.valid && !drop;
      aw_push <= drop ? 2'b00 : {&aw_row, |aw_row};
      ar_push <= drop ? 2'b00 : {&ar_row, |ar_row};
      b_push <= drop ? 2'b00 : {&b_row, |b_row};
      proto_err <= malformed && !halt_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      aw_req[0] <= aw_pick[aw_row[0]?0 : 1][TagW+:AxW];
      aw_req[1] <= aw_pick[1][TagW+:AxW];
      ar_req[0] <= ar_pick[ar_row[0]?0 : 1][TagW+:AxW];
      ar_req[1] <= ar_pick[1][TagW+:AxW];
      b_resp[0] <= b_pick[b_row[0]?0 : 1][TagW+:BW];
      b_resp[1] <= b_pick[1][TagW+:BW];
    end
  end

  // Select the slots of each beat
  //
  // Lane 1 ends at least eight slots after lane 0, at slot 8 or later, so its
  // slots all lie in this flit and its select needs only those seven ends.
  assign lane0_pos = lane0_q.pos;
  assign lane0_strobe = lane0_q.strobe;
  assign lane1_end = lane1_q.pos[PosW-2:0];
  assign lane1_strobe = lane1_q.strobe;

  // Fill the two write ports of each buffer in beat order
  lane_t [1:0] lane_q;
  logic [1:0][RSideW-1:0] lane_side;
  logic [1:0] lane_r;
  logic [1:0] lane_w;

  assign lane_q = {lane1_q, lane0_q};

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_side[l] = {lane_q[l].last, lane_q[l].resp, lane_q[l].id};
      lane_r[l] = lane_q[l].valid && !lane_q[l].is_w;
      lane_w[l] = lane_q[l].valid && lane_q[l].is_w;
    end
  end

  assign lane0_r = lane_r[0];
  assign lane0_w = lane_w[0];
  assign r_push = {&lane_r, |lane_r};
  assign r_side[0] = lane_r[0] ? lane_side[0] : lane_side[1];
  assign r_side[1] = lane_side[1];
  assign w_push = {&lane_w, |lane_w};
  assign w_last[0] = lane_w[0] ? lane_q[0].last : lane_q[1].last;
  assign w_last[1] = lane_q[1].last;

endmodule
