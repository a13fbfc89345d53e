// Resend run tests

localparam int ResendReplayTimeout = 300;
localparam int ResendLateTimeout = 600;
localparam int ResendDropLimit = 1200;
localparam int ResendRunFlits = 4;
localparam int ResendRunInner = 2;

// Reset, link up and start the loss traffic with every resend run checked on the wire
task automatic resend_start(int replay_timeout);
  loss_start();
  u_ab.check_runs = 1;
  u_ba.check_runs = 1;
  u_b_apb.apb_write(REPLAY_TIMEOUT, replay_timeout);
  u_ba.replay_timeout = replay_timeout;
endtask

// Stop at a wire error seen while the loss is placed, because a broken resend can leave the
// traffic waiting out its limit of 60,000 cycles
function automatic bit resend_failed();
  if (u_ab.order_errors + u_ba.order_errors == 0) return 0;
  fail_test("resend check on the wire failed while the loss was placed");
  return 1;
endfunction

task automatic resend_report(string test);
  $display(
      "MEASURE %s: B full resends %0d, NAKs acted on %0d, flits resent %0d, full runs on the wire %0d (%0d run to their end), resends stopped short by an ack past their end %0d, wire errors %0d",
      test, loss_cnt_b["CNT_FULL_RESEND"], loss_cnt_b["CNT_NAK_RX"], u_ba.resends, u_ba.runs_full,
      u_ba.full_complete, u_ba.end_overtakes, u_ba.order_errors + u_ab.order_errors);
endtask

// A full resend sends every held flit from the oldest. A->B flits are dropped until B's replay
// timeout has started a full resend and the resend has reached its end, so no ack cuts it short.
task automatic test_full_resend_held();
  longint start;
  timeout = cycle + 100000;
  resend_start(ResendReplayTimeout);
  wait (u_ba.next_seq == LossSeq);
  $display("%0d: full_resend_held: A->B dropped until B ends a full resend, REPLAY_TIMEOUT %0d",
           cycle, ResendReplayTimeout);
  start = cycle;
  u_ab.drop_next = ResendDropLimit;
  wait (u_ba.full_complete != 0 || u_ab.drop_next == 0);
  u_ab.drop_next = 0;
  $display("%0d: full_resend_held: A->B clean again after %0d cycles, B has resent %0d flits",
           cycle, cycle - start, u_ba.resends);
  if (resend_failed()) return;
  wait_traffic(60000);
  loss_check(1);
  resend_report("full_resend_held");
  if (loss_cnt_b["CNT_FULL_RESEND"] == 0) fail_test("B never started a full resend");
  if (u_ba.full_complete == 0) fail_test("no full resend reached its end on the wire");
endtask

// A cumulative ack passes the end of a running full resend. A->B flits are dropped until B's
// replay timeout starts a full resend, then let through. The timeout is long enough for B to have
// stopped sending new flits, out of window or credit, a round trip before the resend starts, so
// the first ack to reach B covers every flit that the resend has still to send. The resend must
// stop and send nothing else, although B holds the acknowledged flits until its free walk
// reaches them.
task automatic test_full_resend_overtake();
  longint start;
  timeout = cycle + 100000;
  resend_start(ResendLateTimeout);
  wait (u_ba.next_seq == LossSeq);
  $display(
      "%0d: full_resend_overtake: A->B dropped until B starts a full resend, REPLAY_TIMEOUT %0d",
      cycle, ResendLateTimeout);
  start = cycle;
  u_ab.drop_next = ResendDropLimit;
  wait (u_ba.runs_full != 0 || u_ab.drop_next == 0);
  u_ab.drop_next = 0;
  $display("%0d: full_resend_overtake: A->B clean again after %0d cycles, B has resent %0d flits",
           cycle, cycle - start, u_ba.resends);
  if (resend_failed()) return;
  wait_traffic(60000);
  loss_check(1);
  resend_report("full_resend_overtake");
  if (loss_cnt_b["CNT_FULL_RESEND"] == 0) fail_test("B never started a full resend");
  if (u_ba.end_overtakes == 0)
    fail_test("no running resend was stopped short by an ack past its end");
endtask

// A retrain starts a full resend of every held flit from the oldest. This is one_side_retrain, in
// which B alone retrains, with every resend run checked on the wire.
task automatic test_full_resend_retrain();
  u_ab.check_runs = 1;
  u_ba.check_runs = 1;
  test_one_side_retrain();
  $display(
      "MEASURE full_resend_retrain: B full runs on the wire %0d (%0d run to their end), flits resent %0d, wire errors %0d",
      u_ba.runs_full, u_ba.full_complete, u_ba.resends, u_ab.order_errors + u_ba.order_errors);
  if (u_ab.order_errors + u_ba.order_errors != 0) fail_test("resend check on the wire failed");
  if (u_ba.runs_full == 0) fail_test("B sent no full resend after its retrain");
endtask

// A run of flits is dropped B->A and the resend of one flit inside it is spoiled. The NAK that
// follows names a flit of the sender's resend run, so it waits until that flit has left the run.
// Recovery runs from the spoiled resend to the first R beat at A that carries part of the flit.
task automatic test_resend_lost_in_run();
  logic [31:0] holdoff;
  int inner;
  int limit;
  longint second_loss;
  longint retry;
  longint recovery;
  bit single_seen;
  timeout = cycle + 100000;
  inner = LossSeq + ResendRunInner;
  second_loss = -1;
  u_ba.captured_slots.delete();
  u_ba.capture_seq   = inner;
  u_ba.capture_cycle = -1;
  loss_capture_beat  = -1;
  loss_start();
  u_b_apb.apb_read(NAK_HOLDOFF, holdoff);
  limit = LossDelayLimit + int'(holdoff) + HeaderPeriod;
  $display(
      "resend_lost_in_run: DATA flits %0d to %0d dropped B->A, the resend of %0d spoiled, NAK_HOLDOFF %0d, bound %0d",
      LossSeq, LossSeq + ResendRunFlits - 1, inner, holdoff, limit);
  for (int k = 0; k < ResendRunFlits; k++) u_ba.lose_seq(LossSeq + k, 1);
  u_ba.lose_resend(inner, 1);

  // Note the cycle of the spoiled resend once the channel has used every rule
  fork
    begin
      wait (u_ba.rules.size() == 0);
      second_loss = u_ba.resent_at[inner];
      $display("%0d: resend_lost_in_run: resend of %0d spoiled in cycle %0d", cycle, inner,
               second_loss);
    end
  join_none
  wait_traffic(60000);
  loss_check(1);
  rxcov_show_naks("ba");

  // Check the range NAK, the repeated SINGLE NAK and the repairs
  if (!rxcov_nak_seen("ba", 1, LossSeq, LossSeq + ResendRunFlits - 1)) begin
    fail_test($sformatf("no RANGE NAK %0d to %0d reached B", LossSeq, LossSeq + ResendRunFlits - 1
              ));
  end
  single_seen = 0;
  foreach (u_ba.naks[i]) if (!u_ba.naks[i].range && u_ba.naks[i].nak_seq == inner) single_seen = 1;
  if (!single_seen) fail_test($sformatf("no SINGLE NAK %0d reached B", inner));
  if (u_ba.recoveries.size() != ResendRunFlits) begin
    fail_test($sformatf("%0d flits lost B->A, expected %0d", u_ba.recoveries.size(), ResendRunFlits
              ));
  end
  for (int k = 0; k < ResendRunFlits; k++) begin
    if (k != ResendRunInner)
      loss_expect_recovery("resend_lost_in_run", LossSeq + k, LossDelayLimit);
  end
  if (second_loss < 0) begin
    fail_test($sformatf("the resend of %0d was never spoiled", inner));
    return;
  end

  // Measure from the spoiled resend to the next one on the wire and to the R port at A
  retry = u_ba.recovered_at(inner);
  recovery = loss_capture_beat < 0 ? -1 : loss_capture_beat - second_loss;
  $display(
      "MEASURE resend_lost_in_run: flit %0d resent again %0d cycles after its spoiled resend, %0d after its first transmission",
      inner, retry < 0 ? -1 : retry - second_loss, u_ba.recovery_of(inner));
  $display(
      "MEASURE resend_lost_in_run: flit %0d at the R port of A %0d cycles after its spoiled resend, limit %0d",
      inner, recovery, limit);
  if (retry < 0 || u_ba.capture_cycle < 0 || loss_capture_beat < 0) begin
    fail_test($sformatf("flit %0d or its R beats never seen again", inner));
  end else if (loss_capture_beat < retry) begin
    fail_test($sformatf(
              "an R beat of flit %0d reached A in cycle %0d, before its resend in cycle %0d",
              inner,
              loss_capture_beat,
              retry
              ));
  end else if (recovery > limit) begin
    fail_test($sformatf(
              "flit %0d took %0d cycles after its spoiled resend, limit %0d", inner, recovery, limit
              ));
  end
endtask

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "full_resend_held": test_full_resend_held();
    "full_resend_overtake": test_full_resend_overtake();
    "full_resend_retrain": test_full_resend_retrain();
    "resend_lost_in_run": test_resend_lost_in_run();
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
