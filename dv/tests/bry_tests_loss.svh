// Loss recovery tests

// One lost flit may hold release for the modeled round trip plus 24 cycles
localparam int LossRoundTrip = 192;
localparam int LossDelayLimit = LossRoundTrip + 24;
localparam int HeaderPeriod = 2;
localparam int LossSeq = 300;

// Counters read at the end of a run
logic [31:0] loss_cnt_a[string];
logic [31:0] loss_cnt_b[string];

// First R beat at A that holds a slot of the flit captured by the B->A channel
longint loss_capture_beat = -1;
longint loss_last_beat = -1;
longint loss_max_gap = 0;
bit loss_track_gap = 0;

always @(posedge clk) begin
  if (a_s_rvalid && a_s_rready) begin
    if (loss_capture_beat < 0 && u_ba.captured_slots.size() != 0 && u_ba.beat_in_capture(
            a_s_rdata
        )) begin
      loss_capture_beat <= cycle;
    end
    if (loss_track_gap && loss_last_beat >= 0 && cycle - loss_last_beat > loss_max_gap) begin
      loss_max_gap <= cycle - loss_last_beat;
    end
    loss_last_beat <= cycle;
  end
end

// Check repeated resends against the round trip of the two channels
function automatic void loss_check_repeats();
  u_ab.reverse_delay = u_ba.delay;
  u_ba.reverse_delay = u_ab.delay;
  u_ab.check_repeats = 1;
  u_ba.check_repeats = 1;
endfunction

// Reset, link up and start the model's traffic with the resend checks on
task automatic loss_start();
  u_a_mgr.enable = 0;
  u_b_mgr.enable = 0;
  u_b_mem.latency_min = 8;
  u_b_mem.latency_max = 8;
  u_a_mem.latency_min = 8;
  u_a_mem.latency_max = 8;
  u_ab.check_order = 1;
  u_ba.check_order = 1;
  u_ab.check_skip = 1;
  u_ba.check_skip = 1;
  u_ab.check_timeout = 1;
  u_ba.check_timeout = 1;
  loss_check_repeats();
  reset_both();
  load_case();
  link_up_both();
  u_ab.clear_loop();
  u_ba.clear_loop();
  start_traffic();
endtask

task automatic loss_read_counters(string side);
  string names[7] = '{
      "ERR_CNT",
      "CNT_BAD_FLIT",
      "CNT_NAK_TX",
      "CNT_NAK_RX",
      "CNT_RESEND",
      "CNT_FULL_RESEND",
      "CNT_RETRAIN"
  };
  logic [11:0] offsets[7] = '{
      ERR_CNT,
      CNT_BAD_FLIT,
      CNT_NAK_TX,
      CNT_NAK_RX,
      CNT_RESEND,
      CNT_FULL_RESEND,
      CNT_RETRAIN
  };
  logic [31:0] data;
  string text;
  text = "";
  foreach (names[i]) begin
    if (side == "a") begin
      u_a_apb.apb_read(offsets[i], data);
      loss_cnt_a[names[i]] = data;
    end else begin
      u_b_apb.apb_read(offsets[i], data);
      loss_cnt_b[names[i]] = data;
    end
    text = {text, $sformatf(" %s %0d", names[i], data)};
  end
  $display("%0d: %s counters:%s", cycle, side, text);
endtask

// Check the traffic, the wire and the counters after a run. With exact set, every bad flit
// was placed by the test, so each lost flit must come again and nothing may retrain.
task automatic loss_check(bit exact);
  logic [11:0] quiet[4] = '{CNT_PROTO_ERR, CNT_RETRAIN, CNT_LINK_FAIL, CNT_PEER_RESET};
  string quiet_names[4] = '{"CNT_PROTO_ERR", "CNT_RETRAIN", "CNT_LINK_FAIL", "CNT_PEER_RESET"};
  u_a_mgr.check_done();
  u_b_mgr.check_done();

  // Let the flits in flight land before the counters are read
  repeat (400) @(posedge clk);
  u_a_mem.check_done();
  u_b_mem.check_done();
  check_images();
  $display("%0d: lost %0d, duplicated %0d, reordered %0d", cycle,
           u_a_mgr.reads_total - u_a_mgr.reads_done + u_b_mgr.reads_total - u_b_mgr.reads_done,
           u_a_mgr.unexpected + u_b_mgr.unexpected, u_a_mgr.mismatched + u_b_mgr.mismatched);
  u_ab.report();
  u_ba.report();
  if (u_ab.order_errors + u_ba.order_errors != 0) fail_test("resend check on the wire failed");
  loss_read_counters("a");
  loss_read_counters("b");
  expect_reg("a", CNT_ILLEGAL_BURST, counts["illegal_a"], "CNT_ILLEGAL_BURST");
  expect_reg("b", CNT_ILLEGAL_BURST, counts["illegal_b"], "CNT_ILLEGAL_BURST");

  // Compare the error counters with the flits that the channels delivered
  check_flit_counters();
  if (!exact) return;

  // Every lost DATA flit was delivered later
  if (u_ab.pending_losses() != 0 || u_ba.pending_losses() != 0) begin
    fail_test($sformatf(
              "%0d lost flits never delivered again", u_ab.pending_losses() + u_ba.pending_losses()
              ));
  end

  // Expect every spoiled flit at an aligned receiver, and no other error
  if (u_ba.counted_bad != u_ba.spoiled || u_ab.counted_bad != u_ab.spoiled) begin
    fail_test($sformatf(
              "bad flits at aligned receivers A %0d B %0d, spoiled B->A %0d A->B %0d",
              u_ba.counted_bad,
              u_ab.counted_bad,
              u_ba.spoiled,
              u_ab.spoiled
              ));
  end
  foreach (quiet[i]) begin
    expect_reg("a", quiet[i], 0, quiet_names[i]);
    expect_reg("b", quiet[i], 0, quiet_names[i]);
  end
endtask

// Delay of one lost flit on the wire, from its first transmission to the resend that arrives
task automatic loss_expect_recovery(string test, int seq, int limit);
  longint delay;
  delay = u_ba.recovery_of(seq);
  $display("MEASURE %s: flit %0d delivered %0d cycles after its first transmission, limit %0d",
           test, seq, delay, limit);
  if (delay < 0) fail_test($sformatf("flit %0d was never delivered again", seq));
  else if (delay > limit)
    fail_test($sformatf("flit %0d took %0d cycles, limit %0d", seq, delay, limit));
endtask

// One run of the lost_flit traffic, with or without the loss; delay is from the flit's first
// transmission to the first R beat at A that carries part of it
task automatic lost_flit_run(bit lose, output longint delay);
  u_ba.captured_slots.delete();
  u_ba.capture_seq   = LossSeq;
  u_ba.capture_cycle = -1;
  loss_capture_beat  = -1;
  loss_start();
  if (lose) u_ba.lose_seq(LossSeq, 1);
  wait_traffic(60000);
  loss_check(1);
  if (u_ba.capture_cycle < 0 || loss_capture_beat < 0) begin
    fail_test($sformatf("flit %0d or its R beats never seen", LossSeq));
    delay = -1;
  end else begin
    delay = loss_capture_beat - u_ba.capture_cycle;
  end
  $display("%0d: %s run: flit %0d sent at %0d, its first R beat at A in cycle %0d, %0d later",
           cycle, lose ? "lossy" : "clean", LossSeq, u_ba.capture_cycle, loss_capture_beat, delay);
endtask

// One DATA flit dropped in mid-stream, compared with the same seed without the loss
task automatic test_lost_flit();
  longint clean_delay;
  longint lossy_delay;
  timeout = cycle + 200000;
  $display("lost_flit: clean run first, then the same seed with DATA flit %0d dropped B->A",
           LossSeq);
  lost_flit_run(0, clean_delay);
  lost_flit_run(1, lossy_delay);
  loss_expect_recovery("lost_flit", LossSeq, LossDelayLimit);
  $display(
      "MEASURE lost_flit: in-order release delay at the R port %0d cycles (%0d with the loss, %0d without, same seed), target %0d",
      lossy_delay - clean_delay, lossy_delay, clean_delay, LossDelayLimit);
  if (clean_delay < 0 || lossy_delay < 0) return;
  if (lossy_delay - clean_delay > LossDelayLimit) begin
    fail_test($sformatf(
              "release delay %0d cycles above %0d", lossy_delay - clean_delay, LossDelayLimit));
  end
endtask

// Two DATA flits lost within one round trip, 20 apart on odd seeds and 60 on even ones
task automatic test_double_loss();
  int gap;
  int second;
  longint hold;
  timeout = cycle + 100000;
  if (!$value$plusargs("LOSS_GAP=%d", gap)) gap = (seed % 2 == 0) ? 60 : 20;
  second = LossSeq + gap;
  $display("double_loss: DATA flits %0d and %0d dropped B->A", LossSeq, second);
  loss_start();
  u_ba.lose_seq(LossSeq, 1);
  u_ba.lose_seq(second, 1);
  wait (u_a_mgr.r_beats != 0);
  loss_track_gap = 1;
  wait_traffic(60000);
  loss_track_gap = 0;
  loss_check(1);
  hold = -1;
  if (u_ba.recovery_of(LossSeq) >= 0 && u_ba.recovery_of(second) >= 0) begin
    hold = u_ba.recovered_at(second) - u_ba.lost_at(LossSeq);
  end
  $display(
      "MEASURE double_loss: losses %0d apart, flit %0d delivered after %0d cycles, flit %0d after %0d",
      gap, LossSeq, u_ba.recovery_of(LossSeq), second, u_ba.recovery_of(second));
  $display(
      "MEASURE double_loss: hold %0d cycles from the first loss to the delivery of the second, longest R gap at A %0d cycles",
      hold, loss_max_gap);
  if (u_ba.recovery_of(LossSeq) < 0 || u_ba.recovery_of(second) < 0) begin
    fail_test("a lost flit was never delivered again");
  end
endtask

// replay_storm's error rates with 4-beat reads, against the same traffic without errors
task automatic test_replay_storm_4beat();
  real clean_rate;
  real rate;
  timeout = cycle + 400000;
  $display("replay_storm_4beat: error-free run first, then FLIT_ERR %0d BYTE_ERR %0d", flit_err,
           byte_err);
  u_ab.flit_err = 0;
  u_ba.flit_err = 0;
  u_ab.byte_err = 0;
  u_ba.byte_err = 0;
  measure_r_rate(clean_rate);
  wait_traffic(200000);
  loss_check(1);
  $display("MEASURE replay_storm_4beat: error-free R bytes per cycle %0.2f", clean_rate);

  u_a_mgr.enable = 0;
  u_b_mgr.enable = 0;
  u_ab.flit_err = flit_err;
  u_ba.flit_err = flit_err;
  u_ab.byte_err = byte_err;
  u_ba.byte_err = byte_err;
  u_ab.check_order = 1;
  u_ba.check_order = 1;
  loss_check_repeats();
  measure_r_rate(rate);
  wait_traffic(200000);
  loss_check(0);
  $display(
      "MEASURE replay_storm_4beat: R bytes per cycle %0.2f; lost %0d, duplicated %0d, reordered %0d",
      rate, u_a_mgr.reads_total - u_a_mgr.reads_done, u_a_mgr.unexpected, u_a_mgr.mismatched);
  $display(
      "MEASURE replay_storm_4beat: %0.1f%% of the error-free %0.2f (a stated limit, not a target)",
      clean_rate > 0.0 ? 100.0 * rate / clean_rate : 0.0, clean_rate);
endtask

// A NAK at the sequence wrap: flit 1023, and flit 0 of the next wrap
task automatic test_nak_wrap();
  timeout = cycle + 100000;
  $display("nak_wrap: DATA flits 1023 and then 0 of the following wrap spoiled B->A");
  loss_start();
  u_ba.lose_seq(1023);
  wait (u_ba.recoveries.size() >= 1);
  wait (u_ba.next_seq == 900);
  u_ba.lose_seq(0);
  wait_traffic(60000);
  loss_check(1);
  loss_expect_recovery("nak_wrap", 1023, LossDelayLimit);
  loss_expect_recovery("nak_wrap", 0, LossDelayLimit);
  if (u_ba.recoveries.size() != 2) fail_test("the loss at the second wrap never happened");
endtask

// A lost flit whose first resend is spoiled too. The sender acts on a repeated NAK for the same
// sequence once NAK_HOLDOFF has run out, so the second resend leaves at most NAK_HOLDOFF and
// one header period after the first. A repair that waits for REPLAY_TIMEOUT misses the bound.
task automatic test_resend_corrupt();
  logic [31:0] holdoff;
  logic [31:0] replay_timeout;
  int limit;
  timeout = cycle + 100000;
  loss_start();
  u_b_apb.apb_read(NAK_HOLDOFF, holdoff);
  u_b_apb.apb_read(REPLAY_TIMEOUT, replay_timeout);
  limit = LossDelayLimit + int'(holdoff) + HeaderPeriod;
  $display(
      "resend_corrupt: DATA flit %0d and its first resend spoiled B->A, NAK_HOLDOFF %0d, REPLAY_TIMEOUT %0d, bound %0d",
      LossSeq, holdoff, replay_timeout, limit);
  u_ba.lose_seq(LossSeq);
  u_ba.lose_resend(LossSeq, 1);
  wait_traffic(60000);
  loss_check(1);
  loss_expect_recovery("resend_corrupt", LossSeq, limit);
  if (u_ba.rules.size() != 0) fail_test("the resend was never spoiled");
  if (limit >= int'(replay_timeout)) fail_test("bound not below REPLAY_TIMEOUT");
endtask

// The flit that alone carries a given ack is spoiled; the next header's ack covers it
task automatic test_ack_corrupt();
  int acked;
  timeout = cycle + 100000;
  acked   = LossSeq;
  $display("ack_corrupt: spoil the A->B flit whose header first acks B's DATA flit %0d", acked);
  loss_start();
  u_ba.watch_seq = acked;
  u_ab.spoil_ack = acked;
  wait_traffic(60000);
  loss_check(1);
  $display(
      "MEASURE ack_corrupt: ack %0d spoiled, next header acks %0d; flit %0d acked after %0d cycles, shortest ack loop %0d",
      u_ab.ack_spoiled, u_ab.ack_after_spoil, acked, u_ba.watch_loop, u_ba.loop_min);
  if (u_ab.ack_spoiled != acked) fail_test("no flit carried the ack");
  else if (u_ab.ack_after_spoil == acked)
    fail_test("the ack was repeated, so it was not carried only once");
  if (u_ba.watch_loop < 0 || u_ba.watch_loop > u_ba.loop_min + HeaderPeriod) begin
    fail_test($sformatf(
              "flit %0d acked after %0d cycles, expected at most %0d",
              acked,
              u_ba.watch_loop,
              u_ba.loop_min + HeaderPeriod
              ));
  end
  if (loss_cnt_b["CNT_RESEND"] != 0 || loss_cnt_b["CNT_FULL_RESEND"] != 0) begin
    fail_test("B resent a flit although the lost ack was repeated");
  end
endtask

// The last DATA flit before idle is lost in each direction; the NULL flits' next sequence shows it
task automatic test_tail_loss();
  int far_reads;
  timeout = cycle + 60000;
  $display("tail_loss: the last DATA flit before %0d NULL flits is spoiled in each direction",
           u_ba.tail_nulls);
  loss_start();
  u_ab.tail_loss = 1;

  // Arm B->A once every read has reached B, so that a late AR cannot split B's stream
  far_reads = counts["far_ar_b"];
  wait (u_b_mem.ar_count == far_reads);
  u_ba.tail_loss = 1;
  wait_traffic(30000);
  loss_check(1);
  foreach (u_ba.recoveries[i])
    loss_expect_recovery("tail_loss", u_ba.recoveries[i].seq, LossDelayLimit);
  foreach (u_ab.recoveries[i]) begin
    $display(
        "MEASURE tail_loss: A->B flit %0d delivered %0d cycles after its first transmission, limit %0d",
        u_ab.recoveries[i].seq, u_ab.recoveries[i].recovered - u_ab.recoveries[i].lost,
        LossDelayLimit);
    if (u_ab.recoveries[i].recovered < 0 ||
        u_ab.recoveries[i].recovered - u_ab.recoveries[i].lost > LossDelayLimit) begin
      fail_test("A->B tail flit not repaired in time");
    end
  end
  if (u_ab.tail_loss != 0 || u_ba.tail_loss != 0) fail_test("a tail was never lost");
  if (u_ba.tail_seq != (u_ba.next_seq + 1023) % 1024) begin
    fail_test($sformatf(
              "B->A lost flit %0d, not the last DATA flit %0d",
              u_ba.tail_seq,
              (u_ba.next_seq + 1023) % 1024
              ));
  end
  if (u_ab.tail_seq != (u_ab.next_seq + 1023) % 1024) begin
    fail_test($sformatf(
              "A->B lost flit %0d, not the last DATA flit %0d",
              u_ab.tail_seq,
              (u_ab.next_seq + 1023) % 1024
              ));
  end
  if (loss_cnt_a["CNT_FULL_RESEND"] != 0 || loss_cnt_b["CNT_FULL_RESEND"] != 0) begin
    fail_test("a tail was repaired by a full resend, not by a NAK");
  end
endtask

// Two consecutive lost flits, repaired by one RANGE NAK
task automatic test_two_lost();
  bit range_seen;
  timeout = cycle + 100000;
  $display("two_lost: DATA flits %0d and %0d spoiled B->A", LossSeq, LossSeq + 1);
  loss_start();
  u_ba.lose_seq(LossSeq);
  u_ba.lose_seq(LossSeq + 1);
  wait_traffic(60000);
  loss_check(1);
  range_seen = 0;
  foreach (u_ba.naks[i]) begin
    if (u_ba.naks[i].range && u_ba.naks[i].nak_seq == LossSeq && u_ba.naks[i].ack == LossSeq + 1) begin
      range_seen = 1;
    end
  end
  if (!range_seen) fail_test($sformatf("no RANGE NAK %0d to %0d reached B", LossSeq, LossSeq + 1));
  loss_expect_recovery("two_lost", LossSeq, LossDelayLimit);
  loss_expect_recovery("two_lost", LossSeq + 1, LossDelayLimit);
endtask

// Three consecutive bad flits, one fewer than the retrain threshold
task automatic test_bad_burst3();
  logic [31:0] status;
  timeout = cycle + 100000;
  $display("bad_burst3: three consecutive flits spoiled B->A from DATA flit %0d", LossSeq);
  loss_start();
  u_ba.spoil_run(LossSeq, 3);
  wait_traffic(60000);
  loss_check(1);
  u_a_apb.apb_read(STATUS, status);
  if ((status & LINK_UP) == 0) fail_test("A left LINK_UP");
  if (u_ba.spoiled != 3) fail_test($sformatf("%0d flits spoiled, expected 3", u_ba.spoiled));
  $display("MEASURE bad_burst3: A counted %0d bad flits and %0d retrains, ERR_CNT %0d",
           loss_cnt_a["CNT_BAD_FLIT"], loss_cnt_a["CNT_RETRAIN"], loss_cnt_a["ERR_CNT"]);
  foreach (u_ba.recoveries[i]) begin
    loss_expect_recovery("bad_burst3", u_ba.recoveries[i].seq, LossDelayLimit);
  end
endtask

// A cumulative ack overtakes a full resend. A->B is spoiled long enough for B's replay timeout
// to start a full resend, and cleared as it starts, so the acks that follow cover flits the
// resend has not reached. The B->A channel checks every resent sequence on the wire against
// the NAKs and the held flits; with skip set it also checks that freed flits are skipped.
task automatic resend_overtake(string test, bit skip);
  int replay_timeout;
  timeout = cycle + 100000;
  if (!$value$plusargs("LOSS_REPLAY_TIMEOUT=%d", replay_timeout)) replay_timeout = 300;
  loss_start();
  u_ba.check_skip = skip;
  u_b_apb.apb_write(RETRAIN_THRESH, 32'd255);
  u_b_apb.apb_write(REPLAY_TIMEOUT, replay_timeout);
  u_ba.replay_timeout = replay_timeout;
  wait (u_ba.next_seq == LossSeq);
  $display("%0d: %s: A->B spoiled until B starts a full resend, REPLAY_TIMEOUT %0d", cycle, test,
           replay_timeout);
  u_ab.spoil_next = 240;
  wait (u_ba.resends != 0 || u_ab.spoil_next == 0);
  u_ab.spoil_next = 0;
  $display("%0d: %s: A->B clean again after %0d spoiled flits, B has resent %0d", cycle, test,
           u_ab.spoiled, u_ba.resends);
  wait_traffic(60000);
  loss_check(1);
  $display(
      "MEASURE %s: B full resends %0d, flits resent %0d, frees that overtook a resend %0d, wire errors %0d",
      test, loss_cnt_b["CNT_FULL_RESEND"], u_ba.resends, u_ba.overtaken, u_ba.order_errors);
  if (loss_cnt_b["CNT_FULL_RESEND"] == 0) fail_test("B never started a full resend");
  if (u_ba.overtaken == 0) fail_test("no ack overtook the full resend");
endtask

// Resent flits lie in a NAK'd range or in the held range of a full resend
task automatic test_resend_order();
  resend_overtake("resend_order", 0);
endtask

// The same, and a resend skips the flits freed after it started
task automatic test_resend_skip();
  resend_overtake("resend_skip", 1);
endtask

// REPLAY_TIMEOUT at its smallest usable value never fires on a clean link. That value is the
// block's own part of the ack loop plus the channel's round trip between the pins.
task automatic test_replay_timeout_clean();
  localparam int OwnLoop = 31;
  int channel_loop;
  int setting;
  longint own;
  timeout = cycle + 100000;
  channel_loop = u_ab.delay + u_ba.delay;
  if (!$value$plusargs("LOSS_REPLAY_TIMEOUT=%d", setting)) setting = OwnLoop + channel_loop;
  loss_start();
  u_b_apb.apb_write(REPLAY_TIMEOUT, setting);
  u_ba.replay_timeout = setting;
  $display(
      "%0d: replay_timeout_clean: REPLAY_TIMEOUT %0d at B, own part %0d plus channel round trip %0d",
      cycle, setting, OwnLoop, channel_loop);
  wait_traffic(60000);
  loss_check(1);

  // Split the loop that B's replay unit sees into the two instances' stages and the channel
  own = u_b.u_link_stats.tx_latency_max + u_b.u_link_stats.rx_latency_max +
      u_a.u_link_stats.turn_max;
  $display("MEASURE replay_timeout_clean: ack loop at B's replay unit %0d to %0d cycles, limit %0d",
           u_b.u_link_stats.loop_min, u_b.u_link_stats.loop_max, OwnLoop + channel_loop);
  $display(
      "MEASURE replay_timeout_clean: own part %0d (B transmit %0d, B receive %0d, A turn %0d to %0d), channel %0d",
      own, u_b.u_link_stats.tx_latency_max, u_b.u_link_stats.rx_latency_max,
      u_a.u_link_stats.turn_min, u_a.u_link_stats.turn_max, u_b.u_link_stats.loop_max - own);
  $display(
      "MEASURE replay_timeout_clean: B full resends %0d, flits resent %0d, longest timer count %0d, target 0 resends",
      loss_cnt_b["CNT_FULL_RESEND"], u_ba.resends, u_b.u_link_stats.timer_peak);
  if (loss_cnt_b["CNT_FULL_RESEND"] != 0 || u_ba.resends != 0)
    fail_test("B resent on a clean link");
  if (u_b.u_link_stats.loop_count == 0 || u_a.u_link_stats.turn_max < 0 ||
      u_b.u_link_stats.tx_latency_max < 0 || u_b.u_link_stats.rx_latency_max < 0) begin
    fail_test("the ack loop probes saw no flit");
  end else begin
    if (u_b.u_link_stats.loop_max > OwnLoop + channel_loop) begin
      fail_test(
          $sformatf(
          "ack loop %0d above the stated %0d", u_b.u_link_stats.loop_max, OwnLoop + channel_loop));
    end
    if (own > OwnLoop) fail_test($sformatf("own part %0d above the stated %0d", own, OwnLoop));
    if (u_b.u_link_stats.loop_max - own != channel_loop) begin
      fail_test($sformatf(
                "channel part %0d, the channels are set to %0d",
                u_b.u_link_stats.loop_max - own,
                channel_loop
                ));
    end
  end

  // A run whose timer never came near the setting would show nothing
  if (u_b.u_link_stats.timer_peak < channel_loop) begin
    fail_test($sformatf(
              "longest timer count %0d, below the channel round trip %0d",
              u_b.u_link_stats.timer_peak,
              channel_loop
              ));
  end
endtask

// REPLAY_TIMEOUT below the ack loop starts full resends on a clean link after every pause in
// traffic, at most one per NAK_HOLDOFF. The receiver drops the copies and the link stays up.
task automatic test_replay_timeout_short();
  localparam int Setting = 200;
  logic [31:0] holdoff;
  logic [31:0] status_a;
  logic [31:0] status_b;
  int lost;
  int duplicated;
  int reordered;
  timeout = cycle + 100000;
  loss_start();

  // Turn off the channel's timing check of full resends, which holds only above the ack loop.
  // Below it the timer runs out while acks already on the wire have yet to reach the replay unit.
  u_ba.check_timeout = 0;
  u_b_apb.apb_write(REPLAY_TIMEOUT, Setting);
  u_ba.replay_timeout = Setting;
  u_b_apb.apb_read(NAK_HOLDOFF, holdoff);
  $display("%0d: replay_timeout_short: REPLAY_TIMEOUT %0d at B, NAK_HOLDOFF %0d, clean channel",
           cycle, Setting, holdoff);
  wait_traffic(60000);
  loss_check(1);
  lost = u_a_mgr.reads_total - u_a_mgr.reads_done + u_b_mgr.reads_total - u_b_mgr.reads_done;
  duplicated = u_a_mgr.unexpected + u_b_mgr.unexpected;
  reordered = u_a_mgr.mismatched + u_b_mgr.mismatched;
  u_a_apb.apb_read(STATUS, status_a);
  u_b_apb.apb_read(STATUS, status_b);
  $display(
      "MEASURE replay_timeout_short: B full resends %0d (%0d seen on the wire), flits resent %0d, closest full resends %0d cycles apart, NAK_HOLDOFF %0d",
      loss_cnt_b["CNT_FULL_RESEND"], u_ba.full_starts, u_ba.resends,
      u_b.u_link_stats.full_spacing_min, holdoff);
  $display("MEASURE replay_timeout_short: ack loop at B's replay unit %0d to %0d cycles",
           u_b.u_link_stats.loop_min, u_b.u_link_stats.loop_max);
  if (loss_cnt_b["CNT_FULL_RESEND"] == 0 || u_ba.full_starts == 0 || u_ba.resends == 0) begin
    fail_test("B never started a full resend below the ack loop");
  end
  if (u_b.u_link_stats.full_resends != longint'(loss_cnt_b["CNT_FULL_RESEND"])) begin
    fail_test($sformatf(
              "CNT_FULL_RESEND %0d, the replay unit fired %0d",
              loss_cnt_b["CNT_FULL_RESEND"],
              u_b.u_link_stats.full_resends
              ));
  end
  if (u_b.u_link_stats.full_spacing_min >= 0 &&
      u_b.u_link_stats.full_spacing_min < longint'(holdoff)) begin
    fail_test(
        $sformatf(
        "full resends %0d cycles apart, NAK_HOLDOFF %0d", u_b.u_link_stats.full_spacing_min, holdoff
        ));
  end
  if (lost != 0 || duplicated != 0 || reordered != 0) begin
    fail_test($sformatf("lost %0d, duplicated %0d, reordered %0d", lost, duplicated, reordered));
  end
  if ((status_a & LINK_UP) == 0 || (status_b & LINK_UP) == 0) fail_test("the link went down");
endtask

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "lost_flit": test_lost_flit();
    "double_loss": test_double_loss();
    "replay_storm_4beat": test_replay_storm_4beat();
    "nak_wrap": test_nak_wrap();
    "resend_corrupt": test_resend_corrupt();
    "ack_corrupt": test_ack_corrupt();
    "tail_loss": test_tail_loss();
    "two_lost": test_two_lost();
    "bad_burst3": test_bad_burst3();
    "resend_order": test_resend_order();
    "resend_skip": test_resend_skip();
    "replay_timeout_clean": test_replay_timeout_clean();
    "replay_timeout_short": test_replay_timeout_short();
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
