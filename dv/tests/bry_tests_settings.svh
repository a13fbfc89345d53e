// Packing and timer settings tests

// Credit channel of R in the flit header. The transmit pins are decoded with the flit assembly
// and layout constants of the wire format test.
localparam int StreamCreditR = 0;

// Sizes of the interface specification at the default parameters
localparam int SettingsOutstanding = 64;
localparam int SettingsRPool = 512;
localparam int SettingsMessageBeats = 4;

// Message headers of new DATA flits, in slot stream order. A row is numbered
// twice the flit count plus one for slots 8 to 14.
typedef struct {
  logic [2:0] tag;
  int beats;
  longint row;
  longint cycle;
} stream_message_t;

bit stream_on = 0;
int stream_next_seq[2];
longint stream_new_flits[2];
longint stream_resent[2];
logic [2:0] stream_open_tag[2];
int stream_open_left[2];

// Start both decoders at a session start
function automatic void stream_reset();
  for (int dir = 0; dir < 2; dir++) begin
    wire_aligned[dir] = 0;
    stream_next_seq[dir] = 0;
    stream_new_flits[dir] = 0;
    stream_resent[dir] = 0;
    stream_open_left[dir] = 0;
  end
endfunction

// Slots that follow a message header
function automatic int stream_body(logic [127:0] slot, output int beats);
  int body;
  body  = 0;
  beats = 0;
  if (slot[2:0] == WireTagR) begin
    beats = int'(slot[12:11]) + 1;
    body  = 8 * beats;
  end else if (slot[2:0] == WireTagW) begin
    beats = int'(slot[4:3]) + 1;
    for (int beat = 0; beat < beats; beat++) body += slot[5+beat] ? 8 : 9;
  end
  return body;
endfunction

// Walk the slots of one new DATA flit and hand each message header on
function automatic void stream_data_flit(int dir);
  for (int slot = 0; slot < WireSlots; slot++) begin
    logic [127:0] value;
    stream_message_t message;
    if (stream_open_left[dir] > 0) begin
      stream_open_left[dir]--;
      continue;
    end
    value = wire_slot_bits(dir, slot);
    if (value[2:0] == 3'd0) continue;
    message.tag = value[2:0];
    stream_open_left[dir] = stream_body(value, message.beats);
    message.row = 2 * stream_new_flits[dir] + (slot >= WireRowSlots ? 1 : 0);
    message.cycle = wire_half0_cycle[dir];
    settings_message(dir, message);
  end
endfunction

function automatic void stream_flit(int dir);
  logic [47:0] header;
  int seq;
  bit is_new;
  for (int k = 0; k < 6; k++) header[8*k+:8] = wire_bytes[dir][k];
  if (header[2:1] != WireRun) return;
  seq = int'(header[12:3]);
  is_new = header[0] && seq == stream_next_seq[dir];
  settings_header(dir, header, is_new);
  if (!header[0]) return;
  if (!is_new) begin
    stream_resent[dir]++;
    return;
  end
  stream_next_seq[dir] = (stream_next_seq[dir] + 1) % WireSeqSpace;
  stream_data_flit(dir);
  stream_new_flits[dir]++;
endfunction

always @(posedge clk) begin
  if (stream_on) begin
    if (wire_half_in(0, rst_n_a && a_phy_tx_valid, a_phy_tx_sos, a_phy_tx_data)) stream_flit(0);
    if (wire_half_in(1, rst_n_b && b_phy_tx_valid, b_phy_tx_sos, b_phy_tx_data)) stream_flit(1);
  end
end

// RESP_WEIGHT. A sends R messages for B's 16-beat reads and AR requests for its own one-beat
// reads. While both are staged without a break, the packing rules fix the number of response
// messages between two requests: one that starts in the row of the earlier request is packed
// while the AR tag is taken, which restarts the count, and exactly RESP_WEIGHT (0 acts as 1)
// follow in later rows.
localparam int WeightSettle = 300;
localparam int WeightWindow = 2000;
localparam int WeightMinChecks = 8;

// The specification gives no latency from a port to the packer, or from the packer to the pins
// other than the last 4 cycles, so a pair of requests is checked only when both staging queues
// were seen full from this margin before the earlier request.
localparam int WeightMargin = 64;

// Staging is taken as never empty while it is seen full often enough. The R staging holds 64
// beats and the AR staging 4 requests, and each gives up at most one entry a cycle.
localparam int WeightRFullGap = 16;
localparam int WeightArFullGap = 3;

bit weight_on = 0;
int weight_expected = 1;
longint weight_phase_start = 0;
longint weight_r_full_last = 0;
longint weight_ar_full_last = 0;
longint weight_unsat_last = 0;
bit weight_prev_valid = 0;
longint weight_prev_row = 0;
longint weight_prev_cycle = 0;
longint weight_run_rows[$];
int weight_checked = 0;
int weight_skipped = 0;
int weight_errors = 0;
int weight_counts[int];

always @(posedge clk) begin
  if (rst_n_a && a_m_rvalid && !a_m_rready) weight_r_full_last = cycle;
  if (rst_n_a && a_s_arvalid && !a_s_arready) weight_ar_full_last = cycle;
  if (cycle - weight_r_full_last > WeightRFullGap || cycle - weight_ar_full_last > WeightArFullGap
      || u_a_mgr.reads_issued - u_a_mgr.reads_done >= SettingsOutstanding) begin
    weight_unsat_last = cycle;
  end
end

function automatic void weight_message(stream_message_t message);
  int responses;
  bit request;
  if (message.tag == WireTagR || message.tag == WireTagB) begin
    weight_run_rows.push_back(message.row);
    return;
  end
  request = message.tag == WireTagAr || message.tag == WireTagAw || message.tag == WireTagW;
  if (!request) return;

  // Count the responses in rows after the earlier request
  responses = 0;
  foreach (weight_run_rows[i]) if (weight_run_rows[i] > weight_prev_row) responses++;
  if (weight_on && weight_prev_valid && weight_prev_cycle >= weight_phase_start) begin
    if (weight_unsat_last >= weight_prev_cycle - WeightMargin) begin
      weight_skipped++;
    end else begin
      weight_checked++;
      if (!weight_counts.exists(responses)) weight_counts[responses] = 0;
      weight_counts[responses]++;
      if (responses != weight_expected) begin
        weight_errors++;
        if (weight_errors <= 10) begin
          fail_test($sformatf(
                    "A->B: %0d response messages between the requests in rows %0d and %0d (cycle %0d), expected %0d",
                    responses,
                    weight_prev_row,
                    message.row,
                    message.cycle,
                    weight_expected
                    ));
        end
      end
    end
  end
  weight_prev_valid = 1;
  weight_prev_row   = message.row;
  weight_prev_cycle = message.cycle;
  weight_run_rows.delete();
endfunction

task automatic weight_phase(logic [31:0] weight);
  string text;
  write_reg("a", RESP_WEIGHT, weight);
  weight_expected = weight == 0 ? 1 : int'(weight);
  weight_phase_start = cycle + WeightSettle;
  weight_checked = 0;
  weight_skipped = 0;
  weight_counts.delete();
  $display("%0d: A RESP_WEIGHT %0d, expecting %0d response messages before each request", cycle,
           weight, weight_expected);
  repeat (WeightSettle + WeightWindow) @(posedge clk);
  text = "";
  foreach (weight_counts[count]) text = {text, $sformatf(" %0d:%0d", count, weight_counts[count])};
  $display(
      "MEASURE resp_weight %0d: %0d request pairs checked, %0d skipped while a staging queue was not full; responses between requests (count:pairs)%s",
      weight, weight_checked, weight_skipped, text);
  if (weight_checked < WeightMinChecks) begin
    fail_test($sformatf(
              "RESP_WEIGHT %0d: only %0d request pairs met full staging, expected %0d",
              weight,
              weight_checked,
              WeightMinChecks
              ));
  end
endtask

task automatic test_resp_weight();
  reset_both();
  load_case();
  u_a_mem.latency_min = 0;
  u_a_mem.latency_max = 0;
  u_b_mem.latency_min = 0;
  u_b_mem.latency_max = 0;
  stream_reset();
  stream_on = 1;
  link_up_both();
  start_traffic();
  weight_on = 1;
  weight_phase(32'd2);
  weight_phase(32'd0);
  weight_phase(32'd15);
  weight_on = 0;
  write_reg("a", RESP_WEIGHT, RESP_WEIGHT_RESET);
  wait_traffic(200000);
  check_traffic();
  stream_on = 0;
endtask

// Credit-gated packing. B's s_axi takes no R beat, so B's R buffer fills. The R credit that A
// holds is bounded from the wire: A's R beats against the credit_cnt of channel R that B had
// sent one channel delay before each message, which is at least what A had received.
localparam int CreditSettle = 1000;
localparam int CreditTrickle = 40;
localparam int CreditTrickleGap = 60;
localparam int CreditHoldLimit = 40000;

bit credit_on = 0;
longint credit_consumed = 0;
longint credit_returned = 0;
int credit_last_count = 0;
longint credit_history_cycle[$];
longint credit_history_total[$];
longint credit_peak = 0;
longint credit_full_from = -1;
longint credit_last_r = 0;
int credit_messages = 0;
int credit_checked_messages = 0;
int credit_errors = 0;

function automatic void credit_header(logic [47:0] header);
  int count;
  if (int'(header[37:35]) != StreamCreditR) return;
  count = int'(header[47:38]);
  credit_returned += (count - credit_last_count + 1024) % 1024;
  credit_last_count = count;
  credit_history_cycle.push_back(cycle);
  credit_history_total.push_back(credit_returned);
endfunction

function automatic void credit_message(stream_message_t message);
  longint returned;
  longint in_use;
  if (message.tag != WireTagR) return;
  credit_consumed += message.beats;
  credit_last_r = message.cycle;
  credit_messages++;

  // Latest return that B had sent a channel delay before the message
  while (credit_history_cycle.size() > 1 &&
         credit_history_cycle[1] <= message.cycle - u_ba.delay) begin
    void'(credit_history_cycle.pop_front());
    void'(credit_history_total.pop_front());
  end
  returned = 0;
  if (credit_history_cycle.size() != 0 && credit_history_cycle[0] <= message.cycle - u_ba.delay)
    returned = credit_history_total[0];
  in_use = credit_consumed - returned;
  if (in_use > credit_peak) credit_peak = in_use;
  if (in_use > SettingsRPool) begin
    credit_errors++;
    if (credit_errors <= 10) begin
      fail_test($sformatf(
                "A->B: R message of %0d beats at cycle %0d leaves at least %0d R credits in use, pool %0d",
                message.beats,
                message.cycle,
                in_use,
                SettingsRPool
                ));
    end
  end

  // With the R staging full, every message carries four beats
  if (credit_full_from >= 0 && message.cycle >= credit_full_from) begin
    credit_checked_messages++;
    if (message.beats != SettingsMessageBeats) begin
      credit_errors++;
      if (credit_errors <= 10) begin
        fail_test($sformatf(
                  "A->B: R message of %0d beats at cycle %0d with the R staging full, expected %0d",
                  message.beats,
                  message.cycle,
                  SettingsMessageBeats
                  ));
      end
    end
  end
endfunction

// Wait until A sends no R message for a while, then check the credit that A holds
task automatic credit_settle(string when);
  longint in_use;
  credit_last_r = cycle;
  while (cycle - credit_last_r < CreditSettle && cycle < timeout - CreditHoldLimit) begin
    @(posedge clk);
  end
  in_use = credit_consumed - credit_returned;
  $display(
      "MEASURE credit_gate %s: A sent %0d R beats in %0d messages, B returned %0d, %0d in use (pool %0d), peak bound %0d",
      when, credit_consumed, credit_messages, credit_returned, in_use, SettingsRPool, credit_peak);
  if (in_use > SettingsRPool || in_use <= SettingsRPool - SettingsMessageBeats) begin
    fail_test($sformatf(
              "%s: A stopped with %0d R credits in use, expected %0d to %0d",
              when,
              in_use,
              SettingsRPool - SettingsMessageBeats + 1,
              SettingsRPool
              ));
  end
endtask

task automatic test_credit_gate();
  longint taken;
  timeout = cycle + 200000;
  reset_both();
  load_case();
  u_a_mem.latency_min = 0;
  u_a_mem.latency_max = 0;
  u_b_mgr.rready_pct = 0;
  credit_on = 1;
  stream_reset();
  stream_on = 1;
  link_up_both();
  $display("%0d: B's s_axi takes no R beat", cycle);
  start_traffic();
  credit_settle("with B's RREADY low");

  // Return single credits while A's R staging is full, so that each message waits for four
  if (!(a_m_rvalid === 1'b1 && a_m_rready === 1'b0)) fail_test("A's R staging is not full");
  credit_full_from = cycle;
  taken = u_b_mgr.r_beats;
  $display("%0d: B's s_axi takes %0d R beats one at a time", cycle, CreditTrickle);
  for (int beat = 0; beat < CreditTrickle; beat++) begin
    u_b_mgr.rready_pct = 100;
    wait (b_s_rvalid === 1'b1 && b_s_rready === 1'b1);
    u_b_mgr.rready_pct = 0;
    repeat (CreditTrickleGap) @(posedge clk);
  end
  credit_settle("after single R beats");
  credit_full_from = -1;
  $display("%0d: B's s_axi took %0d R beats, A sent %0d messages with its R staging full", cycle,
           u_b_mgr.r_beats - taken, credit_checked_messages);
  if (credit_checked_messages < CreditTrickle / SettingsMessageBeats - 1) begin
    fail_test($sformatf(
              "A sent %0d R messages for %0d single credits, expected at least %0d",
              credit_checked_messages,
              u_b_mgr.r_beats - taken,
              CreditTrickle / SettingsMessageBeats - 1
              ));
  end

  // Release B's s_axi and finish against the model
  $display("%0d: B's s_axi takes R again", cycle);
  u_b_mgr.rready_pct = 100;
  wait_traffic(100000);
  check_traffic();
  stream_on = 0;
  credit_on = 0;
endtask

// NAK_HOLDOFF away from its reset value. A DATA flit from B and its first resend are spoiled, so
// A names it in every header until a copy arrives. B acts on the same nak_seq again only when
// its holdoff has run out, which shows as the gap between resends on B's transmit pins. The
// upper bound adds a flit slot for the run to let the flit go, a header period for the next
// NAK and a flit slot for the resend.
localparam int HoldoffLong = 600;
localparam int HoldoffShort = 100;
localparam int HoldoffSlack = 6;
localparam int HoldoffLookahead = 100;
localparam int HoldoffCapture = 2000;

int holdoff_seq = -1;
longint holdoff_first = -1;
longint holdoff_sends[$];

function automatic void holdoff_header(logic [47:0] header);
  if (!header[0] || int'(header[12:3]) != holdoff_seq) return;
  if (holdoff_first < 0) begin
    holdoff_first = cycle;
  end else if (cycle - holdoff_first < HoldoffCapture) begin
    holdoff_sends.push_back(cycle);
  end
endfunction

// Spoil a flit ahead of B's next sequence number and its first resend, and check the gaps
task automatic holdoff_case(int holdoff, int min_resends, int max_resends);
  int seq;
  int limit;
  timeout = cycle + 100000;
  write_reg("b", NAK_HOLDOFF, holdoff);
  u_ba.nak_holdoff = holdoff;
  seq = (stream_next_seq[1] + HoldoffLookahead) % WireSeqSpace;
  holdoff_sends.delete();
  holdoff_first = -1;
  holdoff_seq   = seq;
  $display("%0d: B NAK_HOLDOFF %0d, DATA flit %0d and its first resend spoiled B->A", cycle,
           holdoff, seq);
  u_ba.lose_seq(seq);
  u_ba.lose_resend(seq, 1);
  wait (holdoff_first >= 0 && cycle - holdoff_first >= HoldoffCapture);
  holdoff_seq = -1;
  $display("%0d: flit %0d first sent at cycle %0d", cycle, seq, holdoff_first);
  for (int i = 0; i < holdoff_sends.size(); i++) begin
    $display("%0d: flit %0d resent at cycle %0d, %0d cycles after the transmission before", cycle,
             seq, holdoff_sends[i],
             holdoff_sends[i] - (i == 0 ? holdoff_first : holdoff_sends[i-1]));
  end
  if (holdoff_sends.size() < min_resends || holdoff_sends.size() > max_resends) begin
    fail_test($sformatf(
              "flit %0d resent %0d times with NAK_HOLDOFF %0d, expected %0d to %0d",
              seq,
              holdoff_sends.size(),
              holdoff,
              min_resends,
              max_resends
              ));
  end

  // Every gap is at least the holdoff, and the gaps that a repeated NAK must close are short
  for (int i = 1; i < holdoff_sends.size(); i++) begin
    longint gap;
    gap = holdoff_sends[i] - holdoff_sends[i-1];
    $display("MEASURE nak_holdoff %0d: resends %0d and %0d of flit %0d are %0d cycles apart",
             holdoff, i, i + 1, seq, gap);
    if (gap < holdoff - 1) begin
      fail_test(
          $sformatf(
          "NAK_HOLDOFF %0d: resends %0d cycles apart at cycle %0d", holdoff, gap, holdoff_sends[i]
          ));
    end
    if (i < min_resends && gap > holdoff + HoldoffSlack) begin
      fail_test($sformatf(
                "NAK_HOLDOFF %0d: resend %0d came %0d cycles after the one before, limit %0d",
                holdoff,
                i + 1,
                gap,
                holdoff + HoldoffSlack
                ));
    end
  end
  limit = LossDelayLimit + holdoff + HeaderPeriod;
  loss_expect_recovery("nak_holdoff", seq, limit);
endtask

task automatic test_nak_holdoff();
  timeout = cycle + 100000;
  stream_reset();
  stream_on = 1;
  loss_start();

  // Above the reset value the spoiled resend is followed by exactly one more
  holdoff_case(HoldoffLong, 2, 2);

  // Below the ack loop the NAKs still on their way resend the flit once more, which the
  // specification allows. The repeat check of the channel model would count that as waste.
  u_ab.check_repeats = 0;
  u_ba.check_repeats = 0;
  holdoff_case(HoldoffShort, 3, 4);
  wait_traffic(60000);
  loss_check(1);
  stream_on = 0;
endtask

// TRAIN_TIMEOUT. The PHY of A drops phy_train_done and holds training. A new value written
// while A is in TRAIN takes effect only when the timer is next loaded, on the next entry to
// TRAIN. Zero acts as one, so A's path from the drop to FAILED through three timeouts lasts
// as long with 0 as with 1, and three cycles longer with 2.
localparam int TimerFirst = 1200;
localparam int TimerSecond = 500;
localparam int TimerWriteAfter = 100;
localparam int TimerSlack = 16;
localparam int TimerFailLimit = 2000;

longint timer_rises[$];
longint timer_falls[$];
logic timer_train_q = 1'b0;

always @(posedge clk) begin
  timer_train_q <= a_phy_train_req;
  if (rst_n_a && a_phy_train_req === 1'b1 && timer_train_q !== 1'b1) timer_rises.push_back(cycle);
  if (rst_n_a && a_phy_train_req === 1'b0 && timer_train_q === 1'b1) timer_falls.push_back(cycle);
end

// Poll CNT_RETRAIN until it reads count, giving the cycle of the read
task automatic timer_wait_count(int count, longint limit, output longint seen);
  logic [31:0] data;
  longint start;
  start = cycle;
  seen  = -1;
  while (cycle - start < limit) begin
    read_reg("a", CNT_RETRAIN, data);
    if (data >= count) begin
      seen = cycle;
      if (data != count) fail_test($sformatf("A CNT_RETRAIN %0d, expected %0d", data, count));
      return;
    end
  end
  fail_test($sformatf("A CNT_RETRAIN never reached %0d within %0d cycles", count, limit));
endtask

// Drop A's training with a given TRAIN_TIMEOUT and time the way to FAILED on the pins
task automatic timer_fail_run(logic [31:0] setting, output longint duration);
  longint dropped;
  longint first_rise;
  bit ok;
  duration = -1;
  write_reg("a", TRAIN_TIMEOUT, setting);
  write_reg("a", CNT_RETRAIN, 32'h0);
  write_reg("a", CNT_LINK_FAIL, 32'h0);
  timer_rises.delete();
  timer_falls.delete();
  dropped = cycle;
  u_ab.train_hold = 1;
  $display("%0d: TRAIN_TIMEOUT %0d at A, PHY of A drops phy_train_done", cycle, setting);
  wait_status("a", STATUS_FAILED_MASK, TimerFailLimit, ok);
  if (!ok) return;
  repeat (20) @(posedge clk);
  if (timer_rises.size() == 0 || timer_falls.size() == 0) begin
    fail_test($sformatf(
              "TRAIN_TIMEOUT %0d: phy_train_req rose %0d and fell %0d times",
              setting,
              timer_rises.size(),
              timer_falls.size()
              ));
    return;
  end
  first_rise = timer_rises[0];
  duration   = timer_falls[$] - first_rise;
  $display(
      "MEASURE train_timeout %0d: phy_train_req rose %0d cycles after the drop, %0d rises and %0d falls, FAILED %0d cycles after the first rise",
      setting, first_rise - dropped, timer_rises.size(), timer_falls.size(), duration);
  expect_reg("a", CNT_RETRAIN, 4, "CNT_RETRAIN after the timeouts");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the timeouts");

  // Train again from DISABLED with the reset timeout
  write_reg("a", TRAIN_TIMEOUT, TRAIN_TIMEOUT_RESET);
  u_a_apb.apb_write(CTRL, 32'h0);
  u_b_apb.apb_write(CTRL, 32'h0);
  u_ab.train_hold = 0;
  repeat (16) @(posedge clk);
  relink_both(40000);
endtask

task automatic test_train_timeout();
  longint entered;
  longint first;
  longint second;
  longint with_one;
  longint with_zero;
  longint with_two;
  bit ok;
  timeout = cycle + 200000;
  reset_both();
  read_counts();
  link_up_both();

  // A new value written in TRAIN waits for the next load
  write_reg("a", TRAIN_TIMEOUT, TimerFirst);
  timer_rises.delete();
  u_ab.train_hold = 1;
  $display("%0d: TRAIN_TIMEOUT %0d at A, PHY of A drops phy_train_done", cycle, TimerFirst);
  wait (timer_rises.size() != 0);
  entered = timer_rises[0];
  wait (cycle >= entered + TimerWriteAfter);
  write_reg("a", TRAIN_TIMEOUT, TimerSecond);
  $display("%0d: A in TRAIN since cycle %0d, TRAIN_TIMEOUT now %0d", cycle, entered, TimerSecond);
  timer_wait_count(2, TimerFirst + TimerSecond, first);
  timer_wait_count(3, TimerFirst + TimerSecond, second);
  $display(
      "MEASURE train_timeout: first timeout read %0d cycles after TRAIN entry (expected %0d), second %0d after the first (expected %0d)",
      first - entered, TimerFirst, second - first, TimerSecond);
  if (first - entered < TimerFirst - TimerSlack || first - entered > TimerFirst + TimerSlack) begin
    fail_test($sformatf(
              "first timeout %0d cycles after TRAIN entry, expected %0d to %0d",
              first - entered,
              TimerFirst - TimerSlack,
              TimerFirst + TimerSlack
              ));
  end
  if (second - first < TimerSecond - TimerSlack || second - first > TimerSecond + TimerSlack) begin
    fail_test($sformatf(
              "second timeout %0d cycles after the first, expected %0d to %0d",
              second - first,
              TimerSecond - TimerSlack,
              TimerSecond + TimerSlack
              ));
  end

  // Let A train and recover
  u_ab.train_hold = 0;
  wait_status("a", LINK_UP, 20000, ok);
  wait_status("b", LINK_UP, 20000, ok);
  repeat (2000) @(posedge clk);
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL after the recovered timeouts");
  expect_reg("a", STATUS, StatusRunning, "STATUS after the recovered timeouts");

  // Zero acts as one
  timer_fail_run(32'd1, with_one);
  timer_fail_run(32'd0, with_zero);
  timer_fail_run(32'd2, with_two);
  $display("MEASURE train_timeout: drop to FAILED with 1, 0 and 2: %0d, %0d and %0d cycles",
           with_one, with_zero, with_two);
  if (with_one < 0 || with_zero != with_one) begin
    fail_test($sformatf(
              "TRAIN_TIMEOUT 0 took %0d cycles to FAILED and 1 took %0d, expected equal",
              with_zero,
              with_one
              ));
  end
  if (with_one < 0 || with_two != with_one + 3) begin
    fail_test($sformatf(
              "TRAIN_TIMEOUT 2 took %0d cycles to FAILED, expected %0d", with_two, with_one + 3));
  end
endtask

// SILENCE_TIMEOUT. The timer restarts on every good flit, so a new value written on a running
// link is loaded within a flit period, while one written after the B->A channel has gone quiet
// waits for the next good flit. A good flit arrives every second cycle on a busy link, so a
// setting of one sees a cycle without a good flit in every flit period. Zero must do the same.
localparam int SilenceBefore = 1000;
localparam int SilenceAfter = 300;
localparam int SilenceQuietWrite = 50;
localparam int SilenceCutFlits = 4000;
localparam int SilenceSlack = 32;
localparam int SilenceWatch = 2000;
localparam int SilenceRecover = 2000;

longint silence_rx_last = 0;

always @(posedge clk) begin
  if (rst_n_a && a_phy_rx_valid === 1'b1) silence_rx_last <= cycle;
end

// A setting on a running link: the retrains it starts and whether A fails, after a while
task automatic silence_live(logic [31:0] setting, output int retrains, output bit failed);
  logic [31:0] data;
  write_reg("a", CNT_RETRAIN, 32'h0);
  write_reg("a", SILENCE_TIMEOUT, setting);
  $display("%0d: SILENCE_TIMEOUT %0d at A on a running link", cycle, setting);
  repeat (SilenceWatch) @(posedge clk);
  read_reg("a", CNT_RETRAIN, data);
  retrains = int'(data);
  read_reg("a", STATUS, data);
  failed = (data & STATUS_FAILED_MASK) != 0;
  $display("MEASURE silence_timeout %0d: %0d retrains and %s within %0d cycles", setting, retrains,
           failed ? "FAILED" : "not FAILED", SilenceWatch);

  // Train again with the reset value
  write_reg("a", SILENCE_TIMEOUT, SILENCE_TIMEOUT_RESET);
  u_a_apb.apb_write(CTRL, 32'h0);
  u_b_apb.apb_write(CTRL, 32'h0);
  repeat (16) @(posedge clk);
  relink_both(40000);
  repeat (SilenceRecover) @(posedge clk);
endtask

task automatic test_silence_timeout();
  longint last;
  longint fired;
  int retrains_one;
  int retrains_zero;
  bit failed_one;
  bit failed_zero;
  bit ok;
  timeout = cycle + 200000;
  reset_both();
  read_counts();
  link_up_both();

  // A value written after the channel went quiet waits for the next load
  write_reg("a", SILENCE_TIMEOUT, SilenceBefore);
  repeat (200) @(posedge clk);
  timer_rises.delete();
  u_ba.drop_next = SilenceCutFlits;
  $display("%0d: SILENCE_TIMEOUT %0d at A, B->A channel drops every flit", cycle, SilenceBefore);
  wait (cycle - silence_rx_last >= SilenceQuietWrite);
  last = silence_rx_last;
  write_reg("a", SILENCE_TIMEOUT, SilenceAfter);
  $display("%0d: last lane word at A in cycle %0d, SILENCE_TIMEOUT now %0d", cycle, last,
           SilenceAfter);
  while (timer_rises.size() == 0 && cycle - last < 4 * SilenceBefore) @(posedge clk);
  u_ba.drop_next = 0;
  if (timer_rises.size() == 0) begin
    fail_test("A never retrained with the B->A channel quiet");
    return;
  end
  fired = timer_rises[0] - last;
  $display(
      "MEASURE silence_timeout: phy_train_req rose %0d cycles after the last lane word at A, expected %0d to %0d",
      fired, SilenceBefore, SilenceBefore + SilenceSlack);
  if (fired < SilenceBefore || fired > SilenceBefore + SilenceSlack) begin
    fail_test($sformatf(
              "silence retrain %0d cycles after the last lane word, expected %0d to %0d",
              fired,
              SilenceBefore,
              SilenceBefore + SilenceSlack
              ));
  end
  wait_status("a", LINK_UP, 20000, ok);
  wait_status("b", LINK_UP, 20000, ok);
  repeat (SilenceRecover) @(posedge clk);
  expect_reg("a", CNT_RETRAIN, 1, "CNT_RETRAIN after the silence retrain");
  expect_reg("a", STATUS, StatusRunning, "STATUS after the silence retrain");
  write_reg("a", SILENCE_TIMEOUT, SILENCE_TIMEOUT_RESET);

  // Zero acts as one on a running link
  silence_live(32'd1, retrains_one, failed_one);
  silence_live(32'd0, retrains_zero, failed_zero);
  if (retrains_zero != retrains_one || failed_zero != failed_one) begin
    fail_test($sformatf(
              "SILENCE_TIMEOUT 0 gave %0d retrains (%s), 1 gave %0d (%s), expected the same",
              retrains_zero,
              failed_zero ? "FAILED" : "up",
              retrains_one,
              failed_one ? "FAILED" : "up"
              ));
  end
  if (retrains_one == 0) fail_test("SILENCE_TIMEOUT 1 started no retrain on a running link");
endtask

// Hand the decoded stream to the tests that use it
function automatic void settings_message(int dir, stream_message_t message);
  if (dir == 0 && weight_on) weight_message(message);
  if (dir == 0 && credit_on) credit_message(message);
endfunction

function automatic void settings_header(int dir, logic [47:0] header, bit is_new);
  if (dir == 1 && credit_on) credit_header(header);
  if (dir == 1 && holdoff_seq >= 0 && !(is_new && holdoff_first >= 0)) holdoff_header(header);
endfunction

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "resp_weight": test_resp_weight();
    "credit_gate": test_credit_gate();
    "nak_holdoff": test_nak_holdoff();
    "train_timeout": test_train_timeout();
    "silence_timeout": test_silence_timeout();
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
