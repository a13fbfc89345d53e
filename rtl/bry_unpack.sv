// Receive slot parser and buffers

module bry_unpack #(
    parameter int unsigned RBufBeats  = 512,
    parameter int unsigned WBufBeats  = 512,
    parameter int unsigned QueueDepth = 64
) (
    input logic               clk,
    input logic               rst_n,
          bry_row_if.dst      rows,
          bry_r_if.src        r_out,
          bry_b_if.src        b_out,
          bry_ax_if.src       aw_out,
          bry_ax_if.src       ar_out,
          bry_w_if.src        w_out,
          bry_credit_if.src   credit,
          bry_link_if.dst     link,
          bry_event_if.unpack evt
);

  import bry_pkg::*;

  localparam int unsigned PosW = $clog2(SlotsPerRow);
  localparam int unsigned SpanW = PosW + 2;
  localparam int unsigned BW = $bits(axi_b_t);
  localparam int unsigned RWordW = RSideW + DataW;
  localparam int unsigned WWordW = 1 + StrbW + DataW;
  localparam int unsigned RHdrW = $bits(r_msg_hdr_t);
  localparam int unsigned WHdrW = $bits(w_msg_hdr_t);
  localparam int unsigned RCountW = $clog2(RBufBeats + 1);
  localparam int unsigned WCountW = $clog2(WBufBeats + 1);
  localparam int unsigned QCountW = $clog2(QueueDepth + 1);

  typedef logic [SlotsPerRow-1:0][SlotW-1:0] row_t;

  // Register the released row with its tags decoded
  logic in_valid_q;
  logic in_odd_q;
  row_t in_slot_q;
  logic [SlotsPerRow-1:0] in_long_q;
  logic [SlotsPerRow-1:0] in_lead_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      in_valid_q <= 1'b0;
      in_odd_q   <= 1'b0;
    end else begin
      in_valid_q <= rows.valid;
      in_odd_q   <= rows.row;
    end
  end

  always_ff @(posedge clk) begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag and the first full flag are decoded this early.
    w_msg_hdr_t head;
    // verilator lint_on UNUSEDSIGNAL
    if (rows.valid) begin
      in_slot_q <= rows.slots;
      for (int i = 0; i < SlotsPerRow; i++) begin
        head = w_msg_hdr_t'(rows.slots[i*SlotW+:WHdrW]);
        in_long_q[i] <= (head.tag == MsgR) || (head.tag == MsgW);
        in_lead_q[i] <= (head.tag == MsgW) && !head.full[0];
      end
    end
  end

  // Track the R or W message in progress and the beat being filled
  logic busy_q;
  logic is_w_q;
  logic [1:0] beat_q;
  logic [1:0] beats_q;
  logic [PosW-1:0] slot_next_q;
  logic strb_next_q;
  logic [MaxMsgBeats-1:0] full_q;
  logic [MaxMsgBeats-1:0][1:0] resp_q;
  logic [IdW-1:0] id_q;
  logic last_q;

  // Decode the input row
  logic [SpanW-1:0] row_len;
  logic [SpanW-1:0] done_pos;
  logic [SpanW-1:0] hdr_from;
  logic completes;
  logic msg_end;
  logic [SlotsPerRow-1:0] slot_hdr;
  logic [SlotsPerRow-1:0] long_hdr;
  logic [SlotsPerRow-1:0] aw_hit;
  logic [SlotsPerRow-1:0] ar_hit;
  logic [SlotsPerRow-1:0] b_hit;
  logic [SlotsPerRow-1:0] rsvd_hit;
  logic new_msg;
  logic [RHdrW-1:0] new_slot;
  r_msg_hdr_t new_r;
  // verilator lint_off UNUSEDSIGNAL
  // The W view shares its tag with the R view, which alone decodes it.
  w_msg_hdr_t new_w;
  // verilator lint_on UNUSEDSIGNAL
  logic new_is_w;
  logic cont_seg;
  logic [SpanW-1:0] cont_from;
  logic cont_strb;
  logic [SpanW-1:0] cont_data_from;
  logic seg_valid;
  logic [SpanW-1:0] seg_data_from;
  logic [BeatSlots-1:0] take;
  logic [BeatSlots-1:0] cur_take;
  logic [BeatSlots-1:0][PosW-1:0] take_pos;
  logic strb_take;
  logic [PosW-1:0] strb_pos;
  logic [1:0] beat_inc;

  // Locate message headers in the row
  //
  // A slot is a header when it lies at or after the first free position and
  // no R or W header starts between the two. Validity of the row is applied
  // only where results are registered, to keep it off the parse path.
  always_comb begin
    logic [SlotsPerRow-1:0] open_pos;
    logic [TagW-1:0] tag;
    row_len   = in_odd_q ? SpanW'(SlotsPerRow - 1) : SpanW'(SlotsPerRow);
    done_pos  = SpanW'(strb_next_q) + SpanW'(BeatSlots - 1) - SpanW'(slot_next_q);
    completes = busy_q && (done_pos < row_len);
    msg_end   = completes && (beat_q == beats_q);
    if (!busy_q) begin
      hdr_from = '0;
    end else if (msg_end) begin
      hdr_from = done_pos + 1'b1;
    end else begin
      hdr_from = SpanW'(SlotsPerRow);
    end

    for (int i = 0; i < SlotsPerRow; i++) begin
      open_pos[i] = (SpanW'(i) < row_len) && (SpanW'(i) >= hdr_from);
    end
    for (int i = 0; i < SlotsPerRow; i++) begin
      tag = in_slot_q[i][TagW-1:0];
      slot_hdr[i] = open_pos[i];
      for (int k = 0; k < i; k++) begin
        slot_hdr[i] = slot_hdr[i] && !(open_pos[k] && in_long_q[k]);
      end
      long_hdr[i] = slot_hdr[i] && in_long_q[i];
      aw_hit[i] = slot_hdr[i] && (tag == MsgAw);
      ar_hit[i] = slot_hdr[i] && (tag == MsgAr);
      b_hit[i] = slot_hdr[i] && (tag == MsgB);
      rsvd_hit[i] = slot_hdr[i] && (tag > MsgB);
    end
  end

  // Select the header of a new R or W message
  always_comb begin
    new_slot = '0;
    for (int i = 0; i < SlotsPerRow; i++) begin
      new_slot = new_slot | (long_hdr[i] ? in_slot_q[i][RHdrW-1:0] : '0);
    end
    new_msg = |long_hdr;
    new_r = r_msg_hdr_t'(new_slot);
    new_w = w_msg_hdr_t'(new_slot[WHdrW-1:0]);
    new_is_w = (new_r.tag == MsgW);
  end

  // Find where the next beat of the running message starts in the row
  always_comb begin
    beat_inc = beat_q + 1'b1;
    cont_seg = completes && !msg_end;
    cont_from = done_pos + 1'b1;
    cont_strb = is_w_q && !full_q[beat_inc];
    cont_data_from = cont_from + SpanW'(cont_strb);
  end

  // Map beat slots and the strobe slot onto row positions
  //
  // The placement for a message that starts at position j is prepared for
  // every j in parallel with the header search and then picked by it.
  always_comb begin
    logic [SpanW-1:0] pos;
    logic [SpanW-1:0] data_from;
    for (int m = 0; m < BeatSlots; m++) begin
      take[m] = 1'b0;
      cur_take[m] = 1'b0;
      take_pos[m] = '0;
      pos = SpanW'(m) + SpanW'(strb_next_q) - SpanW'(slot_next_q);
      if (busy_q && (PosW'(m) >= slot_next_q) && (pos < row_len)) begin
        take[m] = 1'b1;
        cur_take[m] = completes;
        take_pos[m] = pos[PosW-1:0];
      end
      pos = cont_data_from + SpanW'(m);
      if (cont_seg && (pos < row_len)) begin
        take[m] = 1'b1;
        take_pos[m] = pos[PosW-1:0];
      end
      for (int j = 0; j < SlotsPerRow; j++) begin
        pos = SpanW'(j + 1 + m) + SpanW'(in_lead_q[j]);
        if (long_hdr[j] && (pos < row_len)) begin
          take[m] = 1'b1;
          take_pos[m] = pos[PosW-1:0];
        end
      end
    end

    strb_take = 1'b0;
    strb_pos  = '0;
    if (busy_q && strb_next_q) begin
      strb_take = 1'b1;
    end
    if (cont_seg && cont_strb && (cont_from < row_len)) begin
      strb_take = 1'b1;
      strb_pos  = cont_from[PosW-1:0];
    end
    for (int j = 0; j < SlotsPerRow; j++) begin
      if (long_hdr[j] && in_lead_q[j] && (SpanW'(j + 1) < row_len)) begin
        strb_take = 1'b1;
        strb_pos  = PosW'(j + 1);
      end
    end

    // Next free data slot after this row
    seg_valid = cont_seg || new_msg;
    data_from = cont_seg ? cont_data_from : '0;
    for (int j = 0; j < SlotsPerRow; j++) begin
      if (long_hdr[j]) begin
        data_from = SpanW'(j + 1) + SpanW'(in_lead_q[j]);
      end
    end
    seg_data_from = data_from;
  end

  // Advance the parse state
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      busy_q <= 1'b0;
      is_w_q <= 1'b0;
      beat_q <= '0;
      beats_q <= '0;
      slot_next_q <= '0;
      strb_next_q <= 1'b0;
      full_q <= '0;
      resp_q <= '0;
      id_q <= '0;
      last_q <= 1'b0;
    end else if (in_valid_q) begin
      if (new_msg) begin
        busy_q <= 1'b1;
        is_w_q <= new_is_w;
        beat_q <= '0;
        beats_q <= new_is_w ? new_w.beats : new_r.beats;
        full_q <= new_w.full;
        resp_q <= new_r.resp;
        id_q <= new_r.id;
        last_q <= new_is_w ? new_w.last : new_r.last;
      end else if (msg_end) begin
        busy_q <= 1'b0;
      end else if (completes) begin
        beat_q <= beat_inc;
      end

      if (seg_valid) begin
        strb_next_q <= (seg_data_from > row_len);
        slot_next_q <= (seg_data_from > row_len) ? '0 : PosW'(row_len - seg_data_from);
      end else if (busy_q && !completes) begin
        strb_next_q <= 1'b0;
        slot_next_q <= slot_next_q + PosW'(row_len - SpanW'(strb_next_q));
      end
    end
  end

  // Register the parse results
  logic p_r_done;
  logic p_w_done;
  logic [BeatSlots-1:0] p_take;
  logic [BeatSlots-1:0] p_cur_take;
  logic [BeatSlots-1:0][PosW-1:0] p_take_pos;
  logic p_strb_take;
  logic [PosW-1:0] p_strb_pos;
  r_side_t p_side;
  logic p_w_full;
  logic p_w_last;
  logic [SlotsPerRow-1:0] p_aw_hit;
  logic [SlotsPerRow-1:0] p_ar_hit;
  logic [SlotsPerRow-1:0] p_b_hit;
  logic p_rsvd;
  row_t p_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      p_r_done <= 1'b0;
      p_w_done <= 1'b0;
      p_take <= '0;
      p_cur_take <= '0;
      p_strb_take <= 1'b0;
      p_aw_hit <= '0;
      p_ar_hit <= '0;
      p_b_hit <= '0;
      p_rsvd <= 1'b0;
    end else begin
      p_r_done <= in_valid_q && completes && !is_w_q;
      p_w_done <= in_valid_q && completes && is_w_q;
      p_take <= in_valid_q ? take : '0;
      p_cur_take <= in_valid_q ? cur_take : '0;
      p_strb_take <= in_valid_q && strb_take;
      p_aw_hit <= in_valid_q ? aw_hit : '0;
      p_ar_hit <= in_valid_q ? ar_hit : '0;
      p_b_hit <= in_valid_q ? b_hit : '0;
      p_rsvd <= in_valid_q && (|rsvd_hit);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      p_slot <= in_slot_q;
      p_take_pos <= take_pos;
      p_strb_pos <= strb_pos;
      p_side.id <= id_q;
      p_side.resp <= resp_q[beat_q];
      p_side.last <= last_q && msg_end;
      p_w_full <= full_q[beat_q];
      p_w_last <= last_q && msg_end;
    end
  end

  // Assemble the beat from this row and the held slots
  //
  // A completing beat takes its early slots from the held register while the
  // next beat's first slots, from the same row, replace them there.
  logic [BeatSlots-1:0][SlotW-1:0] beat_data;
  logic [BeatSlots-1:0][SlotW-1:0] held_q;
  logic [StrbW-1:0] strb_q;

  always_comb begin
    for (int m = 0; m < BeatSlots; m++) begin
      beat_data[m] = p_cur_take[m] ? p_slot[p_take_pos[m]] : held_q[m];
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < BeatSlots; m++) begin
      if (p_take[m]) begin
        held_q[m] <= p_slot[p_take_pos[m]];
      end
    end
    if (p_strb_take) begin
      strb_q <= p_slot[p_strb_pos];
    end
  end

  // Pick single-slot messages
  logic [SlotW-1:0] aw_slot;
  logic [SlotW-1:0] ar_slot;
  logic [SlotW-1:0] b_slot;

  always_comb begin
    aw_slot = '0;
    ar_slot = '0;
    b_slot  = '0;
    for (int i = 0; i < SlotsPerRow; i++) begin
      aw_slot = aw_slot | (p_aw_hit[i] ? p_slot[i] : '0);
      ar_slot = ar_slot | (p_ar_hit[i] ? p_slot[i] : '0);
      b_slot  = b_slot | (p_b_hit[i] ? p_slot[i] : '0);
    end
  end

  // Buffer beats and requests
  logic r_push;
  logic r_room;
  logic [RWordW-1:0] r_word;
  logic [RWordW-1:0] r_head;
  logic [RCountW-1:0] r_count;
  logic w_push;
  logic w_room;
  logic [WWordW-1:0] w_word;
  logic [WWordW-1:0] w_head;
  logic [WCountW-1:0] w_count;
  logic aw_push;
  logic aw_room;
  logic [QCountW-1:0] aw_count;
  logic ar_push;
  logic ar_room;
  logic [QCountW-1:0] ar_count;
  logic b_push;
  logic b_room;
  logic [QCountW-1:0] b_count;

  assign r_push  = p_r_done;
  assign r_word  = {p_side, beat_data};
  assign w_push  = p_w_done;
  assign w_word  = {p_w_last, p_w_full ? {StrbW{1'b1}} : strb_q, beat_data};
  assign aw_push = |p_aw_hit;
  assign ar_push = |p_ar_hit;
  assign b_push  = |p_b_hit;

  bry_fifo #(
      .Width(RWordW),
      .Depth(RBufBeats)
  ) u_r_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in_valid (r_push),
      .in_ready (r_room),
      .in_data  (r_word),
      .out_valid(r_out.valid),
      .out_ready(r_out.ready),
      .out_data (r_head),
      .count    (r_count)
  );

  assign r_out.data = r_head[DataW-1:0];
  assign r_out.side = r_side_t'(r_head[DataW+:RSideW]);

  bry_fifo #(
      .Width(WWordW),
      .Depth(WBufBeats)
  ) u_w_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in_valid (w_push),
      .in_ready (w_room),
      .in_data  (w_word),
      .out_valid(w_out.valid),
      .out_ready(w_out.ready),
      .out_data (w_head),
      .count    (w_count)
  );

  assign w_out.data = w_head[DataW-1:0];
  assign w_out.strb = w_head[DataW+:StrbW];
  assign w_out.last = w_head[WWordW-1];

  bry_fifo #(
      .Width(AxW),
      .Depth(QueueDepth)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in_valid (aw_push),
      .in_ready (aw_room),
      .in_data  (aw_slot[TagW+:AxW]),
      .out_valid(aw_out.valid),
      .out_ready(aw_out.ready),
      .out_data (aw_out.ax),
      .count    (aw_count)
  );

  bry_fifo #(
      .Width(AxW),
      .Depth(QueueDepth)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in_valid (ar_push),
      .in_ready (ar_room),
      .in_data  (ar_slot[TagW+:AxW]),
      .out_valid(ar_out.valid),
      .out_ready(ar_out.ready),
      .out_data (ar_out.ax),
      .count    (ar_count)
  );

  bry_fifo #(
      .Width(BW),
      .Depth(QueueDepth)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in_valid (b_push),
      .in_ready (b_room),
      .in_data  (b_slot[TagW+:BW]),
      .out_valid(b_out.valid),
      .out_ready(b_out.ready),
      .out_data (b_out.b),
      .count    (b_count)
  );

  // Count freed entries
  logic [Channels-1:0] freed_inc;
  logic [Channels-1:0][CreditW-1:0] freed_q;

  assign freed_inc[ChR]  = r_out.valid && r_out.ready;
  assign freed_inc[ChW]  = w_out.valid && w_out.ready;
  assign freed_inc[ChAw] = aw_out.valid && aw_out.ready;
  assign freed_inc[ChAr] = ar_out.valid && ar_out.ready;
  assign freed_inc[ChB]  = b_out.valid && b_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      freed_q <= '0;
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        freed_q[ch] <= freed_q[ch] + CreditW'(freed_inc[ch]);
      end
    end
  end

  assign credit.freed = freed_q;
  assign evt.unpack_proto_err = p_rsvd;

`ifndef SYNTHESIS
  // Check room for every push
  a_r_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_push |-> r_room);
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_push |-> w_room);
  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_room);
  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_push |-> ar_room);
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_push |-> b_room);

  // Keep occupancy within the pools
  a_pools :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_count <= RCountW'(RBufBeats)) && (w_count <= WCountW'(WBufBeats)) &&
      (aw_count <= QCountW'(QueueDepth)) && (ar_count <= QCountW'(QueueDepth)) &&
      (b_count <= QCountW'(QueueDepth)));
`endif

endmodule
