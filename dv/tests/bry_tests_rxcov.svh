// Receive-side loss tests

localparam int RxcovSeqSpace = 1024;
localparam int RxcovQuarterSpace = RxcovSeqSpace / 4;
localparam int RxcovWrapFirst = 1022;
localparam int RxcovWrapRun = 4;
localparam int RxcovArmSeq = 900;
localparam int RxcovAbRunGap = 300;

function automatic int rxcov_seq(int seq);
  return seq % RxcovSeqSpace;
endfunction

// Send window of both instances, min(2 x ReplayDepth, a quarter of the sequence space)
function automatic int rxcov_window();
  return (2 * LinkDepth < RxcovQuarterSpace) ? 2 * LinkDepth : RxcovQuarterSpace;
endfunction

// Whether a NAK of this mode, sequence and ack reached the sender of one direction
function automatic bit rxcov_nak_seen(string dir, bit range, int nak_seq, int ack);
  if (dir == "ab") begin
    foreach (u_ab.naks[i]) begin
      if (u_ab.naks[i].range == range && u_ab.naks[i].nak_seq == nak_seq &&
          u_ab.naks[i].ack == ack) begin
        return 1;
      end
    end
  end else begin
    foreach (u_ba.naks[i]) begin
      if (u_ba.naks[i].range == range && u_ba.naks[i].nak_seq == nak_seq &&
          u_ba.naks[i].ack == ack) begin
        return 1;
      end
    end
  end
  return 0;
endfunction

// Print the first NAKs that reached the sender of one direction
task automatic rxcov_show_naks(string dir);
  string mode;
  int shown;
  shown = 0;
  if (dir == "ab") begin
    foreach (u_ab.naks[i]) begin
      if (shown++ < 8) begin
        mode = u_ab.naks[i].range ? "RANGE" : "SINGLE";
        $display("%0d: NAK at A: %s %0d, ack %0d, in cycle %0d", cycle, mode, u_ab.naks[i].nak_seq,
                 u_ab.naks[i].ack, u_ab.naks[i].seen);
      end
    end
  end else begin
    foreach (u_ba.naks[i]) begin
      if (shown++ < 8) begin
        mode = u_ba.naks[i].range ? "RANGE" : "SINGLE";
        $display("%0d: NAK at B: %s %0d, ack %0d, in cycle %0d", cycle, mode, u_ba.naks[i].nak_seq,
                 u_ba.naks[i].ack, u_ba.naks[i].seen);
      end
    end
  end
endtask

// Count the sequence numbers that any NAK at B named, the ranges of RANGE NAKs included
function automatic int rxcov_naked_count();
  bit named [RxcovSeqSpace];
  int count;
  count = 0;
  foreach (u_ba.naks[i]) begin
    for (int s = u_ba.naks[i].nak_seq;; s = rxcov_seq(s + 1)) begin
      if (!named[s]) count++;
      named[s] = 1;
      if (!u_ba.naks[i].range || s == u_ba.naks[i].ack) break;
    end
  end
  return count;
endfunction

// Check the repair time of every flit that the A->B channel lost
task automatic rxcov_expect_ab_recovery(string test, int limit);
  longint delay;
  foreach (u_ab.recoveries[i]) begin
    delay = u_ab.recovery_of(u_ab.recoveries[i].seq);
    $display(
        "MEASURE %s: A->B flit %0d delivered %0d cycles after its first transmission, limit %0d",
        test, u_ab.recoveries[i].seq, delay, limit);
    if (delay < 0)
      fail_test($sformatf("A->B flit %0d was never delivered again", u_ab.recoveries[i].seq));
    else if (delay > limit)
      fail_test($sformatf(
                "A->B flit %0d took %0d cycles, limit %0d", u_ab.recoveries[i].seq, delay, limit));
  end
endtask

// A run of four DATA flits, 1022 to 1, dropped B->A. The NAK's range crosses the wrap.
task automatic test_range_nak_wrap();
  timeout = cycle + 100000;
  $display("range_nak_wrap: DATA flits %0d to %0d dropped B->A", RxcovWrapFirst, rxcov_seq(
           RxcovWrapFirst + RxcovWrapRun - 1));
  loss_start();

  // Arm the whole run late in the first lap, because flits 0 and 1 open the session
  wait (u_ba.next_seq == RxcovArmSeq);
  for (int k = 0; k < RxcovWrapRun; k++) u_ba.lose_seq(rxcov_seq(RxcovWrapFirst + k), 1);
  wait_traffic(60000);
  loss_check(1);
  rxcov_show_naks("ba");

  // Expect one RANGE NAK from 1022 through 1
  if (!rxcov_nak_seen("ba", 1, RxcovWrapFirst, rxcov_seq(RxcovWrapFirst + RxcovWrapRun - 1))) begin
    fail_test($sformatf(
              "no RANGE NAK %0d to %0d reached B",
              RxcovWrapFirst,
              rxcov_seq(
                  RxcovWrapFirst + RxcovWrapRun - 1
              )
              ));
  end
  if (u_ba.recoveries.size() != RxcovWrapRun) begin
    fail_test($sformatf("%0d flits lost B->A, expected %0d", u_ba.recoveries.size(), RxcovWrapRun));
  end
  for (int k = 0; k < RxcovWrapRun; k++) begin
    loss_expect_recovery("range_nak_wrap", rxcov_seq(RxcovWrapFirst + k), LossDelayLimit);
  end
endtask

// B reads from A, so A sends the R stream. One flit is spoiled A->B, and a run of two is
// dropped well after the first repair.
task automatic test_loss_ab();
  int run_first;
  timeout   = cycle + 100000;
  run_first = LossSeq + RxcovAbRunGap;
  $display("loss_ab: DATA flit %0d spoiled and flits %0d and %0d dropped A->B", LossSeq, run_first,
           run_first + 1);
  loss_start();
  u_ab.lose_seq(LossSeq);
  u_ab.lose_seq(run_first, 1);
  u_ab.lose_seq(run_first + 1, 1);
  wait_traffic(60000);
  loss_check(1);
  rxcov_show_naks("ab");

  // Check the NAKs that reached A and the repair of each lost flit
  if (u_ab.recoveries.size() != 3) begin
    fail_test($sformatf("%0d flits lost A->B, expected 3", u_ab.recoveries.size()));
  end
  if (u_ba.recoveries.size() != 0) fail_test("a B->A flit was lost");
  if (u_ab.naks.size() == 0 || u_ab.naks[0].range || u_ab.naks[0].nak_seq != LossSeq) begin
    fail_test($sformatf("the first NAK at A is not SINGLE %0d", LossSeq));
  end
  if (!rxcov_nak_seen("ab", 1, run_first, run_first + 1)) begin
    fail_test($sformatf("no RANGE NAK %0d to %0d reached A", run_first, run_first + 1));
  end
  rxcov_expect_ab_recovery("loss_ab", LossDelayLimit);
  if (loss_cnt_a["CNT_NAK_RX"] == 0 || loss_cnt_b["CNT_NAK_TX"] == 0)
    fail_test("the A->B losses were not NAK'd by B and acted on by A");
endtask

// With the reorder buffer below the send window, a flit and its first resend are spoiled B->A.
// Release at A waits at the lost flit for NAK_HOLDOFF beyond a round trip, so A holds
// ReorderDepth - 1 flits behind it and drops the flits beyond them. When the gap fills, the
// lowest missing flit is the first one dropped, at exactly ReorderDepth past the lost one, and
// A must NAK that range at once, while release still works through the held flits.
task automatic test_drop_catch_up();
  logic [31:0] holdoff;
  int window;
  int dropped_first;
  int dropped_last;
  int range_flits;
  longint filled;
  longint range_nak;
  bit channel_lost;
  int asked;
  timeout = cycle + 100000;
  window  = rxcov_window();
  $display("drop_catch_up: replay depth %0d, reorder depth %0d, send window %0d", LinkDepth,
           LinkReorderDepth, window);
  if (LinkReorderDepth >= window) begin
    fail_test($sformatf(
              "reorder depth %0d is not below the send window %0d, so nothing is dropped; build with REORDER_DEPTH below it",
              LinkReorderDepth,
              window
              ));
    return;
  end
  loss_start();
  u_b_apb.apb_read(NAK_HOLDOFF, holdoff);
  u_ba.lose_seq(LossSeq);
  u_ba.lose_resend(LossSeq, 1);
  wait_traffic(60000);
  loss_check(1);
  rxcov_show_naks("ba");

  // Find the RANGE NAK for the flits that A dropped
  dropped_first = rxcov_seq(LossSeq + LinkReorderDepth);
  dropped_last = -1;
  range_nak = -1;
  foreach (u_ba.naks[i]) begin
    if (u_ba.naks[i].range && u_ba.naks[i].nak_seq == dropped_first && range_nak < 0) begin
      dropped_last = u_ba.naks[i].ack;
      range_nak = u_ba.naks[i].seen;
    end
  end
  filled = u_ba.recovered_at(LossSeq);
  range_flits = dropped_last < 0 ? 0 : rxcov_seq(dropped_last - dropped_first + RxcovSeqSpace) + 1;
  $display(
      "MEASURE drop_catch_up: flit %0d delivered after %0d cycles; A dropped %0d to %0d (%0d flits), RANGE NAK at B %0d cycles after the gap filled",
      LossSeq, u_ba.recovery_of(LossSeq), dropped_first, dropped_last, range_flits,
      range_nak - filled);
  asked = rxcov_naked_count();
  $display("MEASURE drop_catch_up: B resent %0d flits for %0d NAK'd ones, window peak %0d",
           u_ba.resends, asked, u_ba.window_max);

  // Every flit of the range reached A intact the first time, so A dropped it
  if (range_nak < 0) begin
    fail_test($sformatf("no RANGE NAK from %0d reached B", dropped_first));
    return;
  end
  channel_lost = 0;
  foreach (u_ba.recoveries[i]) begin
    if (rxcov_seq(u_ba.recoveries[i].seq - dropped_first + RxcovSeqSpace) < range_flits) begin
      channel_lost = 1;
    end
  end
  if (channel_lost) fail_test("the channel lost a flit of the dropped range");
  if (u_ba.recoveries.size() != 1) begin
    fail_test($sformatf(
              "%0d flits lost B->A, expected flit %0d alone", u_ba.recoveries.size(), LossSeq));
  end

  // Check the repair times
  loss_expect_recovery("drop_catch_up", LossSeq, LossDelayLimit + int'(holdoff) + HeaderPeriod);
  if (filled < 0 || range_nak - filled > LossDelayLimit) begin
    fail_test(
        $sformatf(
        "RANGE NAK %0d cycles after the gap filled, limit %0d", range_nak - filled, LossDelayLimit
        ));
  end
  if (loss_cnt_b["CNT_RESEND"] != u_ba.resends) begin
    fail_test(
        $sformatf(
        "B counted %0d resent flits, the channel saw %0d", loss_cnt_b["CNT_RESEND"], u_ba.resends));
  end
  if (u_ba.resends < range_flits + 2) begin
    fail_test($sformatf(
              "B resent %0d flits, fewer than the dropped %0d and two of %0d",
              u_ba.resends,
              range_flits,
              LossSeq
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
    "range_nak_wrap": test_range_nak_wrap();
    "loss_ab": test_loss_ab();
    "drop_catch_up": test_drop_catch_up();
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
