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
    input logic                    credit_wait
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
    line = {line, $sformatf(" (staged data waiting for credit %0d)", null_credit_wait)};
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
    .credit_wait(u_pack.new_ok && ((b_stage.valid && !u_pack.b_ok) ||
                                   (aw_stage.valid && !u_pack.aw_ok) ||
                                   (ar_stage.valid && !u_pack.ar_ok) ||
                                   (u_pack.r_run[0] && !u_pack.r_ok) ||
                                   (u_pack.w_run[0] && !u_pack.w_ok)))
);
