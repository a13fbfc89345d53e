// Slot packer unit testbench

module bry_pack_tb;
  import bry_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned StageMax = 8;
  localparam int unsigned Row1Slots = SlotsPerFlit - SlotsPerRow;
  localparam int unsigned RPool = 512;
  localparam int unsigned WPool = 512;
  localparam int unsigned QPool = 64;

  // Expected items, in staging order
  typedef struct {
    logic [IdW-1:0]   id;
    logic [1:0]       resp;
    logic             last;
    logic [DataW-1:0] data;
  } r_beat_t;

  typedef struct {
    logic [StrbW-1:0] strb;
    logic             last;
    logic [DataW-1:0] data;
  } w_beat_t;

  typedef struct {
    int unsigned id;
    int unsigned left;
    logic [1:0]  resp;
  } r_burst_t;

  logic clk;
  logic rst_n;

  bry_ax_if aw ();
  bry_ax_if ar ();
  bry_wstage_if w ();
  bry_rstage_if r ();
  bry_b_if b_stage ();
  bry_payload_if payload ();
  bry_peer_if peer ();
  bry_link_if link ();

  bry_pack #(
      .RBufBeats (RPool),
      .WBufBeats (WPool),
      .QueueDepth(QPool)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw     (aw),
      .ar     (ar),
      .w      (w),
      .r      (r),
      .b      (b_stage),
      .payload(payload),
      .peer   (peer),
      .link   (link)
  );

  // Test settings
  string                     test_name;
  int unsigned               seed;
  int unsigned               run_cycles;
  int unsigned               pct_aw;
  int unsigned               pct_ar;
  int unsigned               pct_b;
  int unsigned               pct_r;
  int unsigned               pct_w;
  int unsigned               pct_take;
  int unsigned               pct_free;
  int unsigned               pct_full;
  int unsigned               max_len;
  int unsigned               r_streams;
  bit                        saturate;
  bit                        starve;
  bit                        clear_test;
  int unsigned               weight;

  // Sources not yet staged and staged items
  axi_ax_t                   aw_src          [       $];
  axi_ax_t                   ar_src          [       $];
  axi_b_t                    b_src           [       $];
  r_beat_t                   r_stage         [       $];
  w_beat_t                   w_src           [       $];
  w_beat_t                   w_stage         [       $];
  r_burst_t                  r_active        [       $];

  // Expected output per channel
  axi_ax_t                   aw_exp          [       $];
  axi_ax_t                   ar_exp          [       $];
  axi_b_t                    b_exp           [       $];
  r_beat_t                   r_exp           [       $];
  w_beat_t                   w_exp           [       $];

  // Slot stream
  logic        [  SlotW-1:0] stream_slot     [       $];
  int unsigned               stream_row      [       $];
  int unsigned               stream_flit     [       $];
  int unsigned               stream_pos      [       $];
  int unsigned               last_flit;
  int unsigned               header_flit;
  int unsigned               strobe_row_end;
  int unsigned               spanning;
  int unsigned               flit_pad        [       $];
  int unsigned               flit_base;
  int unsigned               flit_count;
  logic        [   RowW-1:0] held_row0;
  bit                        taking_row1;
  bit          [        7:0] row_tags        [int unsigned];

  // Far receiver
  int unsigned               occupancy       [Channels];
  int unsigned               occupancy_max   [Channels];
  logic        [CreditW-1:0] freed           [Channels];
  int unsigned               credit_rotor;

  // Progress and results
  int unsigned               cycle;
  int unsigned               errors;
  int unsigned               aw_parsed;
  int unsigned               w_bursts_done;
  int unsigned               msg_count       [       8];
  int unsigned               r_beats_parsed;
  int unsigned               w_beats_parsed;
  int unsigned               pad_slots;
  int unsigned               body_slots;
  int unsigned               header_slots;
  int unsigned               strobe_slots;
  int unsigned               full_beats;

  // Throughput window
  int unsigned               win_start;
  int unsigned               win_end;
  int unsigned               win_flits;
  int unsigned               win_pads;
  int unsigned               win_msgs;
  int unsigned               win_r_beats;
  int unsigned               win_r_slots;
  int unsigned               win_tag         [       8];
  int unsigned               resp_streak;
  bit                        request_seen;
  int unsigned               streaks_checked;
  int unsigned               clears;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, what);
  endtask

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] value;
    for (int i = 0; i < DataW / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [StrbW-1:0] random_strb();
    logic [StrbW-1:0] value;
    if (chance(pct_full)) return '1;
    case ($urandom_range(
        3, 0
    ))
      0: value = '0;
      1: value = '1 ^ (StrbW'(1) << $urandom_range(StrbW - 1, 0));
      default: for (int i = 0; i < StrbW / 32; i++) value[32*i+:32] = $urandom;
    endcase
    return value;
  endfunction

  function automatic axi_ax_t random_ax();
    axi_ax_t ax;
    ax.id = IdW'($urandom);
    ax.addr = {16'($urandom), 32'($urandom)};
    ax.len = LenW'($urandom_range(max_len - 1, 0));
    ax.size = 3'($urandom);
    ax.burst = 2'($urandom);
    ax.lock = 1'($urandom);
    ax.cache = 4'($urandom);
    ax.prot = 3'($urandom);
    ax.qos = 4'($urandom);
    ax.region = 4'($urandom);
    return ax;
  endfunction

  // Create write bursts: AW and its beats enter in the same order
  task automatic make_write();
    axi_ax_t ax;
    w_beat_t beat;
    ax = random_ax();
    aw_src.push_back(ax);
    aw_exp.push_back(ax);
    if (pct_w == 0) return;
    for (int i = 0; i <= int'(ax.len); i++) begin
      beat.strb = random_strb();
      beat.last = (i == int'(ax.len));
      beat.data = random_data();
      w_src.push_back(beat);
      w_exp.push_back(beat);
    end
  endtask

  task automatic make_read();
    axi_ax_t ax;
    ax = random_ax();
    ar_src.push_back(ax);
    ar_exp.push_back(ax);
  endtask

  task automatic make_b();
    axi_b_t rsp;
    rsp.id   = IdW'($urandom);
    rsp.resp = 2'($urandom);
    b_src.push_back(rsp);
    b_exp.push_back(rsp);
  endtask

  // Add one R beat from one of the open bursts, distinct IDs interleave
  task automatic make_r_beat();
    r_beat_t beat;
    int unsigned pick;
    r_burst_t burst;
    bit taken;
    while (r_active.size() < r_streams) begin
      do begin
        taken = 1'b0;
        burst.id = saturate ? r_active.size() + 16 * $urandom_range(3, 0) : $urandom_range(255, 0);
        foreach (r_active[i]) if (r_active[i].id == burst.id) taken = 1'b1;
      end while (taken);
      burst.left = saturate ? 4 : $urandom_range(max_len, 1);
      burst.resp = 2'($urandom);
      r_active.push_back(burst);
    end
    pick = $urandom_range(r_active.size() - 1, 0);
    beat.id = IdW'(r_active[pick].id);
    beat.resp = chance(20) ? 2'($urandom) : r_active[pick].resp;
    beat.data = random_data();
    r_active[pick].left--;
    beat.last = (r_active[pick].left == 0);
    if (beat.last) r_active.delete(pick);
    r_stage.push_back(beat);
    r_exp.push_back(beat);
  endtask

  // Present staging to the packer
  task automatic drive_staging();
    aw.valid = (aw_src.size() != 0);
    aw.ax = aw.valid ? aw_src[0] : axi_ax_t'('x);
    ar.valid = (ar_src.size() != 0);
    ar.ax = ar.valid ? ar_src[0] : axi_ax_t'('x);
    b_stage.valid = (b_src.size() != 0);
    b_stage.b = b_stage.valid ? b_src[0] : axi_b_t'('x);
    for (int i = 0; i < MaxMsgBeats; i++) begin
      r.valid[i] = (r_stage.size() > i) && (i < StageMax);
      r.side[i]  = r.valid[i] ? {r_stage[i].last, r_stage[i].resp, r_stage[i].id} : 'x;
      w.valid[i] = (w_stage.size() > i);
      w.last[i]  = w.valid[i] ? w_stage[i].last : 1'bx;
      w.full[i]  = w.valid[i] ? (w_stage[i].strb == '1) : 1'bx;
    end
    r.data = r.valid[0] ? r_stage[0].data : 'x;
    w.data = w.valid[0] ? w_stage[0].data : 'x;
    w.strb = w.valid[0] ? w_stage[0].strb : 'x;
  endtask

  // Refill the sources
  task automatic generate_traffic(bit stop);
    if (stop) return;
    if (saturate) begin
      while (aw_src.size() < 2 && pct_aw != 0 && w_src.size() < 32) make_write();
      while (ar_src.size() < 2 && pct_ar != 0) make_read();
      while (b_src.size() < 2 && pct_b != 0) make_b();
      while (r_stage.size() < StageMax && pct_r != 0) make_r_beat();
    end else begin
      if (chance(pct_aw) && aw_src.size() < 4 && w_src.size() < 32) make_write();
      if (chance(pct_ar) && ar_src.size() < 4) make_read();
      if (chance(pct_b) && b_src.size() < 4) make_b();
      if (chance(pct_r) && r_stage.size() < StageMax) make_r_beat();
    end
  endtask

  // Move W beats from the write source into staging, one a cycle at most
  task automatic stage_w(bit stop);
    if (w_src.size() != 0 && w_stage.size() < StageMax && (saturate || chance(pct_w))) begin
      w_stage.push_back(w_src[0]);
      w_src.pop_front();
    end
    if (saturate && !stop) begin
      while (w_stage.size() < StageMax && w_src.size() != 0) begin
        w_stage.push_back(w_src[0]);
        w_src.pop_front();
      end
    end
  endtask

  // Free receive entries and report the counts in peer headers
  task automatic far_receiver(bit hold);
    for (int ch = 0; ch < Channels; ch++) begin
      while (occupancy[ch] != 0 && !hold && (saturate || chance(
          pct_free
      ))) begin
        occupancy[ch]--;
        freed[ch]++;
        if (!saturate && !chance(50)) break;
      end
    end
    peer.valid = chance(80);
    peer.hdr = '0;
    peer.hdr.flit_type = FlitData;
    peer.hdr.link_state = LinkRun;
    peer.hdr.credit_ch = credit_ch_e'(credit_rotor);
    peer.hdr.credit_cnt = freed[credit_rotor];
    if (peer.valid && chance(5)) begin
      peer.hdr.link_state = LinkSync;
      peer.hdr.credit_cnt = freed[credit_rotor] + CreditW'(300);
    end
    if (peer.valid) credit_rotor = (credit_rotor + 1) % Channels;
  endtask

  // Count a message against the far receive buffer
  task automatic consume(credit_ch_e ch, int unsigned count, int unsigned pool);
    occupancy[ch] += count;
    if (occupancy[ch] > occupancy_max[ch]) occupancy_max[ch] = occupancy[ch];
    if (occupancy[ch] > pool)
      fail($sformatf("channel %0d holds %0d of %0d", ch, occupancy[ch], pool));
  endtask

  // Check the one-header-per-tag rule for the row of a header slot
  task automatic note_header(int unsigned row_index, msg_tag_e tag);
    bit [7:0] mask;
    mask = row_tags.exists(row_index) ? row_tags[row_index] : 0;
    if (mask[tag]) fail($sformatf("two headers of tag %0d in row %0d", tag, row_index));
    row_tags[row_index] = mask | (8'd1 << tag);
  endtask

  function automatic int unsigned w_message_slots(logic [SlotW-1:0] header);
    int unsigned count;
    count = 1;
    for (int j = 0; j <= int'(header[4:3]); j++) count += header[5+j] ? 8 : 9;
    return count;
  endfunction

  function automatic bit slot_zero_above(logic [SlotW-1:0] slot, int unsigned bit_index);
    for (int i = bit_index; i < SlotW; i++) if (slot[i] !== 1'b0) return 1'b0;
    return 1'b1;
  endfunction

  // Take one body slot and mark its flit as carrying a message
  function automatic logic [SlotW-1:0] take_slot();
    flit_pad[stream_flit[0]-flit_base] = 0;
    last_flit = stream_flit[0];
    void'(stream_row.pop_front());
    void'(stream_flit.pop_front());
    void'(stream_pos.pop_front());
    return stream_slot.pop_front();
  endfunction

  function automatic logic [DataW-1:0] take_beat_data();
    logic [DataW-1:0] data;
    for (int m = 0; m < BeatSlots; m++) data[SlotW*m+:SlotW] = take_slot();
    return data;
  endfunction

  // In a saturated mix every request waits, so each run of responses is RESP_WEIGHT long
  task automatic check_weight(msg_tag_e tag);
    int unsigned expected;
    expected = (weight == 0) ? 1 : weight;
    if (tag == MsgR || tag == MsgB) begin
      resp_streak++;
    end else if (tag != MsgPad) begin
      if (test_name == "mix" && request_seen && win_start <= cycle && cycle < win_end) begin
        streaks_checked++;
        if (resp_streak != expected) begin
          fail($sformatf("%0d responses between requests, RESP_WEIGHT %0d", resp_streak, weight));
        end
      end
      request_seen = 1'b1;
      resp_streak  = 0;
    end
  endtask

  // Parse complete messages from the head of the slot stream
  task automatic parse_stream();
    logic [SlotW-1:0] head;
    msg_tag_e tag;
    int unsigned need;
    int unsigned beats;
    axi_ax_t ax;
    axi_b_t rsp;
    r_beat_t rb;
    w_beat_t wb;
    logic [StrbW-1:0] strb;
    logic [DataW-1:0] data;
    forever begin
      if (stream_slot.size() == 0) return;
      head = stream_slot[0];
      tag  = msg_tag_e'(head[2:0]);
      case (tag)
        MsgR: need = 1 + BeatSlots * (int'(head[12:11]) + 1);
        MsgW: need = w_message_slots(head);
        default: need = 1;
      endcase
      if (stream_slot.size() < need) return;
      if (tag != MsgPad) note_header(stream_row[0], tag);
      check_weight(tag);
      if (tag != MsgPad) flit_pad[stream_flit[0]-flit_base] = 0;
      msg_count[tag]++;
      if (win_start <= cycle && cycle < win_end) begin
        win_tag[tag]++;
        if (tag == MsgPad) win_pads++;
        else win_msgs++;
        if (tag == MsgR) begin
          win_r_beats += int'(head[12:11]) + 1;
          win_r_slots += need;
        end
      end
      header_flit = stream_flit[0];
      last_flit   = header_flit;
      void'(stream_slot.pop_front());
      void'(stream_row.pop_front());
      void'(stream_flit.pop_front());
      void'(stream_pos.pop_front());
      header_slots++;
      case (tag)
        MsgPad: begin
          pad_slots++;
          if (head != '0) fail("PAD slot not zero");
        end
        MsgAw, MsgAr: begin
          ax = head[87:3];
          if (!slot_zero_above(head, 88)) fail("AW/AR slot bits 127:88 not zero");
          if (tag == MsgAw) begin
            if (aw_exp.size() == 0) fail("AW without a staged AW");
            else if (ax != aw_exp[0]) fail($sformatf("AW %h expected %h", ax, aw_exp[0]));
            if (aw_exp.size() != 0) aw_exp.pop_front();
            aw_parsed++;
            consume(ChAw, 1, QPool);
          end else begin
            if (ar_exp.size() == 0) fail("AR without a staged AR");
            else if (ax != ar_exp[0]) fail($sformatf("AR %h expected %h", ax, ar_exp[0]));
            if (ar_exp.size() != 0) ar_exp.pop_front();
            consume(ChAr, 1, QPool);
          end
        end
        MsgB: begin
          rsp = head[12:3];
          if (!slot_zero_above(head, 13)) fail("B slot bits 127:13 not zero");
          if (b_exp.size() == 0) fail("B without a staged B");
          else if (rsp != b_exp[0]) fail($sformatf("B %h expected %h", rsp, b_exp[0]));
          if (b_exp.size() != 0) b_exp.pop_front();
          consume(ChB, 1, QPool);
        end
        MsgR: begin
          beats = int'(head[12:11]) + 1;
          if (!slot_zero_above(head, 22)) fail("R header bits 127:22 not zero");
          consume(ChR, beats, RPool);
          for (int j = 0; j < int'(beats); j++) begin
            data = take_beat_data();
            body_slots += BeatSlots;
            r_beats_parsed++;
            if (r_exp.size() == 0) begin
              fail("R beat without a staged beat");
              continue;
            end
            rb = r_exp.pop_front();
            if (rb.id != head[10:3]) fail($sformatf("R id %h expected %h", head[10:3], rb.id));
            if (rb.resp != head[14+2*j-:2]) fail("R resp differs");
            if (rb.data != data) fail($sformatf("R data differs in beat %0d", j));
            if (j < int'(beats) - 1 && rb.last) fail("R message continues past RLAST");
            if (j == int'(beats) - 1 && rb.last != head[21]) fail("R last flag differs");
          end
        end
        MsgW: begin
          beats = int'(head[4:3]) + 1;
          if (!slot_zero_above(head, 10)) fail("W header bits 127:10 not zero");
          if (aw_parsed <= w_bursts_done) fail("W message ahead of its AW");
          consume(ChW, beats, WPool);
          for (int j = 0; j < int'(beats); j++) begin
            if (head[5+j]) begin
              strb = '1;
              full_beats++;
            end else begin
              if (stream_pos[0] == SlotsPerRow - 1 || stream_pos[0] == SlotsPerFlit - 1) begin
                strobe_row_end++;
              end
              strb = take_slot();
              strobe_slots++;
            end
            data = take_beat_data();
            body_slots += BeatSlots;
            w_beats_parsed++;
            if (w_exp.size() == 0) begin
              fail("W beat without a staged beat");
              continue;
            end
            wb = w_exp.pop_front();
            if (head[5+j] != (wb.strb == '1)) fail("W full flag differs from the strobes");
            if (wb.strb != strb) fail("W strobes differ");
            if (wb.data != data) fail($sformatf("W data differs in beat %0d", j));
            if (j < int'(beats) - 1 && wb.last) fail("W message continues past WLAST");
            if (j == int'(beats) - 1 && wb.last != head[9]) fail("W last flag differs");
            if (wb.last) w_bursts_done++;
          end
        end
        default: fail($sformatf("reserved tag %0d", tag));
      endcase
      if (last_flit != header_flit) spanning++;
    end
  endtask

  // Check that every finished flit carried something besides PAD
  task automatic retire_flits();
    while (flit_pad.size() != 0 && (stream_flit.size() == 0 || stream_flit[0] != flit_base)) begin
      if (flit_pad[0] != 0) fail($sformatf("flit %0d holds only PAD slots", flit_base));
      void'(flit_pad.pop_front());
      flit_base++;
    end
  endtask

  // Take rows from the packer
  task automatic take_payload();
    if (!(payload.valid && payload.ready)) begin
      if (taking_row1) fail("row 1 missing after row 0");
      taking_row1 = 1'b0;
      return;
    end
    if (!payload.row) begin
      if (taking_row1) fail("row 0 presented where row 1 was due");
      held_row0   = payload.slots;
      taking_row1 = 1'b1;
      return;
    end
    if (!taking_row1) fail("row 1 without row 0");
    if (payload.slots[RowW-1-:SlotW] != '0) fail("row 1 position 7 not zero");
    taking_row1 = 1'b0;
    for (int s = 0; s < SlotsPerFlit; s++) begin
      stream_slot.push_back(
          s < SlotsPerRow ? held_row0[SlotW*s+:SlotW] :
                            payload.slots[SlotW*(s-SlotsPerRow)+:SlotW]);
      stream_row.push_back(2 * flit_count + (s < SlotsPerRow ? 0 : 1));
      stream_flit.push_back(flit_count);
      stream_pos.push_back(s);
    end
    flit_pad.push_back(1);
    flit_count++;
    if (win_start <= cycle && cycle < win_end) win_flits++;
  endtask

  // Record the pops of this cycle
  task automatic take_staging();
    if (link.state != LinkRun && (aw.ready || ar.ready || b_stage.ready)) begin
      fail("request or B taken outside RUN");
    end
    if (aw.ready) begin
      if (!aw.valid) fail("AW taken while not valid");
      else void'(aw_src.pop_front());
    end
    if (ar.ready) begin
      if (!ar.valid) fail("AR taken while not valid");
      else void'(ar_src.pop_front());
    end
    if (b_stage.ready) begin
      if (!b_stage.valid) fail("B taken while not valid");
      else void'(b_src.pop_front());
    end
    if (r.pop) begin
      if (!r.valid[0]) fail("R popped while empty");
      else void'(r_stage.pop_front());
    end
    if (w.pop) begin
      if (!w.valid[0]) fail("W popped while empty");
      else void'(w_stage.pop_front());
    end
  endtask

  // Drop everything on a link clear, as the other units do
  task automatic clear_all();
    aw_src.delete();
    ar_src.delete();
    b_src.delete();
    r_stage.delete();
    w_src.delete();
    w_stage.delete();
    r_active.delete();
    aw_exp.delete();
    ar_exp.delete();
    b_exp.delete();
    r_exp.delete();
    w_exp.delete();
    stream_slot.delete();
    stream_row.delete();
    stream_flit.delete();
    stream_pos.delete();
    flit_pad.delete();
    row_tags.delete();
    flit_base = flit_count;
    taking_row1 = 1'b0;
    aw_parsed = 0;
    w_bursts_done = 0;
    for (int ch = 0; ch < Channels; ch++) begin
      occupancy[ch] = 0;
      freed[ch] = '0;
    end
  endtask

  function automatic bit drained();
    return aw_src.size() == 0 && ar_src.size() == 0 && b_src.size() == 0 &&
        r_stage.size() == 0 && w_src.size() == 0 && w_stage.size() == 0 &&
        stream_slot.size() == 0 && !payload.valid && !taking_row1;
  endfunction

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    void'($urandom(seed));
    pct_aw = 20;
    pct_ar = 25;
    pct_b = 25;
    pct_r = 60;
    pct_w = 70;
    pct_take = 70;
    pct_free = 30;
    pct_full = 50;
    max_len = 16;
    r_streams = 3;
    saturate = 1'b0;
    starve = 1'b0;
    clear_test = 1'b0;
    weight = $urandom_range(15, 0);
    case (test_name)
      "random": ;
      "starve": begin
        starve = 1'b1;
        pct_take = 90;
        pct_r = 90;
        pct_aw = 40;
      end
      "clear":  clear_test = 1'b1;
      "wstrobe": begin
        pct_ar = 0;
        pct_b = 0;
        pct_r = 0;
        pct_aw = 40;
        pct_w = 100;
        pct_full = 30;
        pct_take = 100;
      end
      "rstream": begin
        saturate = 1'b1;
        pct_aw = 0;
        pct_ar = 0;
        pct_b = 0;
        pct_take = 100;
        max_len = 4;
        r_streams = 1;
      end
      "dense": begin
        saturate = 1'b1;
        pct_r = 0;
        pct_take = 100;
        pct_aw = 100;
        pct_w = 0;
        max_len = 1;
      end
      "mix": begin
        saturate  = 1'b1;
        pct_take  = 100;
        pct_full  = 80;
        max_len   = 4;
        r_streams = 2;
      end
      default: begin
        $display("unknown test %s", test_name);
        $finish;
      end
    endcase
    win_start = 1000;
    win_end   = run_cycles - 500;
  endtask

  initial begin
    bit hold;
    bit stop;
    int unsigned quiet;
    int unsigned limit;
    real slots_per_cycle;
    real beats_per_33;
    real msgs_per_flit;

    configure();
    $display("test %s seed %0d cycles %0d resp_weight %0d", test_name, seed, run_cycles, weight);
    rst_n = 1'b0;
    clear_all();
    credit_rotor = 0;
    link.clear = 1'b0;
    link.open = 1'b1;
    link.data_ok = 1'b1;
    link.full_resend = 1'b0;
    link.state = LinkRun;
    link.resp_weight = 4'(weight);
    link.nak_holdoff = '0;
    link.replay_timeout = '0;
    payload.ready = 1'b0;
    peer.valid = 1'b0;
    peer.hdr = '0;
    drive_staging();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    limit = run_cycles + 20000;
    quiet = 0;
    for (cycle = 0; cycle < limit; cycle++) begin
      @(negedge clk);
      stop  = (cycle >= run_cycles);
      quiet = (stop && drained()) ? quiet + 1 : 0;
      if (quiet > 16) break;
      hold = starve && ((cycle / 1500) % 2 == 1) && !stop;
      generate_traffic(stop);
      stage_w(stop);
      far_receiver(hold);
      link.clear = clear_test && !stop && ($urandom_range(999, 0) < 3);
      link.state = (!saturate && !stop && (cycle % 2000) >= 1900) ? LinkSync : LinkRun;
      drive_staging();
      if (taking_row1) payload.ready = 1'b1;
      else payload.ready = !link.clear && (cycle % 2 == 0) && chance(pct_take);
      #1;
      if (link.clear) begin
        clears++;
        clear_all();
      end else begin
        take_staging();
        take_payload();
      end
      parse_stream();
      retire_flits();
      if (cycle % 5000 == 0) begin
        $display("[%0d] flits %0d, R beats %0d, W beats %0d, AW %0d, AR %0d, B %0d, errors %0d",
                 cycle, flit_count, r_beats_parsed, w_beats_parsed, msg_count[MsgAw],
                 msg_count[MsgAr], msg_count[MsgB], errors);
      end
    end

    // Check that everything staged came out
    if (!drained()) fail("staging or slot stream not drained at the end");
    if (aw_exp.size() + ar_exp.size() + b_exp.size() + r_exp.size() + w_exp.size() != 0) begin
      fail($sformatf(
           "items never sent: AW %0d AR %0d B %0d R %0d W %0d",
           aw_exp.size(),
           ar_exp.size(),
           b_exp.size(),
           r_exp.size(),
           w_exp.size()
           ));
    end

    $display("flits %0d, headers %0d, PAD %0d, body %0d, strobe slots %0d, full beats %0d",
             flit_count, header_slots, pad_slots, body_slots, strobe_slots, full_beats);
    $display("messages spanning flits %0d, strobe slots ending a row %0d", spanning,
             strobe_row_end);
    if (test_name == "wstrobe" && strobe_row_end == 0) fail("no strobe slot at a row end");
    if (spanning == 0 && test_name != "dense") fail("no message spans two flits");
    $display("peak occupancy R %0d/%0d W %0d/%0d AW %0d/%0d AR %0d/%0d B %0d/%0d",
             occupancy_max[ChR], RPool, occupancy_max[ChW], WPool, occupancy_max[ChAw], QPool,
             occupancy_max[ChAr], QPool, occupancy_max[ChB], QPool);

    // Measure the steady-state rates
    if (saturate) begin
      slots_per_cycle = 15.0 * win_flits / (win_end - win_start);
      $display("window %0d cycles: %0d flits, %.3f slots/cycle, %.3f non-PAD slots/cycle",
               win_end - win_start, win_flits, slots_per_cycle,
               (15.0 * win_flits - win_pads) / (win_end - win_start));
      if (slots_per_cycle < 7.45) fail("flit rate below one every two cycles");
      if (test_name == "rstream") begin
        beats_per_33 = 33.0 * win_r_beats / win_r_slots;
        $display("R: %.3f beats per 33 slots, %.3f beats/cycle", beats_per_33,
                 1.0 * win_r_beats / (win_end - win_start));
        if (beats_per_33 < 3.999) fail("R messages not four beats per 33 slots");
        if (win_pads != 0) fail("PAD slots in a saturated R stream");
      end
      if (test_name == "dense") begin
        msgs_per_flit = 1.0 * win_msgs / win_flits;
        $display("dense: %.3f messages per flit (6 allowed)", msgs_per_flit);
        if (msgs_per_flit < 5.99) fail("dense single-slot stream leaves allowed slots empty");
      end
      if (test_name == "mix") begin
        $display("mix: R %0d, B %0d, AW %0d, AR %0d, W %0d messages, %0d response runs checked",
                 win_tag[MsgR], win_tag[MsgB], win_tag[MsgAw], win_tag[MsgAr], win_tag[MsgW],
                 streaks_checked);
        if (win_pads > win_flits / 20) fail("saturated mix leaves PAD slots");
        if (streaks_checked < 100) fail("too few response runs to check RESP_WEIGHT");
        if (win_tag[MsgAw] < win_tag[MsgAr] / 4 || win_tag[MsgAr] < win_tag[MsgW] / 4 ||
            win_tag[MsgW] < win_tag[MsgAr] / 4) begin
          fail("a request channel is starved");
        end
      end
    end

    if (msg_count[MsgAw] + msg_count[MsgAr] + msg_count[MsgB] + r_beats_parsed + w_beats_parsed == 0)
      fail("nothing was sent");
    if (clear_test) begin
      $display("link clears %0d", clears);
      if (clears < 10) fail("too few link clears");
    end
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
