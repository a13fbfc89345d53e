// Sequencing and replay

module bry_replay #(
    parameter int unsigned SeqW = bry_pkg::SeqW,
    parameter int unsigned ReplayDepth = bry_pkg::ReplayDepth,
    parameter int unsigned SlotW = bry_pkg::SlotW
) (
    input logic               clk,
    input logic               rst_n,
          bry_payload_if.dst  payload,
          bry_flit_if.src     tx,
          bry_peer_if.dst     peer,
          bry_rxstate_if.dst  rxstate,
          bry_credit_if.dst   credit,
          bry_link_if.dst     link,
          bry_event_if.replay evt
);

  import bry_pkg::LinkRun;
  import bry_pkg::FlitData;
  import bry_pkg::FlitNull;
  import bry_pkg::NakSingle;
  import bry_pkg::credit_ch_e;
  import bry_pkg::ChR;
  import bry_pkg::ChW;
  import bry_pkg::ChAw;
  import bry_pkg::ChAr;
  import bry_pkg::ChB;

  localparam int unsigned HdrSeqW = bry_pkg::SeqW;
  localparam int unsigned RowW = bry_pkg::SlotsPerRow * SlotW;
  // Send window
  localparam int unsigned Window = bry_pkg::send_window(ReplayDepth, SeqW);
  localparam int unsigned MapW = $clog2(Window);
  localparam int unsigned EntryW = $clog2(ReplayDepth);
  localparam int unsigned RamAW = EntryW + 1;
  localparam int unsigned HoldW = 12;
  localparam int unsigned TimeoutW = 16;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [MapW-1:0] idx_t;

  if ((ReplayDepth & (ReplayDepth - 1)) != 0 || ReplayDepth < 2) begin : g_depth_check
    $error("ReplayDepth must be a power of two");
  end
  if (SeqW < 4 || SeqW > HdrSeqW) begin : g_seq_check
    $error("SeqW must lie between 4 and 10");
  end

  // Flit slot state
  logic phase;
  logic slot_resend;
  logic slot_new;
  seq_t slot_seq;
  entry_t slot_entry;
  logic bypass;
  credit_ch_e credit_ch;

  // Sequencing and the free walker
  seq_t next_seq;
  seq_t base;
  seq_t cum;
  logic sack_on;
  seq_t sack_pos;
  seq_t sack_end;
  logic sack_seen;
  seq_t sack_nak;

  // Sequence map, indexed by sequence modulo the window
  logic [Window-1:0] map_valid;
  logic [Window-1:0][EntryW-1:0] map_entry;
  logic free_valid;
  logic nak_seq_valid;
  entry_t nak_seq_entry;
  logic recent_next_valid;
  entry_t recent_next_entry;
  entry_t first_entry;
  entry_t second_entry;

  // Free list, with entries never used since the clear handed out first
  logic [EntryW:0] fresh;
  logic [ReplayDepth-1:0][EntryW-1:0] free_mem;
  entry_t free_rd;
  entry_t free_wr;
  logic [EntryW:0] free_cnt;

  // Write-holding register for row 1
  logic hold_load;
  logic hold_drain;
  logic hold_valid;
  entry_t hold_entry;
  logic [RowW-1:0] hold_data;

  // Resend state
  logic resend_on;
  seq_t resend_pos;
  seq_t resend_end;
  logic nak_new;
  entry_t nak_entry;
  logic nak_hold_on;
  seq_t nak_hold_seq;
  logic [HoldW-1:0] nak_hold_cnt;
  logic full_hold_on;
  logic [HoldW-1:0] full_hold_cnt;
  logic [TimeoutW-1:0] timeout_cnt;
  logic retrain_req;

  // Run of flits resent recently
  seq_t recent_from;
  seq_t recent_next;
  logic [HoldW-1:0] recent_wait;

  // Scan results from the row 0 cycle
  logic full_go_q;
  logic full_retrain_q;
  seq_t scan_start_q;
  logic scan_found1_q;
  logic scan_found2_q;
  idx_t scan_first_q;
  idx_t scan_second_q;

  // Replay SRAM port
  logic ram_rd_req;
  logic ram_wr_req;
  logic [RamAW-1:0] ram_addr;
  logic [RowW-1:0] ram_wr_data;
  logic [RowW-1:0] ram_rd_data;

  // Window and free-entry tests
  seq_t held_span;
  seq_t open_span;
  logic window_open;
  logic free_any;
  entry_t new_entry;

  assign held_span   = next_seq - base;
  assign open_span   = next_seq - cum;
  assign window_open = {1'b0, held_span} < (SeqW + 1)'(Window);

  function automatic logic in_window(input seq_t s, input seq_t oldest, input seq_t span);
    return (s - oldest) < span;
  endfunction

  // Walk the map one sequence a cycle, cumulative target first, then the SACK run
  logic   walk_cum;
  logic   walk_sack;
  idx_t   free_idx;
  logic   free_en;
  entry_t free_entry;

  assign walk_cum = base != cum;
  assign walk_sack = !walk_cum && sack_on;
  assign free_idx = walk_cum ? base[MapW-1:0] : sack_pos[MapW-1:0];
  assign free_en = (walk_cum || (walk_sack && in_window(sack_pos, base, held_span))) && free_valid;

  // Check peer headers
  logic hdr_use;
  seq_t peer_ack;
  seq_t peer_nak_seq;
  logic peer_nak;
  logic peer_single;
  seq_t ack_next;
  seq_t ack_dist;
  seq_t nak_dist;
  seq_t run_len;
  logic nak_held;
  logic hdr_ok;
  logic hdr_err;
  seq_t target;
  logic cum_adv;
  logic sack_set;
  logic nak_want;
  logic resend_busy;
  logic nak_act;

  assign hdr_use = peer.valid && (peer.hdr.link_state == LinkRun) && (link.state == LinkRun) &&
      (peer.hdr.credit_ch <= ChB);
  assign peer_ack = peer.hdr.ack[SeqW-1:0];
  assign peer_nak_seq = peer.hdr.nak_seq[SeqW-1:0];
  assign peer_nak = peer.hdr.nak_valid;
  assign peer_single = peer.hdr.nak_mode == NakSingle;
  assign ack_next = peer_ack + 1'b1;
  assign ack_dist = ack_next - base;
  assign nak_dist = peer_nak_seq - base;
  assign run_len = peer_ack - peer_nak_seq;
  assign nak_held = nak_seq_valid && !(free_en && (free_idx == peer_nak_seq[MapW-1:0]));

  always_comb begin
    if (peer_nak) begin
      hdr_ok = (nak_dist < held_span) && nak_held &&
          (({1'b0, nak_dist} + {1'b0, run_len}) < {1'b0, held_span});
      target = peer_nak_seq;
      cum_adv = nak_dist > (cum - base);
    end else begin
      hdr_ok  = ack_dist <= held_span;
      target  = ack_next;
      cum_adv = ack_dist > (cum - base);
    end
  end

  assign hdr_err  = hdr_use && !hdr_ok;
  assign sack_set = hdr_use && hdr_ok && peer_nak && peer_single && (run_len != '0);

  // Carry on the SACK walk while headers repeat the NAK of the same gap. Restarting it at every
  // header, which comes each flit, would free only the first entries of the run.
  logic sack_same;
  seq_t sack_step;
  seq_t sack_pos_d;
  seq_t sack_off;

  assign sack_same  = sack_seen && (peer_nak_seq == sack_nak);
  assign sack_step  = walk_sack ? sack_pos + 1'b1 : sack_pos;
  assign sack_pos_d = (sack_set && !sack_same) ? peer_nak_seq + 1'b1 : sack_step;
  assign sack_off   = sack_pos_d - peer_nak_seq - 1'b1;

  // Trim a NAK against the run resent recently. A NAK inside the run was sent before the resend
  // reached the far side. While a resend adds to the run, such a NAK waits for the next header.
  logic recent_grow;
  seq_t recent_span;
  logic nak_near_recent;
  logic nak_in_recent;
  logic ack_in_recent;
  logic recent_next_held;
  logic nak_covered;
  logic nak_trim;
  seq_t nak_start;

  assign recent_span = recent_next - recent_from;
  assign nak_near_recent = (peer_nak_seq - recent_from) <= recent_span;
  assign nak_in_recent = (peer_nak_seq - recent_from) < recent_span;
  assign ack_in_recent = (peer_ack - recent_from) < recent_span;
  assign recent_next_held = recent_next_valid && !(free_en && (free_idx == recent_next[MapW-1:0]));
  assign nak_covered = (nak_in_recent && (peer_single || ack_in_recent)) ||
      (nak_near_recent && recent_grow);
  assign nak_trim = nak_in_recent && recent_next_held;
  assign nak_start = nak_trim ? recent_next : peer_nak_seq;

  assign nak_want = hdr_use && hdr_ok && peer_nak && !nak_covered &&
      !(nak_hold_on && (nak_hold_seq == peer_nak_seq));
  assign nak_act = nak_want && !resend_busy;

  // Apply the timer settings, zero acting as one
  logic [HoldW-1:0] holdoff_limit;
  logic [TimeoutW-1:0] timeout_limit;
  logic timeout_hit;

  assign holdoff_limit = (link.nak_holdoff == '0) ? HoldW'(1) : link.nak_holdoff;
  assign timeout_limit = (link.replay_timeout == '0) ? TimeoutW'(1) : link.replay_timeout;
  assign timeout_hit   = timeout_cnt >= timeout_limit;

  // Scan the resend range in the row 0 cycle. The scan sees the map after this cycle's free, and
  // it keeps a second candidate because the walker can free the first in the row 1 cycle.
  logic full_go;
  seq_t resend_start;
  logic resend_range_ok;
  seq_t scan_start;
  seq_t scan_len;
  logic scan_ok;
  logic scan_found1;
  logic scan_found2;
  idx_t scan_first;
  idx_t scan_second;

  assign full_go = !phase && link.data_ok && !full_hold_on &&
      (retrain_req || (timeout_hit && !resend_on));
  // Bound resends by the first unacknowledged sequence, not by the oldest held entry. The free
  // walk lags a cumulative ack by up to a window, and its entries must not go out again.
  assign resend_start = in_window(resend_pos, cum, open_span) ? resend_pos : cum;
  assign resend_range_ok = in_window(
      resend_end, cum, open_span
  ) && ((resend_start - cum) <= (resend_end - cum));
  assign scan_start = full_go ? cum : resend_start;
  assign scan_len = full_go ? open_span - 1'b1 : resend_end - resend_start;
  assign scan_ok = full_go || (resend_on && resend_range_ok);

  // Register the scan of the valid bits (u_valid below)
  always_ff @(posedge clk) begin
    full_go_q      <= full_go;
    full_retrain_q <= retrain_req;
    scan_start_q   <= scan_start;
    scan_found1_q  <= scan_ok && scan_found1 && (SeqW'(scan_first) <= scan_len);
    scan_found2_q  <= scan_ok && scan_found2 && (SeqW'(scan_second) <= scan_len);
    scan_first_q   <= scan_first;
    scan_second_q  <= scan_second;
  end

  // Choose a resend for the next slot in the row 1 cycle
  seq_t   first_seq;
  seq_t   second_seq;
  logic   first_freed;
  logic   nak_freed;
  logic   fire_full;
  logic   use_nak;
  logic   try_resend;
  logic   pick_second;
  logic   scan_hit;
  logic   cand_found;
  seq_t   cand_seq;
  entry_t cand_entry;
  seq_t   end_seq;
  logic   take_resend;
  logic   resend_on_after;

  assign first_seq = scan_start_q + SeqW'(scan_first_q);
  assign second_seq = scan_start_q + SeqW'(scan_second_q);
  assign first_freed = free_en && (free_idx == first_seq[MapW-1:0]);
  assign nak_freed = free_en && (free_idx == resend_pos[MapW-1:0]);
  assign fire_full = phase && full_go_q && link.data_ok && (open_span != '0) &&
      (full_retrain_q || !resend_on) && !link.clear;
  assign use_nak = !fire_full && nak_new;
  assign try_resend = phase && link.data_ok && (fire_full || resend_on);
  assign pick_second = scan_found1_q && first_freed;
  assign end_seq = fire_full ? next_seq - 1'b1 : resend_end;
  assign scan_hit = scan_found1_q && (!first_freed || scan_found2_q);

  // The flit sent in this slot was not in the scan, so a full resend that finds nothing older
  // takes it as its first flit, with row 1 from the write-holding register
  always_comb begin
    if (use_nak) begin
      cand_found = !nak_freed;
      cand_seq   = resend_pos;
      cand_entry = nak_entry;
    end else if (scan_hit) begin
      cand_found = 1'b1;
      cand_seq   = pick_second ? second_seq : first_seq;
      cand_entry = pick_second ? second_entry : first_entry;
    end else begin
      cand_found = fire_full && slot_new;
      cand_seq   = slot_seq;
      cand_entry = slot_entry;
    end
  end

  assign take_resend = try_resend && cand_found && !link.clear;
  assign recent_grow = take_resend && (cand_seq == recent_next) &&
      ({1'b0, recent_span} < (SeqW + 1)'(Window));
  assign resend_on_after = try_resend ? (cand_found && (cand_seq != end_seq)) : resend_on;
  assign resend_busy = phase ? resend_on_after : (resend_on || (full_go && retrain_req));

  // Choose a new flit or NULL in the row 0 cycle. The packer shows its next row 0 only after row 1
  // is taken, so a new flit cannot be chosen a cycle earlier as a resend is.
  logic new_ok;
  logic new_go;
  logic row0_resend;

  // A retrain's full resend goes out ahead of any new flit. The link state machine raises its
  // request in the cycle that data_ok rises, a cycle before retrain_req.
  assign new_ok = !phase && !slot_resend && link.data_ok && free_any && window_open &&
      !link.clear && !link.full_resend && !(full_go && retrain_req);
  assign new_go = new_ok && payload.valid && !payload.row;
  assign row0_resend = !phase && slot_resend && !link.clear;
  assign payload.ready = phase ? slot_new : new_ok;

  // Advance the slot phase and the credit channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 1'b0;
      credit_ch <= ChR;
    end else begin
      phase <= !phase;
      if (phase) begin
        unique case (credit_ch)
          ChR: credit_ch <= ChW;
          ChW: credit_ch <= ChAw;
          ChAw: credit_ch <= ChAr;
          ChAr: credit_ch <= ChB;
          default: credit_ch <= ChR;
        endcase
      end
    end
  end

  // Register the slot choice
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      slot_resend <= 1'b0;
      slot_new <= 1'b0;
      bypass <= 1'b0;
    end else if (phase) begin
      slot_resend <= take_resend;
      slot_new <= 1'b0;
      bypass <= 1'b0;
    end else begin
      slot_new <= new_go;
      bypass   <= slot_resend && hold_valid && (hold_entry == slot_entry);
    end
  end

  always_ff @(posedge clk) begin
    if (phase) begin
      slot_seq   <= cand_seq;
      slot_entry <= cand_entry;
    end else if (!slot_resend) begin
      slot_seq   <= next_seq;
      slot_entry <= new_entry;
    end
  end

  // Update sequence numbers and freeing targets
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      next_seq <= '0;
      base <= '0;
      cum <= '0;
      sack_on <= 1'b0;
      sack_seen <= 1'b0;
    end else begin
      if (new_go) next_seq <= next_seq + 1'b1;
      if (walk_cum) base <= base + 1'b1;
      if (walk_sack) begin
        if (sack_pos == sack_end) sack_on <= 1'b0;
      end
      if (sack_set) sack_on <= sack_off < run_len;
      if (hdr_use && hdr_ok) sack_seen <= sack_set;
      if (cum_adv && hdr_use && hdr_ok) cum <= target;
    end
  end

  always_ff @(posedge clk) begin
    sack_pos <= sack_pos_d;
    if (sack_set) begin
      sack_end <= peer_ack;
      sack_nak <= peer_nak_seq;
    end
  end

  // Keep the valid bit of each sequence and scan the bits for resends
  bry_replay_valid #(
      .Window(Window)
  ) u_valid (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (link.clear),
      .set         (new_go),
      .set_index   (next_seq[MapW-1:0]),
      .free        (free_en),
      .free_index  (free_idx),
      .free_valid  (free_valid),
      .nak_index   (peer_nak_seq[MapW-1:0]),
      .nak_valid   (nak_seq_valid),
      .recent_index(recent_next[MapW-1:0]),
      .recent_valid(recent_next_valid),
      .scan_start  (scan_start[MapW-1:0]),
      .found_first (scan_found1),
      .first       (scan_first),
      .found_second(scan_found2),
      .second      (scan_second),
      .valid       (map_valid)
  );

  // Keep the entry of each sequence
  bry_replay_entry #(
      .Window(Window),
      .EntryW(EntryW)
  ) u_entry (
      .clk         (clk),
      .set         (new_go),
      .set_index   (next_seq[MapW-1:0]),
      .set_entry   (new_entry),
      .free_index  (free_idx),
      .free_entry  (free_entry),
      .nak_index   (peer_nak_seq[MapW-1:0]),
      .nak_entry   (nak_seq_entry),
      .recent_index(recent_next[MapW-1:0]),
      .recent_entry(recent_next_entry),
      .first_index (first_seq[MapW-1:0]),
      .first_entry (first_entry),
      .second_index(second_seq[MapW-1:0]),
      .second_entry(second_entry),
      .entry       (map_entry)
  );

  // Pop and push the free list
  bry_replay_free #(
      .Depth(ReplayDepth)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (link.clear),
      .pop       (new_go),
      .push      (free_en),
      .push_entry(free_entry),
      .any       (free_any),
      .next_entry(new_entry),
      .fresh     (fresh),
      .mem       (free_mem),
      .rd        (free_rd),
      .wr        (free_wr),
      .count     (free_cnt)
  );

  // Track the resend range and the NAK holdoff
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      resend_on <= 1'b0;
      nak_new <= 1'b0;
      nak_hold_on <= 1'b0;
      nak_hold_cnt <= '0;
    end else begin
      if (try_resend) resend_on <= resend_on_after;
      if (nak_act) resend_on <= 1'b1;
      // End a NAK resend when the link leaves RUN. The full resend after the retrain replaces it,
      // and a stale resend would otherwise send one slot ahead of the oldest held flit.
      if (!link.data_ok) resend_on <= 1'b0;
      nak_new <= !phase && nak_act;
      if (nak_act) begin
        nak_hold_on  <= 1'b1;
        nak_hold_cnt <= holdoff_limit;
      end else if (nak_hold_on) begin
        if (nak_hold_cnt <= HoldW'(1)) nak_hold_on <= 1'b0;
        nak_hold_cnt <= nak_hold_cnt - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (nak_act) begin
      resend_pos   <= nak_start;
      resend_end   <= peer_single ? peer_nak_seq : peer_ack;
      nak_hold_seq <= peer_nak_seq;
    end else if (try_resend) begin
      if (cand_found) resend_pos <= cand_seq + 1'b1;
      resend_end <= end_seq;
    end
    nak_entry <= nak_trim ? recent_next_entry : nak_seq_entry;
  end

  // Track the run resent recently. Its first flit leaves NAK_HOLDOFF cycles after the NAK and each
  // later one a slot after the one before, so no flit stays longer than NAK_HOLDOFF after its own
  // resend. The run is emptied once the free walk passes it, so that a wrapped sequence never
  // matches it.
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      recent_from <= '0;
      recent_next <= '0;
      recent_wait <= '0;
    end else if (nak_act && !nak_trim) begin
      recent_from <= peer_nak_seq;
      recent_next <= peer_nak_seq;
      recent_wait <= holdoff_limit;
    end else begin
      if (recent_grow) recent_next <= recent_next + 1'b1;
      if (recent_wait > HoldW'(1)) recent_wait <= recent_wait - 1'b1;

      if ((recent_span != '0) && (base == recent_next)) begin
        recent_from <= recent_next;
      end else if ((recent_span != '0) && (recent_wait <= HoldW'(1)) && phase) begin
        recent_from <= recent_from + 1'b1;
      end
    end
  end

  // Start full resends on replay timeout and retrain, with their own holdoff
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      retrain_req   <= 1'b0;
      full_hold_on  <= 1'b0;
      full_hold_cnt <= '0;
      timeout_cnt   <= '0;
    end else begin
      if (link.full_resend) begin
        retrain_req <= 1'b1;
      end else if (phase ? (full_go_q && full_retrain_q && (fire_full || (open_span == '0))) :
                   full_hold_on) begin
        retrain_req <= 1'b0;
      end

      if (fire_full) begin
        full_hold_on  <= 1'b1;
        full_hold_cnt <= holdoff_limit;
      end else if (full_hold_on) begin
        if (full_hold_cnt <= HoldW'(1)) full_hold_on <= 1'b0;
        full_hold_cnt <= full_hold_cnt - 1'b1;
      end

      if ((hdr_use && hdr_ok && cum_adv) || (open_span == '0) || fire_full) begin
        timeout_cnt <= '0;
      end else if (link.data_ok && !timeout_hit) begin
        timeout_cnt <= timeout_cnt + 1'b1;
      end
    end
  end

  // Share the SRAM port and drive the transmit rows
  bry_replay_send #(
      .SeqW (SeqW),
      .Depth(ReplayDepth),
      .SlotW(SlotW)
  ) u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (link.clear),
      .phase        (phase),
      .row0_resend  (row0_resend),
      .new_go       (new_go),
      .new_entry    (new_entry),
      .slot_resend  (slot_resend),
      .slot_new     (slot_new),
      .slot_entry   (slot_entry),
      .slot_seq     (slot_seq),
      .take_resend  (take_resend),
      .cand_entry   (cand_entry),
      .bypass       (bypass),
      .payload_slots(payload.slots),
      .tx_slots     (tx.slots),
      .ram_rd_req   (ram_rd_req),
      .ram_wr_req   (ram_wr_req),
      .ram_addr     (ram_addr),
      .ram_wr_data  (ram_wr_data),
      .ram_rd_data  (ram_rd_data),
      .hold_load    (hold_load),
      .hold_drain   (hold_drain),
      .hold_valid   (hold_valid),
      .hold_entry   (hold_entry),
      .hold_data    (hold_data)
  );

  bry_ram_1rw #(
      .Depth(2 * ReplayDepth),
      .Width(RowW)
  ) u_ram (
      .clk    (clk),
      .en     (ram_rd_req || ram_wr_req),
      .wr     (ram_wr_req),
      .addr   (ram_addr),
      .wr_data(ram_wr_data),
      .rd_data(ram_rd_data)
  );

  // Send one row every cycle
  assign tx.valid = 1'b1;
  assign tx.row   = phase;

  // Build the header
  always_comb begin
    tx.hdr            = '0;
    tx.hdr.flit_type  = (row0_resend || new_go) ? FlitData : FlitNull;
    tx.hdr.link_state = link.state;
    tx.hdr.seq        = HdrSeqW'(row0_resend ? slot_seq : next_seq);
    tx.hdr.ack        = HdrSeqW'(rxstate.ack[SeqW-1:0]);
    tx.hdr.nak_valid  = rxstate.nak_valid;
    tx.hdr.nak_mode   = rxstate.nak_mode;
    tx.hdr.nak_seq    = HdrSeqW'(rxstate.nak_seq[SeqW-1:0]);
    tx.hdr.credit_ch  = credit_ch;
    tx.hdr.credit_cnt = credit.freed[credit_ch];
  end

  // Register the events for the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.nak_rx <= 1'b0;
      evt.resend <= 1'b0;
      evt.full_resend <= 1'b0;
      evt.replay_proto_err <= 1'b0;
    end else begin
      evt.nak_rx <= nak_act && !link.clear;
      evt.resend <= take_resend;
      evt.full_resend <= fire_full;
      evt.replay_proto_err <= hdr_err && !link.clear;
    end
  end

endmodule
