// Receive unpacker checker

module bry_unpack_sva
  import bry_pkg::*;
#(
    parameter  int unsigned RBufBeats   = 512,
    parameter  int unsigned WBufBeats   = 512,
    parameter  int unsigned QueueDepth  = 64,
    localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1),
    localparam int unsigned SpanW       = $clog2(SlotsPerFlit + MaxMsgSlots),
    localparam int unsigned RCountW     = $clog2(RBufBeats + 1),
    localparam int unsigned WCountW     = $clog2(WBufBeats + 1),
    localparam int unsigned QCountW     = $clog2(QueueDepth + 1),
    localparam int unsigned WWordW      = 1 + StrbW + DataW
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   clear,
    input logic                                   parse_valid,
    input logic    [SlotsPerFlit-1:0][ SlotW-1:0] parse_slots,
    input logic    [SlotsPerFlit-1:0]             parse_hdr,
    input logic    [       SpanW-1:0]             parse_skip_in,
    input logic    [       SpanW-1:0]             parse_skip_out,
    input logic                                   proto_err,
    input logic                                   lane1_valid,
    input logic    [             3:0]             lane1_pos,
    input logic    [             1:0]             r_push,
    input logic    [             1:0]             r_room,
    input logic    [             1:0]             r_bank_push0,
    input logic    [             1:0]             r_bank_push1,
    input logic    [     RCountW-1:0]             r_count,
    input logic    [             1:0]             w_push,
    input logic    [             1:0]             w_room,
    input logic    [             1:0][WWordW-1:0] w_word,
    input logic    [             1:0]             w_bank_push0,
    input logic    [             1:0]             w_bank_push1,
    input logic    [     WCountW-1:0]             w_count,
    input logic    [             1:0]             aw_push,
    input logic    [             1:0]             aw_room,
    input logic    [             1:0]             aw_bank_push0,
    input logic    [             1:0]             aw_bank_push1,
    input logic    [     QCountW-1:0]             aw_count,
    input logic    [             1:0]             ar_push,
    input logic    [             1:0]             ar_room,
    input logic    [             1:0]             ar_bank_push0,
    input logic    [             1:0]             ar_bank_push1,
    input logic    [     QCountW-1:0]             ar_count,
    input logic    [             1:0]             b_push,
    input logic    [             1:0]             b_room,
    input logic    [             1:0]             b_bank_push0,
    input logic    [             1:0]             b_bank_push1,
    input logic    [     QCountW-1:0]             b_count,
    input logic                                   r_valid,
    input logic                                   r_ready,
    input logic    [       DataW-1:0]             r_data,
    input r_side_t                                r_side,
    input logic                                   w_valid,
    input logic                                   w_ready,
    input logic    [       DataW-1:0]             w_data,
    input logic    [       StrbW-1:0]             w_strb,
    input logic                                   w_last,
    input logic                                   aw_valid,
    input logic                                   aw_ready,
    input axi_ax_t                                aw_ax,
    input logic                                   ar_valid,
    input logic                                   ar_ready,
    input axi_ax_t                                ar_ax,
    input logic                                   b_valid,
    input logic                                   b_ready,
    input axi_b_t                                 b_b
);

  // Walk the slot stream one slot at a time
  //
  // The reference keeps the slots left in the running message and, for each
  // count of slots left, whether that slot ends a beat.
  int unsigned ref_left_q;
  logic [63:0] ref_ends_q;
  logic ref_is_w_q;
  int unsigned ref_left;
  logic [63:0] ref_ends;
  logic ref_is_w;
  logic [SlotsPerFlit-1:0] ref_hdr;
  int unsigned ref_r_beats;
  int unsigned ref_w_beats;
  int unsigned ref_aw;
  int unsigned ref_ar;
  int unsigned ref_b;
  logic ref_rsvd;
  logic [MaxMsgBeats:1] ref_r_len;
  logic [MaxMsgBeats:1] ref_w_len;
  logic [1:0] ref_aw_row;
  logic [1:0] ref_ar_row;
  logic [1:0] ref_b_row;
  logic [1:0] ref_aw_twice;
  logic [1:0] ref_ar_twice;
  logic [1:0] ref_b_twice;
  logic ref_twice;
  logic ref_bad;

  always_comb begin
    logic [TagW-1:0] tag;
    int unsigned beats;
    int unsigned size;
    logic [SlotW-1:0] slot;
    ref_left = ref_left_q;
    ref_ends = ref_ends_q;
    ref_is_w = ref_is_w_q;
    ref_hdr = '0;
    ref_r_beats = 0;
    ref_w_beats = 0;
    ref_aw = 0;
    ref_ar = 0;
    ref_b = 0;
    ref_rsvd = 1'b0;
    ref_r_len = '0;
    ref_w_len = '0;
    ref_aw_row = '0;
    ref_ar_row = '0;
    ref_b_row = '0;
    ref_aw_twice = '0;
    ref_ar_twice = '0;
    ref_b_twice = '0;
    ref_twice = 1'b0;
    ref_bad = 1'b0;
    for (int i = 0; i < SlotsPerFlit; i++) begin
      slot = parse_slots[i];
      if (ref_left == 0) begin
        ref_hdr[i] = 1'b1;
        tag = slot[TagW-1:0];
        if (tag == MsgR) begin
          beats = int'(slot[12:11]) + 1;
          ref_r_len[beats] = 1'b1;
          ref_is_w = 1'b0;
          ref_left = BeatSlots * beats;
          ref_ends = '0;
          for (int b = 0; b < beats; b++) begin
            ref_ends[1+BeatSlots*b] = 1'b1;
          end
        end else if (tag == MsgW) begin
          beats = int'(slot[4:3]) + 1;
          ref_w_len[beats] = 1'b1;
          ref_is_w = 1'b1;
          ref_ends = '0;
          ref_left = 0;
          for (int b = beats - 1; b >= 0; b--) begin
            ref_ends[ref_left+1] = 1'b1;
            size = BeatSlots + (slot[5+b] ? 0 : 1);
            ref_left = ref_left + size;
          end
        end else if (tag == MsgAw) begin
          ref_aw++;
          ref_aw_twice[i/SlotsPerRow] = ref_aw_row[i/SlotsPerRow];
          ref_aw_row[i/SlotsPerRow]   = 1'b1;
        end else if (tag == MsgAr) begin
          ref_ar++;
          ref_ar_twice[i/SlotsPerRow] = ref_ar_row[i/SlotsPerRow];
          ref_ar_row[i/SlotsPerRow]   = 1'b1;
        end else if (tag == MsgB) begin
          ref_b++;
          ref_b_twice[i/SlotsPerRow] = ref_b_row[i/SlotsPerRow];
          ref_b_row[i/SlotsPerRow]   = 1'b1;
        end else if (tag != MsgPad) begin
          ref_rsvd = 1'b1;
        end
      end else begin
        if (ref_ends[ref_left]) begin
          if (ref_is_w) begin
            ref_w_beats++;
          end else begin
            ref_r_beats++;
          end
        end
        ref_left--;
      end
    end
    ref_twice = (|ref_aw_twice) || (|ref_ar_twice) || (|ref_b_twice);
    ref_bad   = ref_rsvd || ref_twice;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_left_q <= 0;
      ref_ends_q <= '0;
      ref_is_w_q <= 1'b0;
    end else if (parse_valid) begin
      ref_left_q <= ref_left;
      ref_ends_q <= ref_ends;
      ref_is_w_q <= ref_is_w;
    end
  end

  // Headers only where a message can start
  a_no_hdr_inside :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      parse_valid |-> (parse_hdr & ~ref_hdr) == '0);
  a_no_hdr_missed :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      parse_valid |-> (ref_hdr & ~parse_hdr) == '0);
  a_carry_in :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      parse_valid |-> int'(parse_skip_in) == ref_left_q);
  a_carry_out :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      parse_valid |-> int'(parse_skip_out) == ref_left);

  // A peer that breaks the message rules stops every push until the clear
  logic ref_halt_q;
  logic ref_drop;

  assign ref_drop = parse_valid && (ref_bad || ref_halt_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_halt_q <= 1'b0;
    end else if (parse_valid && ref_bad) begin
      ref_halt_q <= 1'b1;
    end
  end

  // Keep one cycle of reference history for the write stage
  int unsigned ref_r_beats_q;
  int unsigned ref_w_beats_q;
  int unsigned ref_aw_q;
  int unsigned ref_ar_q;
  int unsigned ref_b_q;
  logic ref_rsvd_q;
  logic ref_twice_q;
  logic ref_flag_q;
  logic ref_keep;

  assign ref_keep = parse_valid && !ref_drop;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_r_beats_q <= 0;
      ref_w_beats_q <= 0;
      ref_aw_q <= 0;
      ref_ar_q <= 0;
      ref_b_q <= 0;
      ref_rsvd_q <= 1'b0;
      ref_twice_q <= 1'b0;
      ref_flag_q <= 1'b0;
    end else begin
      ref_r_beats_q <= ref_keep ? ref_r_beats : 0;
      ref_w_beats_q <= ref_keep ? ref_w_beats : 0;
      ref_aw_q <= ref_keep ? ref_aw : 0;
      ref_ar_q <= ref_keep ? ref_ar : 0;
      ref_b_q <= ref_keep ? ref_b : 0;
      ref_rsvd_q <= parse_valid && ref_rsvd;
      ref_twice_q <= parse_valid && ref_twice;
      ref_flag_q <= parse_valid && ref_bad && !ref_halt_q;
    end
  end

  // Every beat and request of a flit is written, and nothing else
  a_r_beats :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      int'(r_push[0]) + int'(r_push[1]) == ref_r_beats_q);
  a_w_beats :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      int'(w_push[0]) + int'(w_push[1]) == ref_w_beats_q);
  a_aw_pushes :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      int'(aw_push[0]) + int'(aw_push[1]) == ref_aw_q);
  a_ar_pushes :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      int'(ar_push[0]) + int'(ar_push[1]) == ref_ar_q);
  a_b_pushes :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      int'(b_push[0]) + int'(b_push[1]) == ref_b_q);

  // Flag the first flit that breaks the message rules, and only that one
  a_rule_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || clear) proto_err == ref_flag_q);

  // The second beat of a flit ends in its second row
  a_lane1_late :
  assert property (@(posedge clk) disable iff (!rst_n) lane1_valid |-> lane1_pos >= 4'(SlotsPerRow));

  // Port 1 of a buffer is written only with port 0
  a_r_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_push[1] |-> r_push[0]);
  a_w_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_push[1] |-> w_push[0]);
  a_aw_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push[1] |-> aw_push[0]);
  a_ar_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_push[1] |-> ar_push[0]);
  a_b_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_push[1] |-> b_push[0]);

  // No bank takes two writes in one cycle
  a_r_bank_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) (r_bank_push0 & r_bank_push1) == '0);
  a_w_bank_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) (w_bank_push0 & w_bank_push1) == '0);
  a_aw_bank_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_bank_push0 & aw_bank_push1) == '0);
  a_ar_bank_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_bank_push0 & ar_bank_push1) == '0);
  a_b_bank_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) (b_bank_push0 & b_bank_push1) == '0);

  // Every push finds room
  a_r_room :
  assert property (@(posedge clk) disable iff (!rst_n) (r_push & ~r_room) == '0);
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) (w_push & ~w_room) == '0);
  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_push & ~aw_room) == '0);
  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_push & ~ar_room) == '0);
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) (b_push & ~b_room) == '0);

  // Keep occupancy within the pools
  a_pools :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_count <= RCountW'(RBufBeats)) && (w_count <= WCountW'(WBufBeats)) &&
      (aw_count <= QCountW'(QueueDepth)) && (ar_count <= QCountW'(QueueDepth)) &&
      (b_count <= QCountW'(QueueDepth)));

  // Heads hold until taken
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      r_valid && !r_ready |=> r_valid && $stable(
      r_data
  ) && $stable(
      r_side
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_ax
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_ax
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      b_valid && !b_ready |=> b_valid && $stable(
      b_b
  ));

  // Cases the tests must reach
  c_two_r_beats :
  cover property (@(posedge clk) disable iff (!rst_n) r_push[1]);
  c_two_w_beats :
  cover property (@(posedge clk) disable iff (!rst_n) w_push[1]);
  c_two_aw :
  cover property (@(posedge clk) disable iff (!rst_n) aw_push[1]);
  c_two_ar :
  cover property (@(posedge clk) disable iff (!rst_n) ar_push[1]);
  c_two_b :
  cover property (@(posedge clk) disable iff (!rst_n) b_push[1]);
  c_msg_spans_flits :
  cover property (@(posedge clk) disable iff (!rst_n || clear)
      parse_valid && (parse_skip_out != '0));
  c_msg_covers_flit :
  cover property (@(posedge clk) disable iff (!rst_n || clear)
      parse_valid && (parse_skip_in >= SpanW'(SlotsPerFlit)));
  c_w_zero_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      (w_push[0] && (w_word[0][DataW+:StrbW] == '0)) ||
      (w_push[1] && (w_word[1][DataW+:StrbW] == '0)));
  c_reserved_tag :
  cover property (@(posedge clk) disable iff (!rst_n) proto_err && ref_rsvd_q);
  c_tag_twice_in_row :
  cover property (@(posedge clk) disable iff (!rst_n) proto_err && ref_twice_q);

  c_r_len1 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_r_len[1]);
  c_r_len2 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_r_len[2]);
  c_r_len3 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_r_len[3]);
  c_r_len4 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_r_len[4]);
  c_w_len1 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_w_len[1]);
  c_w_len2 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_w_len[2]);
  c_w_len3 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_w_len[3]);
  c_w_len4 :
  cover property (@(posedge clk) disable iff (!rst_n || clear) parse_valid && ref_w_len[4]);

  // Every queue starts empty after reset, so reaching its depth covers the
  // run from empty to full.
  c_r_full :
  cover property (@(posedge clk) disable iff (!rst_n) r_count == RCountW'(RBufBeats));
  c_w_full :
  cover property (@(posedge clk) disable iff (!rst_n) w_count == WCountW'(WBufBeats));
  c_aw_full :
  cover property (@(posedge clk) disable iff (!rst_n) aw_count == QCountW'(QueueDepth));
  c_ar_full :
  cover property (@(posedge clk) disable iff (!rst_n) ar_count == QCountW'(QueueDepth));
  c_b_full :
  cover property (@(posedge clk) disable iff (!rst_n) b_count == QCountW'(QueueDepth));

endmodule

bind bry_unpack bry_unpack_sva #(
    .RBufBeats (RBufBeats),
    .WBufBeats (WBufBeats),
    .QueueDepth(QueueDepth)
) u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (link.clear),
    .parse_valid   (parse_valid),
    .parse_slots   (parse_slots),
    .parse_hdr     (parse_hdr),
    .parse_skip_in (parse_skip_in),
    .parse_skip_out(parse_skip_out),
    .proto_err     (proto_err),
    .lane1_valid   (u_place.u_control.lane1_q.valid),
    .lane1_pos     (u_place.u_control.lane1_q.pos),
    .r_push        (r_push),
    .r_room        (r_room),
    .r_bank_push0  (u_r_buf.bank_push0),
    .r_bank_push1  (u_r_buf.bank_push1),
    .r_count       (r_count),
    .w_push        (w_push),
    .w_room        (w_room),
    .w_word        (w_word),
    .w_bank_push0  (u_w_buf.bank_push0),
    .w_bank_push1  (u_w_buf.bank_push1),
    .w_count       (w_count),
    .aw_push       (aw_push),
    .aw_room       (aw_room),
    .aw_bank_push0 (u_aw_queue.bank_push0),
    .aw_bank_push1 (u_aw_queue.bank_push1),
    .aw_count      (aw_count),
    .ar_push       (ar_push),
    .ar_room       (ar_room),
    .ar_bank_push0 (u_ar_queue.bank_push0),
    .ar_bank_push1 (u_ar_queue.bank_push1),
    .ar_count      (ar_count),
    .b_push        (b_push),
    .b_room        (b_room),
    .b_bank_push0  (u_b_queue.bank_push0),
    .b_bank_push1  (u_b_queue.bank_push1),
    .b_count       (b_count),
    .r_valid       (r_out.valid),
    .r_ready       (r_out.ready),
    .r_data        (r_out.data),
    .r_side        (r_out.side),
    .w_valid       (w_out.valid),
    .w_ready       (w_out.ready),
    .w_data        (w_out.data),
    .w_strb        (w_out.strb),
    .w_last        (w_out.last),
    .aw_valid      (aw_out.valid),
    .aw_ready      (aw_out.ready),
    .aw_ax         (aw_out.ax),
    .ar_valid      (ar_out.valid),
    .ar_ready      (ar_out.ready),
    .ar_ax         (ar_out.ax),
    .b_valid       (b_out.valid),
    .b_ready       (b_out.ready),
    .b_b           (b_out.b)
);
