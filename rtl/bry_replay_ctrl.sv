// Replay sequencing and resend control

module bry_replay_ctrl #(
    parameter  int unsigned SeqW        = bry_pkg::SeqW,
    parameter  int unsigned ReplayDepth = bry_pkg::ReplayDepth,
    localparam int unsigned Window      = bry_pkg::send_window(ReplayDepth, SeqW),
    localparam int unsigned MapW        = $clog2(Window),
    localparam int unsigned EntryW      = $clog2(ReplayDepth),
    localparam int unsigned HoldW       = 12,
    localparam int unsigned TimeoutW    = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Payload handshake and transmit header
    input  logic                              payload_valid,
    output logic                              payload_ready,
    input  logic                              payload_row,
    output logic                              tx_valid,
    output logic                              tx_row,
    output bry_pkg::flit_hdr_t                tx_hdr,
    // Peer header, receive state, link control and events
           bry_peer_if.dst                    peer,
           bry_rxstate_if.dst                 rxstate,
           bry_credit_if.dst                  credit,
           bry_link_if.dst                    link,
           bry_event_if.replay                evt,
    // Slot choice to the send path
    output logic                              phase,
    output logic                              row0_resend,
    output logic                              new_go,
    output logic                              slot_resend,
    output logic                              slot_new,
    output logic               [    SeqW-1:0] slot_seq,
    output logic               [  EntryW-1:0] slot_entry,
    output logic                              take_resend,
    output logic               [  EntryW-1:0] cand_entry,
    output logic                              bypass,
    input  logic                              hold_valid,
    input  logic               [  EntryW-1:0] hold_entry,
    // Map lookups and the resend scan
    output logic               [    MapW-1:0] set_index,
    output logic                              free_en,
    output logic               [    MapW-1:0] free_idx,
    input  logic                              free_valid,
    output logic               [    MapW-1:0] nak_index,
    input  logic                              nak_seq_valid,
    input  logic               [  EntryW-1:0] nak_seq_entry,
    output logic               [    MapW-1:0] recent_index,
    input  logic                              recent_next_valid,
    input  logic               [  EntryW-1:0] recent_next_entry,
    output logic               [    MapW-1:0] scan_index,
    input  logic                              scan_found1,
    input  logic               [    MapW-1:0] scan_first,
    input  logic                              scan_found2,
    input  logic               [    MapW-1:0] scan_second,
    output logic               [    MapW-1:0] first_index,
    input  logic               [  EntryW-1:0] first_entry,
    output logic               [    MapW-1:0] second_index,
    input  logic               [  EntryW-1:0] second_entry,
    // Free list
    input  logic                              free_any,
    input  logic               [  EntryW-1:0] new_entry,
    // State for the checkers and proofs
    output logic               [    SeqW-1:0] next_seq,
    output logic               [    SeqW-1:0] base,
    output logic               [    SeqW-1:0] cum,
    output logic                              sack_on,
    output logic               [    SeqW-1:0] sack_pos,
    output logic               [    SeqW-1:0] sack_end,
    output logic               [    SeqW-1:0] held_span,
    output logic                              window_open,
    output logic                              new_ok,
    output logic                              hdr_use,
    output logic                              hdr_ok,
    output logic                              cum_adv,
    output logic               [    SeqW-1:0] target,
    output logic               [TimeoutW-1:0] timeout_cnt,
    output logic               [    SeqW-1:0] peer_ack,
    output logic               [    SeqW-1:0] peer_nak_seq,
    output logic                              peer_single,
    output logic                              nak_act,
    output logic                              nak_new,
    output logic                              resend_on,
    output logic                              fire_full,
    output logic                              full_retrain_q,
    output logic               [    SeqW-1:0] cand_seq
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

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [MapW-1:0] idx_t;

  if ((ReplayDepth & (ReplayDepth - 1)) != 0 || ReplayDepth < 2) begin : g_depth_check
    $error("ReplayDepth must be a power of two");
  end
  if (SeqW < 4 || SeqW > HdrSeqW) begin : g_seq_check
    $error("SeqW must lie between 4 and 10");
  end

  // Credit field channel
  credit_ch_e credit_ch;

  // Last SACK taken
  logic sack_seen;
  seq_t sack_nak;

  // Resend state
  seq_t resend_pos;
  seq_t resend_end;
  entry_t nak_entry;
  logic nak_hold_on;
  seq_t nak_hold_seq;
  logic [HoldW-1:0] nak_hold_cnt;
  logic full_hold_on;
  logic [HoldW-1:0] full_hold_cnt;
  logic retrain_req;

  // Run of flits resent recently
  seq_t recent_from;
  seq_t recent_next;
  logic [HoldW-1:0] recent_wait;

  // Scan results from the row 0 cycle
  logic full_go_q;
  seq_t scan_start_q;
  logic scan_found1_q;
  logic scan_found2_q;
  idx_t scan_first_q;
  idx_t scan_second_q;

  // Window test
  seq_t open_span;

  assign held_span   = next_seq - base;
  assign open_span   = next_seq - cum;
  assign window_open = {1'b0, held_span} < (SeqW + 1)'(Window);

  function automatic logic in_window(input seq_t s, input seq_t oldest, input seq_t span);
    return (s - oldest) < span;
  endfunction

  // Walk the map one sequence a cycle, cumulative target first, then the SACK run
  logic walk_cum;
  logic walk_sack;

  assign walk_cum = base != cum;
  assign walk_sack = !walk_cum && sack_on;
  assign free_idx = walk_cum ? base[MapW-1:0] : sack_pos[MapW-1:0];
  assign free_en = (walk_cum || (walk_sack && in_window(sack_pos, base, held_span))) && free_valid;

  // Check peer headers
  logic peer_nak;
  seq_t ack_next;
  seq_t ack_dist;
  seq_t nak_dist;
  seq_t run_len;
  logic nak_held;
  logic hdr_err;
  logic sack_set;
  logic nak_want;
  logic resend_busy;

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
  assign nak_index = peer_nak_seq[MapW-1:0];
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
  assign recent_index = recent_next[MapW-1:0];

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

  assign scan_index = scan_start[MapW-1:0];

  // Register the scan of the valid bits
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
  seq_t first_seq;
  seq_t second_seq;
  logic first_freed;
  logic nak_freed;
  logic use_nak;
  logic try_resend;
  logic pick_second;
  logic scan_hit;
  logic cand_found;
  seq_t end_seq;
  logic resend_on_after;

  assign first_seq = scan_start_q + SeqW'(scan_first_q);
  assign second_seq = scan_start_q + SeqW'(scan_second_q);
  assign first_index = first_seq[MapW-1:0];
  assign second_index = second_seq[MapW-1:0];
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
  // A retrain's full resend goes out ahead of any new flit. The link state machine raises its
  // request in the cycle that data_ok rises, a cycle before retrain_req.
  assign new_ok = !phase && !slot_resend && link.data_ok && free_any && window_open &&
      !link.clear && !link.full_resend && !(full_go && retrain_req);
  assign new_go = new_ok && payload_valid && !payload_row;
  assign row0_resend = !phase && slot_resend && !link.clear;
  assign set_index = next_seq[MapW-1:0];
  assign payload_ready = phase ? slot_new : new_ok;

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

  // Send one row every cycle
  assign tx_valid = 1'b1;
  assign tx_row   = phase;

  // Build the header
  always_comb begin
    tx_hdr            = '0;
    tx_hdr.flit_type  = (row0_resend || new_go) ? FlitData : FlitNull;
    tx_hdr.link_state = link.state;
    tx_hdr.seq        = HdrSeqW'(row0_resend ? slot_seq : next_seq);
    tx_hdr.ack        = HdrSeqW'(rxstate.ack[SeqW-1:0]);
    tx_hdr.nak_valid  = rxstate.nak_valid;
    tx_hdr.nak_mode   = rxstate.nak_mode;
    tx_hdr.nak_seq    = HdrSeqW'(rxstate.nak_seq[SeqW-1:0]);
    tx_hdr.credit_ch  = credit_ch;
    tx_hdr.credit_cnt = credit.freed[credit_ch];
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
