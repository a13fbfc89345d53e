// Link statistics monitor

module bry_link_stats #(
    parameter int unsigned SeqW = 10,
    parameter int unsigned ReplayDepth = 128,
    parameter int unsigned ReorderDepth = 128,
    localparam int unsigned EntryW = $clog2(ReplayDepth)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    data_ok,
    // Receive side
    input logic [        SeqW-1:0] rel_q,
    input logic [ReorderDepth-1:0] valid_q,
    input logic                    drop_ahead,
    input logic                    nak_tx,
    input logic                    nak_range,
    // Send side
    input logic                    row0_slot,
    input logic                    slot_resend,
    input logic                    new_go,
    input logic                    free_any,
    input logic                    window_open,
    input logic                    full_resend,
    input logic [        EntryW:0] fresh,
    input logic [        EntryW:0] free_cnt,
    input logic                    credit_wait,
    // Ack loop probes
    input logic                    tx_valid,
    input logic                    tx_row,
    input logic [            47:0] tx_hdr,
    input logic [        SeqW-1:0] next_seq,
    input logic                    progress,
    input logic [        SeqW-1:0] target,
    input logic [            15:0] timeout_cnt,
    input logic                    peer_valid,
    input logic [            47:0] peer_hdr,
    input logic                    phy_tx_valid,
    input logic                    phy_tx_sos,
    input logic [          1023:0] phy_tx_data,
    input logic                    phy_rx_valid,
    input logic                    phy_rx_sos,
    input logic [          1023:0] phy_rx_data
);

  // Counters
  longint hold_run = 0;
  longint hold_longest = 0;
  int held_peak = 0;
  longint dropped = 0;
  longint range_naks = 0;
  longint single_naks = 0;
  int entries_peak = 0;
  longint full_resends = 0;
  longint run_slots = 0;
  longint null_no_entry = 0;
  longint null_window = 0;
  longint null_no_payload = 0;
  longint null_credit_wait = 0;
  logic [SeqW-1:0] rel_prev_q;
  logic held_prev_q;
  logic [EntryW:0] entries_used;

  // Count entries handed out since the clear and not yet back on the free list
  assign entries_used = fresh - free_cnt;

  // Measure holds of in-order release
  //
  // A cycle counts when a flit was held at its start and the release point
  // has not moved since, so the run covers exactly the cycles without release.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rel_prev_q  <= '0;
      held_prev_q <= 1'b0;
    end else begin
      rel_prev_q  <= rel_q;
      held_prev_q <= |valid_q;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_run = 0;
    end else begin
      if (held_prev_q && (rel_q == rel_prev_q)) begin
        hold_run++;
        if (hold_run > hold_longest) hold_longest = hold_run;
      end else begin
        hold_run = 0;
      end
      if ($countones(valid_q) > held_peak) held_peak = $countones(valid_q);
      if (drop_ahead) dropped++;
      if (nak_tx && nak_range) range_naks++;
      if (nak_tx && !nak_range) single_naks++;
      if (int'(entries_used) > entries_peak) entries_peak = int'(entries_used);
      if (full_resend) full_resends++;

      // Split the NULL flits of RUN by the first reason that stopped a new flit
      if (row0_slot && data_ok) begin
        run_slots++;
        if (!slot_resend && !new_go) begin
          if (!free_any) begin
            null_no_entry++;
          end else if (!window_open) begin
            null_window++;
          end else begin
            null_no_payload++;
            if (credit_wait) null_credit_wait++;
          end
        end
      end
    end
  end

  // Ack loop as the replay unit sees it, split into the stages of this instance
  //
  // Every figure is a fixed pipeline on a clean link. Lost or spoiled flits can skew the
  // receive-side figures, so tests read them on clean links only.
  typedef struct {
    logic [SeqW-1:0] seq;
    longint at;
  } sent_t;

  localparam logic [SeqW-1:0] HalfSpace = SeqW'(1) << (SeqW - 1);
  localparam int unsigned HdrSeqLsb = 3;
  localparam int unsigned HdrAckLsb = 13;
  localparam int unsigned HdrNakValid = 23;
  localparam int unsigned HdrNakSeqLsb = 25;

  longint now = 0;
  sent_t loop_queue[$];
  sent_t tx_queue[$];
  sent_t rx_queue[$];
  sent_t turn_queue[$];
  logic [SeqW-1:0] rx_expect = '0;
  bit tx_second = 0;
  bit rx_known = 0;
  bit rx_second = 0;

  longint loop_count = 0;
  longint loop_min = -1;
  longint loop_max = -1;
  longint tx_latency_min = -1;
  longint tx_latency_max = -1;
  longint rx_latency_min = -1;
  longint rx_latency_max = -1;
  longint turn_min = -1;
  longint turn_max = -1;
  longint timer_peak = 0;
  longint full_last = -1;
  longint full_spacing_min = -1;

  function automatic void widen(inout longint low, inout longint high, input longint value);
    if (low < 0 || value < low) low = value;
    if (value > high) high = value;
  endfunction

  function automatic logic [47:0] pin_header(input logic [1023:0] data);
    logic [47:0] value;
    for (int k = 0; k < 6; k++) value[8*k+:8] = data[bry_pkg::LaneW*k+:8];
    return value;
  endfunction

  function automatic bit is_run_data(input logic [47:0] hdr);
    return hdr[0] && (hdr[2:1] == bry_pkg::LinkRun);
  endfunction

  function automatic logic [SeqW-1:0] hdr_seq(input logic [47:0] hdr);
    return hdr[HdrSeqLsb+:SeqW];
  endfunction

  // Last sequence number a header acknowledges
  function automatic logic [SeqW-1:0] hdr_covered(input logic [47:0] hdr);
    if (hdr[HdrNakValid]) return hdr[HdrNakSeqLsb+:SeqW] - 1'b1;
    return hdr[HdrAckLsb+:SeqW];
  endfunction

  always @(posedge clk) begin
    logic [47:0] pin_hdr;
    bit tx_first;
    bit rx_first;
    now++;

    if (!rst_n || clear) begin
      loop_queue.delete();
      tx_queue.delete();
      rx_queue.delete();
      turn_queue.delete();
      rx_expect = '0;
    end else begin
      // Time each new flit from its row 0 to the ack that moves the replay unit past it
      if (progress) begin
        while (loop_queue.size() != 0 && (target - loop_queue[0].seq) != '0 &&
               (target - loop_queue[0].seq) <= HalfSpace) begin
          widen(loop_min, loop_max, now - loop_queue[0].at);
          loop_count++;
          void'(loop_queue.pop_front());
        end
      end
      if (new_go) loop_queue.push_back('{next_seq, now});

      // Time DATA rows from the replay unit to the transmit pins
      if (tx_valid && !tx_row && is_run_data(tx_hdr)) begin
        tx_queue.push_back('{hdr_seq(tx_hdr), now});
      end

      // Time headers from the receive pins to the replay unit, on DATA flits because their
      // sequence numbers tell them apart
      if (peer_valid && is_run_data(peer_hdr)) begin
        while (rx_queue.size() != 0 && rx_queue[0].seq != hdr_seq(
            peer_hdr
        )) begin
          void'(rx_queue.pop_front());
        end
        if (rx_queue.size() != 0) begin
          widen(rx_latency_min, rx_latency_max, now - rx_queue[0].at);
          void'(rx_queue.pop_front());
        end
      end
    end

    // Follow the halves at the pins
    tx_first  = phy_tx_valid && (phy_tx_sos || !tx_second);
    tx_second = phy_tx_valid && tx_first;
    rx_first  = phy_rx_valid && (phy_rx_sos || (rx_known && !rx_second));
    rx_known  = phy_rx_valid && (rx_known || phy_rx_sos);
    rx_second = phy_rx_valid && rx_first;

    if (rst_n && !clear && tx_first) begin
      pin_hdr = pin_header(phy_tx_data);
      if (is_run_data(pin_hdr)) begin
        while (tx_queue.size() != 0 && tx_queue[0].seq != hdr_seq(
            pin_hdr
        )) begin
          void'(tx_queue.pop_front());
        end
        if (tx_queue.size() != 0) begin
          widen(tx_latency_min, tx_latency_max, now - tx_queue[0].at);
          void'(tx_queue.pop_front());
        end
      end

      // Time this instance's turn, from a new DATA flit at the receive pins to the first header
      // at the transmit pins that acknowledges it
      if (pin_hdr[2:1] == bry_pkg::LinkRun) begin
        while (turn_queue.size() != 0 && (hdr_covered(
            pin_hdr
        ) - turn_queue[0].seq) < HalfSpace) begin
          widen(turn_min, turn_max, now - turn_queue[0].at);
          void'(turn_queue.pop_front());
        end
      end
    end

    if (rst_n && !clear && rx_first) begin
      pin_hdr = pin_header(phy_rx_data);
      if (is_run_data(pin_hdr)) rx_queue.push_back('{hdr_seq(pin_hdr), now});
      if (is_run_data(pin_hdr) && hdr_seq(pin_hdr) == rx_expect) begin
        turn_queue.push_back('{rx_expect, now});
        rx_expect = rx_expect + 1'b1;
      end
    end

    // Keep the longest replay timer count and the closest pair of full resends
    if (rst_n && data_ok && longint'(timeout_cnt) > timer_peak) timer_peak = longint'(timeout_cnt);
    if (rst_n && full_resend) begin
      if (full_last >= 0 && (full_spacing_min < 0 || now - full_last < full_spacing_min)) begin
        full_spacing_min = now - full_last;
      end
      full_last = now;
    end
  end

  // Print one line for the instance this monitor is bound into. The names sit at module scope
  // because %m inside a block with declarations adds the block to the path.
  string path;
  string line;
  int cut;

  final begin
    path = $sformatf("%m");
    cut  = path.len();
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") begin
        cut = i;
        break;
      end
    end
    path = path.substr(0, cut - 1);
    line = $sformatf(
        "STATS %s: longest hold %0d cycles, peak reorder occupancy %0d flits,",
        path,
        hold_longest,
        held_peak
    );
    line = {
      line,
      $sformatf(
          " dropped ahead %0d, RANGE NAKs %0d, SINGLE NAKs %0d,", dropped, range_naks, single_naks
      )
    };
    line = {
      line, $sformatf(" peak replay entries %0d, full resends %0d,", entries_peak, full_resends)
    };
    line = {
      line,
      $sformatf(" RUN flit slots %0d, NULL for no replay entry %0d,", run_slots, null_no_entry)
    };
    line = {
      line,
      $sformatf(" NULL for send window %0d, NULL for no payload %0d", null_window, null_no_payload)
    };
    line = {line, $sformatf(" (staged data waiting for credit %0d),", null_credit_wait)};
    line = {
      line,
      $sformatf(
          " ack loop at the replay unit %0d to %0d cycles over %0d flits,",
          loop_min,
          loop_max,
          loop_count
      )
    };
    line = {
      line,
      $sformatf(
          " transmit %0d to %0d, receive %0d to %0d, turn %0d to %0d,",
          tx_latency_min,
          tx_latency_max,
          rx_latency_min,
          rx_latency_max,
          turn_min,
          turn_max
      )
    };
    line = {
      line,
      $sformatf(
          " longest replay timer count %0d, closest full resends %0d cycles apart",
          timer_peak,
          full_spacing_min
      )
    };
    $display("%s", line);
  end

endmodule

bind bry_top bry_link_stats #(
    .SeqW        (SeqW),
    .ReplayDepth (ReplayDepth),
    .ReorderDepth(ReorderDepth)
) u_link_stats (
    .clk(clk),
    .rst_n(rst_n),
    .clear(link.clear),
    .data_ok(link.data_ok),
    .rel_q(u_reorder.rel_q),
    .valid_q(u_reorder.valid_q),
    .drop_ahead(u_reorder.in_data && u_reorder.in_beyond),
    .nak_tx(u_reorder.nak_tx_q),
    .nak_range(u_reorder.nak_mode_q == bry_pkg::NakRange),
    .row0_slot(!u_replay.phase && !link.clear),
    .slot_resend(u_replay.slot_resend),
    .new_go(u_replay.new_go),
    .free_any(u_replay.free_any),
    .window_open(u_replay.window_open),
    .full_resend(u_replay.fire_full),
    .fresh(u_replay.fresh),
    .free_cnt(u_replay.free_cnt),
    .credit_wait(u_pack.u_select.new_ok && ((b_stage.valid && !u_pack.u_select.b_ok) ||
                                            (aw_stage.valid && !u_pack.u_select.aw_ok) ||
                                            (ar_stage.valid && !u_pack.u_select.ar_ok) ||
                                            (u_pack.u_select.r_run[0] && !u_pack.u_select.r_ok) ||
                                            (u_pack.u_select.w_run[0] && !u_pack.u_select.w_ok))),
    .tx_valid(tx_flit.valid),
    .tx_row(tx_flit.row),
    .tx_hdr(tx_flit.hdr),
    .next_seq(u_replay.next_seq),
    .progress(u_replay.hdr_use && u_replay.hdr_ok && u_replay.cum_adv),
    .target(u_replay.target),
    .timeout_cnt(u_replay.timeout_cnt),
    .peer_valid(peer.valid),
    .peer_hdr(peer.hdr),
    .phy_tx_valid(phy_tx_valid),
    .phy_tx_sos(phy_tx_sos),
    .phy_tx_data(phy_tx_data),
    .phy_rx_valid(phy_rx_valid),
    .phy_rx_sos(phy_rx_sos),
    .phy_rx_data(phy_rx_data)
);
