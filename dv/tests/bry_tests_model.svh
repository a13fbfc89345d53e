// Protocol model cases

// REPLAY_TIMEOUT of 1 fires the replay timer one flit slot after a flit goes into an empty replay
// buffer. From an idle link the full resend then follows the burst's second new flit directly.
localparam int ModelEagerTimeout = 1;

// One-way delays of the bring-up reset tests. The reset side reaches RUN first because its flits
// take longer, and the far side's flits still reach it after it could align again and before
// its quiet time ends.
localparam int ModelLongDelay = 600;
localparam int ModelShortDelay = 300;

// Receive quiet time after a block reset, and the margin by which the late instance of
// run_on_data starts after it
localparam int ModelQuiet = 1024;
localparam int ModelLateStart = 100;

// Cycles from a resend's row 1 in the replay unit to its row 0 at the channel, at most
localparam int ModelTxLatency = 8;

localparam logic [1:0] HsSync = 2'd1;

// Pipeline cases
//
// Start the loss traffic with B's replay timer set. A holds its first read until pipe_finish.
task automatic pipe_start(int replay_timeout);
  u_a_mgr.phase_limit = -1;
  loss_start();
  u_ba.check_runs = 1;

  // The timer runs out while acks are still on their way, so the timeout check is off
  u_ba.check_timeout = 0;
  u_b_apb.apb_write(REPLAY_TIMEOUT, replay_timeout);
  u_ba.replay_timeout = replay_timeout;
  $display("%0d: B REPLAY_TIMEOUT %0d", cycle, replay_timeout);
endtask

// Issue the first read, let it complete and B's flits be acknowledged, restore the replay timer,
// then run the rest of the traffic
task automatic pipe_finish();
  longint start;
  u_a_mgr.phase_limit = 0;
  $display("%0d: A issues its first read into the idle link", cycle);
  wait_phase("a", 0, 20000, "first read");
  start = cycle;
  while (u_ba.oldest != u_ba.next_seq && cycle - start < 5000) @(posedge clk);
  if (u_ba.oldest != u_ba.next_seq) fail_test("B's flits of the first read never acknowledged");
  u_b_apb.apb_write(REPLAY_TIMEOUT, REPLAY_TIMEOUT_RESET);
  u_ba.replay_timeout = REPLAY_TIMEOUT_RESET;
  u_ba.check_timeout  = 1;
  $display("%0d: B REPLAY_TIMEOUT back to %0d, %0d flits sent, the rest of the reads follow",
           cycle, REPLAY_TIMEOUT_RESET, u_ba.next_seq);
  u_a_mgr.phase_limit = AnyPhase;
  wait_traffic(60000);
  loss_check(1);
endtask

// A new flit is followed directly by a full resend that includes it, so the resend takes
// its row 1 from the write-holding register. The flit is spoiled on its first transmission, so
// the resent copy is the one that A uses.
task automatic test_hold_bypass();
  int spoiled;
  longint loaded;
  longint bypassed;
  longint drained;
  longint delivered;
  timeout = cycle + 100000;
  pipe_start(ModelEagerTimeout);
  u_ba.spoil_before_resend = 1;
  pipe_finish();

  // Follow the spoiled flit through the replay unit of B
  spoiled = u_ba.spoiled_before_resend;
  if (spoiled < 0) begin
    fail_test("no new flit was directly followed by a resend");
    return;
  end
  loaded = u_b.u_replay_cov.hold_loaded_at[spoiled];
  bypassed = u_b.u_replay_cov.bypass_at[spoiled];
  drained = u_b.u_replay_cov.hold_drained_at[spoiled];
  delivered = u_ba.recovered_at(spoiled);
  $display(
      "MEASURE hold_bypass: flit %0d spoiled, row 1 held in cycle %0d, resent with row 1 from the register in cycle %0d, on the wire in cycle %0d; B full resends %0d, register bypasses %0d",
      spoiled, loaded, bypassed, delivered, loss_cnt_b["CNT_FULL_RESEND"],
      u_b.u_replay_cov.bypasses);

  // Check that the scenario happened
  if (loss_cnt_b["CNT_FULL_RESEND"] == 0) fail_test("B never started a full resend");
  if (loaded < 0) fail_test($sformatf("row 1 of flit %0d never went into the register", spoiled));
  if (bypassed < loaded) begin
    fail_test($sformatf("flit %0d was not resent with row 1 from the register", spoiled));
  end
  if (drained >= loaded && drained < bypassed) begin
    fail_test($sformatf("the register drained flit %0d before its resend", spoiled));
  end

  // The only good copy of the flit is the resend that took the register
  if (delivered < bypassed || delivered > bypassed + ModelTxLatency) begin
    fail_test($sformatf(
              "flit %0d reached the wire in cycle %0d, not with the resend of cycle %0d",
              spoiled,
              delivered,
              bypassed
              ));
  end
endtask

// A new flit is followed directly by a NAK resend, so its row 1 waits in the
// write-holding register and drains at the next idle port cycle. The new flit is spoiled, and
// its own resend later reads row 1 from the SRAM.
task automatic test_hold_drain();
  int spoiled;
  longint loaded;
  longint drained;
  longint reread;
  timeout = cycle + 100000;
  loss_start();
  u_ba.lose_seq(LossSeq);
  u_ba.spoil_before_resend = 1;
  $display("%0d: hold_drain: DATA %0d spoiled B->A, and the new flit before its resend", cycle,
           LossSeq);
  wait_traffic(60000);
  loss_check(1);

  // Follow the spoiled flit through the replay unit of B
  spoiled = u_ba.spoiled_before_resend;
  if (spoiled < 0) begin
    fail_test("no new flit was directly followed by a resend");
    return;
  end
  loaded  = u_b.u_replay_cov.hold_loaded_at[spoiled];
  drained = u_b.u_replay_cov.hold_drained_at[spoiled];
  reread  = u_b.u_replay_cov.ram_row1_at[spoiled];
  $display(
      "MEASURE hold_drain: flit %0d spoiled, row 1 held in cycle %0d, drained in cycle %0d, resent with row 1 from the SRAM in cycle %0d; register loads %0d, drains %0d",
      spoiled, loaded, drained, reread, u_b.u_replay_cov.hold_loads, u_b.u_replay_cov.hold_drains);

  // Check that the scenario happened
  if (loaded < 0) fail_test($sformatf("row 1 of flit %0d never went into the register", spoiled));
  if (drained <= loaded) fail_test($sformatf("the register never drained flit %0d", spoiled));
  if (reread <= drained) begin
    fail_test($sformatf("flit %0d was not resent from the SRAM after the drain", spoiled));
  end
  if (u_b.u_replay_cov.bypass_at[spoiled] >= 0) begin
    fail_test($sformatf("flit %0d was resent from the register", spoiled));
  end

  // Both lost flits come again in time
  loss_expect_recovery("hold_drain", LossSeq, LossDelayLimit);
  loss_expect_recovery("hold_drain", spoiled, LossDelayLimit);
endtask

// B's first flit is lost and its second held at A. The full resend that follows fills the
// gap, and the next new flit arrives while the read of the held flit lands, with nothing else
// held, so A stores it and releases it after the held flit.
task automatic test_release_arrive();
  int hits;
  timeout = cycle + 100000;
  pipe_start(ModelEagerTimeout);
  u_ba.lose_seq(0);
  pipe_finish();

  // Check that the scenario happened
  hits = u_a.u_reorder.u_reorder_sva.behind_release;
  $display(
      "MEASURE release_arrive: A stored %0d expected flits behind a landing release read, the last %0d; flit 0 delivered %0d cycles after its first transmission; B full resends %0d",
      hits, u_a.u_reorder.u_reorder_sva.behind_release_seq, u_ba.recovery_of(0),
      loss_cnt_b["CNT_FULL_RESEND"]);
  if (loss_cnt_b["CNT_FULL_RESEND"] == 0) fail_test("B never started a full resend");
  if (hits == 0) fail_test("no expected flit arrived while a release read landed");
  loss_expect_recovery("release_arrive", 0, LossDelayLimit);
endtask

// A reaches RUN on B's SYNC flits while its own SYNC flits are lost, so the first flit B
// sees after A's FRESH flits is DATA 0 in RUN
bit run_watch = 0;
int run_fresh_seen = 0;
int run_first_state = -1;
int run_first_data = -1;
int run_first_seq = -1;
int run_first_hs = -1;
longint run_first_at = -1;

always @(posedge clk) begin
  if (run_watch && ab_hdr_valid) begin
    if (ab_hdr[2:1] == HsFresh) begin
      run_fresh_seen++;
    end else if (run_first_state < 0) begin
      run_first_state = int'(ab_hdr[2:1]);
      run_first_data = int'(ab_hdr[0]);
      run_first_seq = int'(ab_hdr[12:3]);
      run_first_hs = int'(u_b.u_lsm.u_fsm.u_lsm_cov.hs_q);
      run_first_at = cycle;
    end
  end
end

task automatic test_run_on_data();
  bit ok;
  longint start;
  logic [11:0] quiet[5] = '{CNT_PROTO_ERR, CNT_RETRAIN, CNT_LINK_FAIL, CNT_PEER_RESET, CNT_RESEND};
  string quiet_names[5] = '{
      "CNT_PROTO_ERR",
      "CNT_RETRAIN",
      "CNT_LINK_FAIL",
      "CNT_PEER_RESET",
      "CNT_RESEND"
  };
  timeout = cycle + 100000;
  reset_both();
  load_case();

  // Enable B first, so that it listens when A's first FRESH flit arrives
  start = cycle;
  u_b_apb.apb_write(CTRL, TRAIN_EN);
  while (cycle - start < ModelQuiet + ModelLateStart) @(posedge clk);
  u_ab.skip_sync = 1;
  run_watch = 1;
  u_a_apb.apb_write(CTRL, TRAIN_EN);
  $display("%0d: run_on_data: A enabled, its SYNC flits and RUN NULL flits before DATA 0 dropped",
           cycle);

  // A's first request goes as soon as A is up, and B's once B is
  wait_status("a", LINK_UP, 20000, ok);
  if (!ok) return;
  u_a_mgr.enable = 1;
  $display("%0d: A up, its traffic starts", cycle);
  wait_status("b", LINK_UP, 20000, ok);
  if (!ok) return;
  u_b_mgr.enable = 1;
  $display("%0d: B up, its traffic starts", cycle);
  run_watch = 0;
  wait_traffic(100000);
  check_traffic();

  // Check that the scenario happened
  $display(
      "MEASURE run_on_data: A->B dropped %0d SYNC and %0d RUN NULL flits; B saw %0d FRESH flits, then state %0d type %0d sequence %0d in cycle %0d with its own state %0d; B moved SYNC to RUN on a RUN flit %0d times",
      u_ab.skipped_sync, u_ab.skipped_null, run_fresh_seen, run_first_state, run_first_data,
      run_first_seq, run_first_at, run_first_hs, u_b.u_lsm.u_fsm.u_lsm_cov.sync_to_run_on_run);
  if (u_ab.skipped_sync == 0 || u_ab.skip_sync) fail_test("A's SYNC flits were not dropped");
  if (run_fresh_seen == 0) fail_test("B saw no FRESH flit of A");
  if (run_first_state != int'(HsRun) || run_first_data != 1 || run_first_seq != 0) begin
    fail_test("the first flit after A's FRESH flits was not DATA 0 in RUN");
  end
  if (run_first_hs != int'(HsSync)) fail_test("B was not in SYNC when DATA 0 arrived");
  if (u_b.u_lsm.u_fsm.u_lsm_cov.sync_to_run_on_run == 0)
    fail_test("B never moved to RUN on DATA 0");

  // DATA 0 was taken the first time
  if (u_ab.resends != 0) fail_test($sformatf("A resent %0d flits", u_ab.resends));
  foreach (quiet[i]) begin
    expect_reg("a", quiet[i], 0, quiet_names[i]);
    expect_reg("b", quiet[i], 0, quiet_names[i]);
  end
endtask

// The reset side reaches RUN and sends DATA 0 while the other side is in
// SYNC, then is reset and enabled at once. The other side's old SYNC and RUN flits reach the
// reset side after it could align, and its quiet time drops them.
bit stale_watch_rx = 0;
string stale_reset_side = "a";
longint stale_reset_at = 0;
longint stale_cleared_at = 0;
int stale_sync_hits = 0;
int stale_run_hits = 0;

// Counters that stay at zero through a bring-up reset
logic [11:0] stale_counters[3] = '{CNT_PROTO_ERR, CNT_RETRAIN, CNT_LINK_FAIL};
string stale_names[3] = '{"CNT_PROTO_ERR", "CNT_RETRAIN", "CNT_LINK_FAIL"};

always @(posedge clk) begin
  bit from_a;
  logic to_other_valid;
  logic [47:0] to_other;
  logic to_reset_valid;
  logic [47:0] to_reset;
  longint to_other_sent;
  longint to_reset_sent;
  bit aligning;
  from_a = stale_reset_side == "a";
  to_other_valid = from_a ? ab_hdr_valid : ba_hdr_valid;
  to_other = from_a ? ab_hdr : ba_hdr;
  to_other_sent = cycle - longint'(from_a ? u_ab.delay : u_ba.delay);
  to_reset_valid = from_a ? ba_hdr_valid : ab_hdr_valid;
  to_reset = from_a ? ba_hdr : ab_hdr;
  to_reset_sent = cycle - longint'(from_a ? u_ba.delay : u_ab.delay);
  aligning = from_a ? u_ba.rx_quiet_align() : u_ab.rx_quiet_align();

  // The other side clears on the first FRESH flit sent after the reset
  if (stale_watch_rx && stale_cleared_at == 0 && to_other_valid && to_other[2:1] == HsFresh &&
      to_other_sent > stale_reset_at) begin
    stale_cleared_at = cycle;
  end
  if (stale_watch_rx && stale_cleared_at != 0 && cycle == stale_cleared_at + PeerClearMargin) begin
    set_stale_m_watch(from_a ? "b" : "a", 1);
  end

  // Count the other side's flits from before its clear that reach the aligning reset side
  if (stale_watch_rx && to_reset_valid && to_reset[2:1] != HsFresh && aligning &&
      (stale_cleared_at == 0 || to_reset_sent < stale_cleared_at)) begin
    if (to_reset[2:1] == HsSync) stale_sync_hits++;
    else stale_run_hits++;
  end
end

task automatic test_bring_up_reset(string reset_side);
  string other;
  logic [31:0] status;
  logic [31:0] data;
  longint released;
  longint sent;
  longint arrival;
  longint start;
  longint flits;
  int dropped;
  bit ok;
  other   = reset_side == "a" ? "b" : "a";
  timeout = cycle + 100000;
  if (reset_side == "a") begin
    u_ab.delay = ModelLongDelay;
    u_ba.delay = ModelShortDelay;
  end else begin
    u_ba.delay = ModelLongDelay;
    u_ab.delay = ModelShortDelay;
  end
  load_case();
  zero_slverr_watch   = 1;
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;

  // Reset both and enable them in the first cycle
  rst_n_a <= 1'b0;
  rst_n_b <= 1'b0;
  repeat (8) @(posedge clk);
  rst_n_a <= 1'b1;
  rst_n_b <= 1'b1;
  released = cycle;
  fork
    u_a_apb.apb_write(CTRL, TRAIN_EN);
    u_b_apb.apb_write(CTRL, TRAIN_EN);
  join
  $display("%0d: both reset at %0d and enabled; %s reaches RUN first", cycle, released, reset_side);

  // The reset side sends DATA 0 with its read as soon as it is up
  wait_status(reset_side, LINK_UP, 20000, ok);
  if (!ok) return;
  flits = reset_side == "a" ? u_ab.data_flits : u_ba.data_flits;
  start_traffic();
  start = cycle;
  while ((reset_side == "a" ? u_ab.data_flits : u_ba.data_flits) == flits) begin
    @(posedge clk);
    if (cycle - start > 2000) begin
      fail_test({reset_side, " never sent DATA 0"});
      return;
    end
  end
  sent = cycle;
  read_reg(other, STATUS, status);
  $display("%0d: %s sent DATA 0 at %0d; %s STATUS %0h", cycle, reset_side, sent, other, status);
  if (status_hs_state(status) != HS_SYNC) begin
    fail_test($sformatf("%s not in SYNC when DATA 0 was sent (STATUS %0h)", other, status));
    return;
  end

  // Reset that side before DATA 0 arrives, with its manager forgetting the read, and enable it
  stale_reset_side = reset_side;
  stale_reset_at   = cycle;
  stale_cleared_at = 0;
  stale_sync_hits  = 0;
  stale_run_hits   = 0;
  stale_watch_rx   = 1;
  if (reset_side == "a") rst_n_a <= 1'b0;
  else rst_n_b <= 1'b0;
  repeat (8) @(posedge clk);
  if (reset_side == "a") begin
    `BRY_FORGET_OLD_SESSION(u_a_mgr, dropped)
    rst_n_a <= 1'b1;
  end else begin
    `BRY_FORGET_OLD_SESSION(u_b_mgr, dropped)
    rst_n_b <= 1'b1;
  end
  @(posedge clk);
  released = cycle;
  set_stale_m_watch(reset_side, 1);
  write_reg(reset_side, CTRL, TRAIN_EN);
  arrival = sent + longint'(ModelLongDelay);
  $display(
      "%0d: %s reset released at %0d, its manager forgot %0d requests; DATA 0 reaches %s %0d cycles later",
      cycle, reset_side, released, dropped, other, arrival - released);
  if (arrival <= released) fail_test("DATA 0 arrived before the reset ended");

  // The reset side stays FRESH through its quiet time, then both come up
  cov_watch_quiet(reset_side, released, 20000);
  wait_status(other, LINK_UP, 20000, ok);
  stale_watch_rx = 0;
  $display(
      "MEASURE %s: %s cleared %0d cycles after the reset; old flits of %s that reached %s while it aligned in its quiet time: %0d SYNC, %0d RUN",
      test_name, other, stale_cleared_at - released, other, reset_side, stale_sync_hits,
      stale_run_hits);
  if (stale_cleared_at == 0) fail_test({other, " never received a FRESH flit of the new session"});
  if (stale_sync_hits == 0) begin
    fail_test($sformatf("no old SYNC flit of %s reached %s inside its quiet time", other, reset_side
              ));
  end
  expect_reg(other, CNT_PEER_RESET, 1, "CNT_PEER_RESET");
  expect_reg(reset_side, CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  foreach (stale_names[i]) begin
    expect_reg("a", stale_counters[i], 0, stale_names[i]);
    expect_reg("b", stale_counters[i], 0, stale_names[i]);
  end

  // New session both ways, with no flit resent
  set_stale_m_watch("a", 0);
  set_stale_m_watch("b", 0);
  load_new_session();
  open_session();
  wait_traffic(100000);
  check_session();
  report_loss(test_name);
  read_reg("a", CNT_RESEND, data);
  if (data != 0) fail_test($sformatf("A resent %0d flits", data));
  read_reg("b", CNT_RESEND, data);
  if (data != 0) fail_test($sformatf("B resent %0d flits", data));
  expect_reg("a", CNT_PROTO_ERR, 0, "CNT_PROTO_ERR");
  expect_reg("b", CNT_PROTO_ERR, 0, "CNT_PROTO_ERR");
endtask

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "hold_bypass": test_hold_bypass();
    "hold_drain": test_hold_drain();
    "release_arrive": test_release_arrive();
    "run_on_data": test_run_on_data();
    "bring_up_reset_a": test_bring_up_reset("a");
    "bring_up_reset_b": test_bring_up_reset("b");
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
