// Formal harness of two replay and reorder pairs

module bry_seq_fv #(
    parameter int unsigned SeqW = 4,
    parameter int unsigned ReplayDepth = 4,
    parameter int unsigned ReorderDepth = 4,
    parameter int unsigned SlotW = 4,
    parameter int unsigned TagW = SeqW + 1,
    parameter int unsigned NakHoldoff = 4,
    parameter int unsigned ReplayTimeout = 16,
    parameter bit OneWay = 1'b1
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic               [1:0]                                 offer,
    input logic               [1:0]                                 spoil,
    input bry_pkg::flit_hdr_t [1:0]                                 junk_hdr,
    input logic               [1:0][bry_pkg::SlotsPerRow*SlotW-1:0] junk_slots,
    input logic               [1:0][                      TagW-1:0] watch_tag
);

  import bry_pkg::*;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q != !rst_n);

  bry_link_if link[2] ();
  bry_event_if events[2] ();
  bry_credit_if credit[2] ();
  bry_peer_if peer[2] ();
  bry_rxstate_if rxstate[2] ();
  bry_payload_if #(.SlotW(SlotW)) payload[2] ();
  bry_flit_if #(.SlotW(SlotW)) tx[2] ();
  bry_flit_if #(.SlotW(SlotW)) rx[2] ();
  bry_release_if #(.SlotW(SlotW)) released[2] ();

  logic [1:0][TagW-1:0] sent_count;
  logic [1:0][TagW-1:0] released_count;
  logic [1:0] data_lost;
  logic [1:0][bry_pkg::SeqW-1:0] lost_seq;

  for (genvar side = 0; side < 2; side++) begin : g_side
    localparam int unsigned Far = 1 - side;

    // Hold the link in RUN with short timers
    assign link[side].clear = 1'b0;
    assign link[side].open = 1'b1;
    assign link[side].data_ok = 1'b1;
    assign link[side].full_resend = 1'b0;
    assign link[side].state = LinkRun;
    assign link[side].resp_weight = 4'd2;
    assign link[side].nak_holdoff = 12'(NakHoldoff);
    assign link[side].replay_timeout = 16'(ReplayTimeout);
    assign credit[side].freed = '0;

    // Watch one flit per direction
    logic [TagW-1:0] watch_tag_q;

    always_ff @(posedge clk) begin
      watch_tag_q <= watch_tag[side];
    end

    m_watch_stable :
    assume property (@(posedge clk) !started_q || (watch_tag[side] == watch_tag_q));

    // Send data from side 0 only. Every flit carries the ack and NAK state whatever its type, so
    // traffic from side 1 changes nothing that side 1 receives.
    if (OneWay && side == 1) begin : g_quiet
      m_quiet :
      assume property (@(posedge clk) !offer[side]);
    end

    bry_fv_source #(
        .SlotW(SlotW),
        .TagW (TagW)
    ) u_source (
        .clk       (clk),
        .rst_n     (rst_n),
        .offer     (offer[side]),
        .watch_tag (watch_tag[side]),
        .payload   (payload[side]),
        .sent_count(sent_count[side])
    );

    bry_replay #(
        .SeqW       (SeqW),
        .ReplayDepth(ReplayDepth),
        .SlotW      (SlotW)
    ) u_replay (
        .clk    (clk),
        .rst_n  (rst_n),
        .payload(payload[side]),
        .tx     (tx[side]),
        .peer   (peer[side]),
        .rxstate(rxstate[side]),
        .credit (credit[side]),
        .link   (link[side]),
        .evt    (events[side])
    );

    bry_fv_channel #(
        .SlotW(SlotW)
    ) u_channel (
        .clk       (clk),
        .rst_n     (rst_n),
        .spoil     (spoil[side]),
        .junk_hdr  (junk_hdr[side]),
        .junk_slots(junk_slots[side]),
        .tx        (tx[side]),
        .rx        (rx[Far]),
        .data_lost (data_lost[side]),
        .lost_seq  (lost_seq[side])
    );

    bry_reorder #(
        .SeqW        (SeqW),
        .ReorderDepth(ReorderDepth),
        .SlotW       (SlotW)
    ) u_reorder (
        .clk        (clk),
        .rst_n      (rst_n),
        .rx         (rx[side]),
        .peer       (peer[side]),
        .rxstate    (rxstate[side]),
        .release_out(released[side]),
        .link       (link[side]),
        .evt        (events[side])
    );

    // Check what this side releases against the far source
    bry_fv_order #(
        .SeqW (SeqW),
        .SlotW(SlotW),
        .TagW (TagW)
    ) u_order (
        .clk           (clk),
        .rst_n         (rst_n),
        .watch_tag     (watch_tag[Far]),
        .sent_count    (sent_count[Far]),
        .release_in    (released[side]),
        .released_count(released_count[side])
    );

    // Remember the first lost DATA flit
    logic lost_q;
    logic [SeqW-1:0] lost_seq_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lost_q <= 1'b0;
      end else if (data_lost[Far]) begin
        lost_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (data_lost[Far] && !lost_q) begin
        lost_seq_q <= lost_seq[Far][SeqW-1:0];
      end
    end

    // Remember the first flit dropped beyond the reorder buffer
    logic drop_seen_q;
    logic [SeqW-1:0] drop_seq_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_seen_q <= 1'b0;
      end else if (u_reorder.in_data && u_reorder.in_beyond) begin
        drop_seen_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (u_reorder.in_data && u_reorder.in_beyond && !drop_seen_q) begin
        drop_seq_q <= u_reorder.in_seq;
      end
    end

    if (!OneWay || side == 1) begin : g_cover
      c_release :
      cover property (@(posedge clk) rst_n && released[side].valid);
      c_lost_released :
      cover property (@(posedge clk) rst_n && lost_q && released[side].valid &&
        (released[side].seq[SeqW-1:0] == lost_seq_q));
      c_drop :
      cover property (@(posedge clk) rst_n && u_reorder.in_data && u_reorder.in_beyond);
      c_drop_delivered :
      cover property (@(posedge clk) rst_n && drop_seen_q && released[side].valid &&
          (released[side].seq[SeqW-1:0] == drop_seq_q));
    end
  end

  // Helper invariants of the data direction, side 0 to side 1. They are asserted, not assumed, so
  // the induction proves each of them before it relies on it in earlier steps.
  localparam int unsigned Window = (2 * ReplayDepth < (1 << (SeqW - 2))) ?
      2 * ReplayDepth : (1 << (SeqW - 2));
  localparam int unsigned EntryW = $clog2(ReplayDepth);
  localparam int unsigned MapW = $clog2(Window);
  localparam int unsigned SlotAW = $clog2(ReorderDepth);
  localparam int unsigned RowW = bry_pkg::SlotsPerRow * SlotW;
  localparam int unsigned SeqLsb = 7 * SlotW;

  typedef logic [SeqW-1:0] seq_t;

  seq_t send_next;
  seq_t send_base;
  seq_t send_cum;
  logic [Window-1:0] map_valid;
  logic [Window-1:0][EntryW-1:0] map_entry;
  logic [EntryW:0] fresh;
  logic [ReplayDepth-1:0][EntryW-1:0] free_mem;
  logic [EntryW-1:0] free_rd;
  logic [EntryW:0] free_cnt;
  logic [2*ReplayDepth-1:0][RowW-1:0] replay_mem;
  seq_t rel;
  logic [ReorderDepth-1:0] held;
  logic [ReorderDepth-1:0][RowW-1:0] bank0_mem;
  logic [ReorderDepth-1:0][RowW-1:0] bank1_mem;
  logic [TagW-1:0] release_total;
  logic [SeqW-1:0] out_pending;

  assign send_next = g_side[0].u_replay.next_seq;
  assign send_base = g_side[0].u_replay.base;
  assign send_cum = g_side[0].u_replay.cum;
  assign map_valid = g_side[0].u_replay.map_valid;
  assign map_entry = g_side[0].u_replay.map_entry;
  assign fresh = g_side[0].u_replay.fresh;
  assign free_mem = g_side[0].u_replay.free_mem;
  assign free_rd = g_side[0].u_replay.free_rd;
  assign free_cnt = g_side[0].u_replay.free_cnt;
  assign replay_mem = g_side[0].u_replay.u_ram.g_flops.mem;
  assign rel = g_side[1].u_reorder.rel_q;
  assign held = g_side[1].u_reorder.valid_q;
  assign bank0_mem = g_side[1].u_reorder.u_bank0.g_flops.mem;
  assign bank1_mem = g_side[1].u_reorder.u_bank1.g_flops.mem;
  assign release_total = released_count[1];
  assign out_pending = SeqW'(g_side[1].u_reorder.ram_out_q) +
      SeqW'(g_side[1].u_reorder.cut_row1_q) + SeqW'(g_side[1].u_reorder.out_valid_q);

  // Name the mark that a flit with sequence s carries while it is held by the sender
  function automatic logic marked(input seq_t s);
    return TagW'(sent_count[0] - TagW'(seq_t'(send_next - s))) == watch_tag[0];
  endfunction

  // Test whether the receiver has a flit, released or held
  function automatic logic received(input seq_t s);
    seq_t ahead;
    seq_t behind;
    ahead  = s - rel;
    behind = rel - s;
    return ((behind != '0) && (behind <= seq_t'(Window + ReorderDepth))) ||
        ((ahead < seq_t'(ReorderDepth)) && held[s[SlotAW-1:0]]);
  endfunction

  // Check that every sequence from first, count of them, is received
  function automatic logic all_received(input seq_t first, input seq_t count);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < (1 << SeqW); k++) begin
      if (seq_t'(k) < count) ok = ok && received(first + seq_t'(k));
    end
    return ok;
  endfunction

  // Check the map against the window, and that a freed flit was received
  function automatic logic map_ok();
    logic ok;
    seq_t s;
    ok = 1'b1;
    for (int k = 0; k < Window; k++) begin
      s = send_base + seq_t'(k);
      if (seq_t'(k) < seq_t'(send_next - send_base)) begin
        ok = ok && (map_valid[s[MapW-1:0]] || received(s));
      end else begin
        ok = ok && !map_valid[s[MapW-1:0]];
      end
    end
    return ok;
  endfunction

  // Check that every replay entry is exactly one of fresh, free or mapped
  function automatic logic entries_ok();
    logic ok;
    int unsigned owners;
    ok = (fresh <= (EntryW + 1)'(ReplayDepth)) && (free_cnt <= (EntryW + 1)'(ReplayDepth)) &&
        (g_side[0].u_replay.free_wr == EntryW'(free_rd + free_cnt));
    for (int e = 0; e < ReplayDepth; e++) begin
      owners = ((EntryW + 1)'(e) >= fresh) ? 1 : 0;
      for (int k = 0; k < ReplayDepth; k++) begin
        if (((EntryW + 1)'(k) < free_cnt) && (free_mem[EntryW'(free_rd+EntryW'(k))] == EntryW'(e))) begin
          owners++;
        end
      end
      for (int i = 0; i < Window; i++) begin
        if (map_valid[i] && (map_entry[i] == EntryW'(e))) owners++;
      end
      ok = ok && (owners == 1);
    end
    return ok;
  endfunction

  // Check the stored marks of every mapped flit
  function automatic logic replay_data_ok();
    logic ok;
    seq_t s;
    logic [EntryW-1:0] e;
    logic row1_due;
    ok = 1'b1;
    for (int k = 0; k < Window; k++) begin
      s = send_base + seq_t'(k);
      e = map_entry[s[MapW-1:0]];
      row1_due = g_side[0].u_replay.phase && g_side[0].u_replay.slot_new &&
          (g_side[0].u_replay.slot_entry == e);
      if ((seq_t'(k) < seq_t'(send_next - send_base)) && map_valid[s[MapW-1:0]]) begin
        ok = ok && (replay_mem[{e, 1'b0}][0] == marked(s));
        if (g_side[0].u_replay.hold_valid && (g_side[0].u_replay.hold_entry == e)) begin
          ok = ok && (g_side[0].u_replay.hold_data[1] == marked(s));
        end else if (!row1_due) begin
          ok = ok && (replay_mem[{e, 1'b1}][1] == marked(s));
        end
      end
    end
    return ok;
  endfunction

  // Check every held flit against the sender
  function automatic logic reorder_ok();
    logic ok;
    seq_t s;
    logic [SlotAW-1:0] slot;
    logic row1_due;
    ok = 1'b1;
    for (int k = 0; k < ReorderDepth; k++) begin
      s = rel + seq_t'(k);
      slot = s[SlotAW-1:0];
      row1_due = g_side[1].u_reorder.store_row1_q && (g_side[1].u_reorder.row1_slot == slot);
      if (held[slot]) begin
        ok = ok && (seq_t'(k) < seq_t'(send_next - rel)) && (bank0_mem[slot][0] == marked(s));
        if (!row1_due) begin
          ok = ok && (bank1_mem[slot][1] == marked(s)) && (bank1_mem[slot][SeqLsb+:SeqW] == s);
        end
      end
    end
    return ok;
  endfunction

  // Check that a running SACK walk frees only received flits. The walk waits while the cumulative
  // walk runs, so its start can fall behind the window, but each cycle moves one of the two walks.
  function automatic logic sack_ok();
    logic ok;
    seq_t pos;
    seq_t last;
    seq_t s;
    pos = g_side[0].u_replay.sack_pos;
    last = g_side[0].u_replay.sack_end;
    ok = ((SeqW + 1)'(seq_t'(send_next - pos)) + (SeqW + 1)'(seq_t'(send_next - send_base)) <=
          (SeqW + 1)'(2 * Window)) && (seq_t'(last - pos) < seq_t'(send_next - pos));
    for (int k = 0; k < (1 << SeqW); k++) begin
      s = pos + seq_t'(k);
      if ((seq_t'(k) <= seq_t'(last - pos)) && (seq_t'(s - send_base) < seq_t'(send_next - send_base))) begin
        ok = ok && received(s);
      end
    end
    return ok;
  endfunction

  // Tie the sender, the receiver and the checker counts together
  a_inv_window :
  assert property (@(posedge clk) !rst_n ||
      ((seq_t'(send_cum - send_base) <= seq_t'(send_next - send_base)) &&
       (seq_t'(send_next - send_base) <= seq_t'(Window))));
  a_inv_rel_behind :
  assert property (@(posedge clk) !rst_n ||
      ((seq_t'(send_next - rel)) <= (seq_t'(send_next - send_cum) + seq_t'(ReorderDepth))));
  a_inv_cum_received :
  assert property (@(posedge clk) !rst_n || all_received(send_base, send_cum - send_base));
  a_inv_map :
  assert property (@(posedge clk) !rst_n || map_ok());
  a_inv_entries :
  assert property (@(posedge clk) !rst_n || entries_ok());
  a_inv_replay_data :
  assert property (@(posedge clk) !rst_n || replay_data_ok());
  a_inv_sack :
  assert property (@(posedge clk) !rst_n || !g_side[0].u_replay.sack_on || sack_ok());
  a_inv_hold :
  assert property (@(posedge clk) !rst_n || !g_side[0].u_replay.hold_valid ||
      (g_side[0].u_replay.phase ? !g_side[0].u_replay.slot_new : g_side[0].u_replay.slot_resend));
  a_inv_source :
  assert property (@(posedge clk) !rst_n ||
      ((send_next == sent_count[0][SeqW-1:0]) &&
       (g_side[0].u_source.row_q == (g_side[0].u_replay.phase && g_side[0].u_replay.slot_new)) &&
       (!g_side[0].u_replay.slot_new || g_side[0].u_replay.phase)));
  a_inv_reorder :
  assert property (@(posedge clk) !rst_n || reorder_ok());
  a_inv_released :
  assert property (@(posedge clk) !rst_n ||
      ((rel == release_total[SeqW-1:0] + out_pending) &&
       (TagW'(sent_count[0] - release_total) == TagW'(seq_t'(send_next - rel)) + TagW'(out_pending))));

  // Keep the quiet direction quiet
  if (OneWay) begin : g_quiet_inv
    a_inv_quiet :
    assert property (@(posedge clk) !rst_n ||
      (!g_side[1].u_source.row_q && (sent_count[1] == released_count[0]) &&
       (g_side[1].u_replay.next_seq == g_side[1].u_replay.base) &&
       (g_side[1].u_replay.base == g_side[1].u_replay.cum) &&
       (g_side[1].u_replay.map_valid == '0) && !g_side[1].u_replay.resend_on &&
       !g_side[1].u_replay.slot_resend && !g_side[1].u_replay.nak_new &&
       !g_side[1].u_replay.slot_new && (g_side[0].u_reorder.valid_q == '0) &&
       !g_side[0].u_reorder.cut_row1_q && !g_side[0].u_reorder.store_row1_q &&
       !g_side[0].u_reorder.ram_out_q && !g_side[0].u_reorder.out_valid_q));
  end

endmodule
