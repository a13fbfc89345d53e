// Link state, queue depth and reset quiet time tests

// Training timeout while the PHY of A never finishes training. Short enough that
// B stays below its SILENCE_TIMEOUT of 4096 cycles while A is away.
localparam int CovShortTrain = 1500;

// Time from a training timeout to its count in CNT_RETRAIN, with the polling reads
localparam int CovRetrainMargin = 200;

// ALIGN timeout that keeps a lone instance in ALIGN while software clears TRAIN_EN
localparam int CovLongAlign = 60000;

// Receive quiet time after a block reset
localparam int CovQuiet = 1024;

// One-way delay from A to B in the quiet-time test. A flit that A sent before B's
// reset then arrives after B could have trained and aligned again, and before
// the quiet time ends.
localparam int CovLongDelay = 600;

// Training, alignment on one start-of-stream period and the header pipeline
localparam int CovRealignTime = 256;

// Far request and buffer limits at the default sizes
localparam int CovOutstanding = 64;
localparam int CovWBufBeats = 512;
localparam int CovWStageBeats = 64;
localparam int CovOldWrites = 8;
localparam int MaxMsgBeatsCov = 4;

// Longer than a credit return and the message it releases
localparam int CovCreditLoop = 500;

// Cycles without a new W beat that count as a stalled s_axi W channel
localparam int CovWStall = 200;

// Phases at A's s_axi in the TRAIN_EN fall test
localparam int CovPhaseAlone = 0;
localparam int CovPhaseOld = 1;
localparam int CovPhaseClosed = 2;

// Poll STATUS until LSM_STATE reads state
task automatic cov_wait_state(string side, int state, longint limit, output bit ok);
  logic [31:0] data;
  longint start;
  start = cycle;
  ok = 0;
  while (cycle - start < limit) begin
    read_reg(side, STATUS, data);
    if (status_lsm_state(data) == state) begin
      ok = 1;
      return;
    end
  end
  fail_test($sformatf("%s LSM_STATE never read %0d within %0d cycles", side, state, limit));
endtask

// Poll CNT_RETRAIN until it reads count
task automatic cov_wait_retrains(string side, int count, longint limit, output bit ok);
  logic [31:0] data;
  longint start;
  start = cycle;
  ok = 0;
  do begin
    read_reg(side, CNT_RETRAIN, data);
    if (data >= count) begin
      ok = 1;
      return;
    end
  end while (cycle - start < limit);
  fail_test($sformatf(
            "%s counted %0d retrains in %0d cycles, expected %0d", side, data, limit, count));
endtask

// PHY of A drops phy_train_done and holds training until released
task automatic cov_drop_train_done(output bit ok);
  int earlier;
  earlier = train_rise_a;
  u_ab.train_hold = 1;
  $display("%0d: PHY of A drops phy_train_done", cycle);
  wait_train_rise("a", earlier, 400, ok);
endtask

// Take exactly one R beat at A's s_axi
task automatic cov_take_one_r();
  longint beats;
  beats = u_a_mgr.r_beats;
  u_a_mgr.rready_pct = 100;
  wait (a_s_rready === 1'b1);
  u_a_mgr.rready_pct = 0;
  repeat (2) @(posedge clk);
  if (u_a_mgr.r_beats != beats + 1) begin
    fail_test($sformatf("A s_axi took %0d R beats instead of one", u_a_mgr.r_beats - beats));
  end
endtask

// phy_train_done falls at A in mid-traffic and stays low past one training timeout
task automatic test_train_done_drop();
  longint dropped;
  longint counted;
  bit ok;
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  slow_memories();
  zero_slverr_watch = 1;
  link_up_both();
  write_reg("a", TRAIN_TIMEOUT, CovShortTrain);
  train_rise_a = 0;
  train_rise_b = 0;
  start_traffic();
  wait (u_a_mgr.r_beats > 400 && u_b_mgr.r_beats > 400);
  if (u_a_mgr.all_done() || u_b_mgr.all_done()) fail_test("traffic over before the drop");
  report_progress();

  // Drop train_done; the fall counts one retrain
  dropped = cycle;
  cov_drop_train_done(ok);
  cov_wait_retrains("a", 1, 400, ok);
  $display("%0d: A asked for training and counted its first retrain", cycle);

  // The PHY never finishes, so TRAIN times out once and counts again
  cov_wait_retrains("a", 2, CovShortTrain + CovRetrainMargin, ok);
  counted = cycle;
  $display("%0d: A counted the training timeout %0d cycles after the drop", cycle,
           counted - dropped);
  if (counted - dropped < CovShortTrain) begin
    fail_test($sformatf(
              "training timed out %0d cycles after the drop, TRAIN_TIMEOUT %0d",
              counted - dropped,
              CovShortTrain
              ));
  end
  expect_state("a", LSM_TRAIN, "after the training timeout");

  // Let the PHY finish training
  u_ab.train_hold = 0;
  $display("%0d: PHY of A trains again", cycle);
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);
  report_progress();

  // Everything completes exactly once
  wait_traffic(300000);
  check_session();
  report_loss(test_name);
  $display("%0d: training requests after LINK_UP: A %0d, B %0d", cycle, train_rise_a, train_rise_b);
  if (train_rise_b != 0) fail_test("B asked for training");
  expect_reg("a", CNT_RETRAIN, 2, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("a", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  expect_reg("b", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  expect_reg("a", STATUS, StatusRunning, "STATUS");
  expect_reg("b", STATUS, StatusRunning, "STATUS");
endtask

// TRAIN_EN cleared while A aligns, first alone before any LINK_UP, then in a
// retrain with A's reads and writes outstanding
task automatic test_align_train_en_fall();
  bit ok;
  reset_both();
  load_case();
  slow_memories();
  zero_slverr_watch   = 1;
  u_a_mgr.phase_limit = CovPhaseAlone;
  u_b_mgr.phase_limit = CovPhaseAlone;

  // A alone; its requests complete at once
  write_reg("a", ALIGN_TIMEOUT, CovLongAlign);
  u_a_apb.apb_write(CTRL, TRAIN_EN);
  $display("%0d: TRAIN_EN set on A alone", cycle);
  start_traffic();
  wait_phase("a", CovPhaseAlone, 400, "requests before LINK_UP");
  cov_wait_state("a", LSM_ALIGN, 5000, ok);
  if (!ok) return;

  // Clear TRAIN_EN in ALIGN; nothing is counted before the first LINK_UP
  u_a_apb.apb_write(CTRL, 32'h0);
  $display("%0d: TRAIN_EN cleared on A in ALIGN", cycle);
  repeat (10) @(posedge clk);
  expect_reg("a", STATUS, 32'h0, "STATUS after the TRAIN_EN clear in ALIGN");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL after the TRAIN_EN clear in ALIGN");
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN after the TRAIN_EN clear in ALIGN");
  expect_reg("a", ERR_CNT, 0, "ERR_CNT after the TRAIN_EN clear in ALIGN");
  write_reg("a", ALIGN_TIMEOUT, ALIGN_TIMEOUT_RESET);

  // Both up with A's reads and writes outstanding
  relink_both(60000);
  u_a_mgr.phase_limit = CovPhaseOld;
  train_rise_a = 0;
  wait_busy("a", 20000);
  report_outstanding("a");

  // B's flits stop reaching A, and A's PHY drops train_done
  u_a_mgr.accept_slverr = 1;
  u_ba.drop_next = 32'h7FFF_FFFF;
  cov_drop_train_done(ok);
  u_ab.train_hold = 0;
  cov_wait_state("a", LSM_ALIGN, 2000, ok);
  if (!ok) return;
  expect_reg("a", CNT_RETRAIN, 1, "CNT_RETRAIN after the train_done drop");

  // Clear TRAIN_EN in ALIGN; A's old session completes with SLVERR
  u_a_apb.apb_write(CTRL, 32'h0);
  strict_a = cycle + longint'(ClearMargin);
  $display("%0d: TRAIN_EN cleared on A in ALIGN during the retrain", cycle);
  wait_phase("a", CovPhaseOld, 20000, "old session");
  $display("%0d: A completed %0d reads and %0d writes with SLVERR", cycle, u_a_mgr.slverr_reads,
           u_a_mgr.slverr_writes);
  if (u_a_mgr.slverr_reads == 0) fail_test("no read of A completed with SLVERR");
  if (u_a_mgr.slverr_writes == 0) fail_test("no write of A completed with SLVERR");
  expect_state("a", LSM_DISABLED, "after the TRAIN_EN clear in ALIGN");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the TRAIN_EN clear in ALIGN");
  expect_reg("a", CNT_RETRAIN, 1, "CNT_RETRAIN after the TRAIN_EN clear in ALIGN");

  // Requests while DISABLED complete at once
  u_a_mgr.phase_limit = CovPhaseClosed;
  wait_phase("a", CovPhaseClosed, 400, "requests while DISABLED");

  // Clear B too, repair the channel and run a new session
  u_b_apb.apb_write(CTRL, 32'h0);
  u_ba.drop_next = 0;
  repeat (10) @(posedge clk);
  expect_state("b", LSM_DISABLED, "after the TRAIN_EN clear");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the TRAIN_EN clear");
  load_new_session();
  u_a_mgr.accept_slverr = 0;
  relink_both(60000);
  open_session();
  wait_traffic(200000);
  check_session();
endtask

// Peak credit use at each packer and peak depth of each receive buffer, read from
// the bound checkers for the log, in channel order R, W, AW, AR, B. The cover
// points count them.
int cov_peak_use  [2][5];
int cov_peak_depth[2][5];

always @(posedge clk) begin
  int depth[2][5];
  depth[0] = '{
      int'(u_a.u_unpack.u_sva.r_count),
      int'(u_a.u_unpack.u_sva.w_count),
      int'(u_a.u_unpack.u_sva.aw_count),
      int'(u_a.u_unpack.u_sva.ar_count),
      int'(u_a.u_unpack.u_sva.b_count)
  };
  depth[1] = '{
      int'(u_b.u_unpack.u_sva.r_count),
      int'(u_b.u_unpack.u_sva.w_count),
      int'(u_b.u_unpack.u_sva.aw_count),
      int'(u_b.u_unpack.u_sva.ar_count),
      int'(u_b.u_unpack.u_sva.b_count)
  };
  if (rst_n_a && rst_n_b) begin
    for (int ch = 0; ch < 5; ch++) begin
      if (int'(u_a.u_pack.u_pack_cov.in_use[ch]) > cov_peak_use[0][ch]) begin
        cov_peak_use[0][ch] = int'(u_a.u_pack.u_pack_cov.in_use[ch]);
      end
      if (int'(u_b.u_pack.u_pack_cov.in_use[ch]) > cov_peak_use[1][ch]) begin
        cov_peak_use[1][ch] = int'(u_b.u_pack.u_pack_cov.in_use[ch]);
      end
      for (int side = 0; side < 2; side++) begin
        if (depth[side][ch] > cov_peak_depth[side][ch]) cov_peak_depth[side][ch] = depth[side][ch];
      end
    end
  end
end

function automatic void cov_report_peaks();
  for (int side = 0; side < 2; side++) begin
    $display("%0d: %s peak credit use R %0d W %0d AW %0d AR %0d B %0d", cycle, side ? "B" : "A",
             cov_peak_use[side][0], cov_peak_use[side][1], cov_peak_use[side][2],
             cov_peak_use[side][3], cov_peak_use[side][4]);
    $display("%0d: %s peak receive depth R %0d W %0d AW %0d AR %0d B %0d", cycle, side ? "B" : "A",
             cov_peak_depth[side][0], cov_peak_depth[side][1], cov_peak_depth[side][2],
             cov_peak_depth[side][3], cov_peak_depth[side][4]);
  end
endfunction

// Far queues and buffers filled behind a far manager that waits for writes of
// the old session, and R and B held at the near s_axi
task automatic test_queue_full();
  longint start;
  longint last_beats;
  longint still;
  longint old_w_beats;
  longint new_w_beats;
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  u_b_mem.b_gap_pct = 100;
  u_a_mgr.phase_limit = 0;
  link_up_both();
  start_traffic();

  // Old writes done at B's memory, their responses held there
  start = cycle;
  while (u_b_mem.b_list.size() < CovOldWrites) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail_test($sformatf(
                "B's memory finished %0d of %0d old writes", u_b_mem.b_list.size(), CovOldWrites));
      return;
    end
  end
  $display("%0d: %0d old writes wait for B responses at B's memory", cycle, u_b_mem.b_list.size());

  // TRAIN_EN fall and rise on A; B sees A's FRESH header as a peer reset
  u_a_mgr.accept_slverr = 1;
  u_a_apb.apb_write(CTRL, 32'h0);
  u_a_apb.apb_write(CTRL, TRAIN_EN);
  $display("%0d: TRAIN_EN cleared and set again on A", cycle);
  wait_phase("a", 0, 2000, "old session");
  if (u_a_mgr.slverr_writes != CovOldWrites) begin
    fail_test($sformatf(
              "%0d of %0d old writes completed with SLVERR", u_a_mgr.slverr_writes, CovOldWrites));
  end
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
  expect_reg("b", CNT_PEER_RESET, 1, "CNT_PEER_RESET");

  // New requests with W beats, R and B held back at A
  load_new_session();
  u_a_mgr.accept_slverr = 0;
  u_a_mgr.w_gap_pct = 100;
  u_a_mgr.rready_pct = 0;
  u_a_mgr.bready_pct = 0;
  u_a_mgr.phase_limit = AnyPhase;
  new_w_beats = u_a_mgr.w_beats;
  start = cycle;
  while (outstanding_writes(
      "a"
  ) < CovOutstanding || reads_outstanding(
      "a"
  ) < CovOutstanding) begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      fail_test($sformatf(
                "A has %0d writes and %0d reads outstanding",
                outstanding_writes(
                    "a"
                ),
                reads_outstanding(
                    "a"
                )
                ));
      return;
    end
  end
  repeat (400) @(posedge clk);
  $display("%0d: A has %0d writes and %0d reads outstanding; B m_axi issued %0d AW and %0d AR",
           cycle, outstanding_writes("a"), reads_outstanding("a"), u_b_mem.aw_count,
           u_b_mem.ar_count);
  if (outstanding_writes("a") != CovOutstanding || reads_outstanding("a") != CovOutstanding) begin
    fail_test("A s_axi did not stop at 64 outstanding reads and writes");
  end

  // B's manager issues nothing new while the old writes are open
  if (u_b_mem.aw_count != CovOldWrites || u_b_mem.ar_count != 0 || b_m_awvalid || b_m_arvalid) begin
    fail_test("B m_axi issued a new request before the old writes completed");
  end

  // W beats until the W credits and A's W staging run out
  old_w_beats = u_b_mem.w_count;
  u_a_mgr.w_gap_pct = 0;
  last_beats = u_a_mgr.w_beats;
  still = 0;
  start = cycle;
  while (still < CovWStall) begin
    @(posedge clk);
    still = (u_a_mgr.w_beats == last_beats) ? still + 1 : 0;
    last_beats = u_a_mgr.w_beats;
    if (cycle - start > 10000) begin
      fail_test("A s_axi W never stalled");
      return;
    end
  end
  $display("%0d: A s_axi W stalled after %0d beats", cycle, u_a_mgr.w_beats - new_w_beats);
  if (u_a_mgr.w_beats - new_w_beats < CovWBufBeats + CovWStageBeats) begin
    fail_test($sformatf(
              "A s_axi W stalled after %0d beats, below the W buffer and staging %0d",
              u_a_mgr.w_beats - new_w_beats,
              CovWBufBeats + CovWStageBeats
              ));
  end
  if (u_b_mem.w_count != old_w_beats || b_m_wvalid) begin
    fail_test("B m_axi presented W beats of a new write");
  end

  // Release the old responses, and hold the new ones at B's memory
  u_b_mem.b_gap_pct = 0;
  start = cycle;
  while (u_b_mem.b_list.size() != 0) begin
    @(posedge clk);
    if (cycle - start > 2000) begin
      fail_test("B m_axi never took the old responses");
      return;
    end
  end
  u_b_mem.b_gap_pct = 100;
  $display("%0d: old responses taken at B m_axi", cycle);

  // R fills A's R buffer until B's R staging stalls behind R credits at zero
  start = cycle;
  while (b_m_r_stall < StallCycles) begin
    @(posedge clk);
    if (cycle - start > 10000) begin
      fail_test("B m_axi R never stalled behind A's R buffer");
      return;
    end
  end
  $display("%0d: B m_axi R held by full staging", cycle);

  // A message goes only with credit for all its beats, so the R credits can stop
  // up to three beats short of zero. Single beats taken one round trip apart let
  // B send its next message exactly into the last credit.
  for (int step = 0; step < MaxMsgBeatsCov; step++) begin
    repeat (CovCreditLoop) @(posedge clk);
    $display("%0d: taking one R beat at A s_axi, R credit use at B %0d", cycle,
             u_b.u_pack.u_pack_cov.in_use[0]);
    cov_take_one_r();
  end
  repeat (CovCreditLoop) @(posedge clk);
  u_a_mgr.rready_pct = 100;

  // Every outstanding write done at B's memory, then all responses at once
  start = cycle;
  while (u_b_mem.b_list.size() < CovOutstanding) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail_test($sformatf(
                "B's memory finished %0d of %0d writes", u_b_mem.b_list.size(), CovOutstanding));
      return;
    end
  end
  $display("%0d: %0d new writes wait for B responses at B's memory", cycle, u_b_mem.b_list.size());
  u_b_mem.b_gap_pct = 0;
  start = cycle;
  while (u_b_mem.b_list.size() != 0) begin
    @(posedge clk);
    if (cycle - start > 2000) begin
      fail_test("B m_axi never took the new responses");
      return;
    end
  end
  $display("%0d: B m_axi took %0d B responses in %0d cycles", cycle, CovOutstanding, cycle - start);
  repeat (600) @(posedge clk);
  u_a_mgr.bready_pct = 100;

  // Everything completes exactly once
  wait_traffic(100000);
  check_session();
  report_loss(test_name);
  cov_report_peaks();
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
endtask

// Poll STATUS until LINK_UP and fail if the handshake leaves FRESH inside the quiet time
task automatic cov_watch_quiet(string side, longint released, longint limit);
  logic [31:0] data;
  longint left_fresh;
  left_fresh = -1;
  while (cycle - released < limit) begin
    read_reg(side, STATUS, data);
    if (left_fresh < 0 && status_hs_state(data) != HS_FRESH) left_fresh = cycle;
    if ((data & LINK_UP) != 0) break;
  end
  $display("%0d: %s handshake left FRESH %0d cycles after its reset", cycle, side,
           left_fresh - released);
  if ((data & LINK_UP) == 0) fail_test($sformatf("%s never reached LINK_UP after its reset", side));
  if (left_fresh >= 0 && left_fresh - released < CovQuiet) begin
    fail_test($sformatf(
              "%s handshake left FRESH %0d cycles after its reset, quiet time %0d",
              side,
              left_fresh - released,
              CovQuiet
              ));
  end
endtask

// B is reset while A has sent DATA 0 and B is in SYNC, as in the review case
task automatic test_reset_quiet();
  logic [31:0] data;
  logic [31:0] status_a;
  logic [31:0] status_b;
  longint left_a;
  longint left_b;
  longint released;
  longint sent;
  longint arrival;
  int flits;
  bit ok;
  u_ab.delay = CovLongDelay;
  load_case();
  zero_slverr_watch     = 1;
  stale_watch           = 1;
  u_a_mgr.phase_limit   = 0;
  u_b_mgr.phase_limit   = 0;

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
  $display("%0d: both reset at %0d and enabled", cycle, released);

  // A reaches RUN first, because its flits take longer to reach B
  left_a = -1;
  left_b = -1;
  do begin
    read_reg("a", STATUS, status_a);
    if (left_a < 0 && status_hs_state(status_a) != HS_FRESH) left_a = cycle;
    read_reg("b", STATUS, status_b);
    if (left_b < 0 && status_hs_state(status_b) != HS_FRESH) left_b = cycle;
  end while ((status_a & LINK_UP) == 0 && cycle - released < 20000);
  $display("%0d: handshake left FRESH %0d cycles after the reset at A and %0d at B", cycle,
           left_a - released, left_b - released);
  if ((status_a & LINK_UP) == 0) fail_test("A never reached LINK_UP");
  if (left_a >= 0 && left_a - released < CovQuiet) fail_test("A left FRESH inside the quiet time");
  if (left_b >= 0 && left_b - released < CovQuiet) fail_test("B left FRESH inside the quiet time");

  // A sends DATA 0 with a read while B is still in SYNC
  flits = u_ab.data_flits;
  start_traffic();
  while (u_ab.data_flits == flits) begin
    @(posedge clk);
    if (cycle - released > 20000) begin
      fail_test("A never sent DATA 0");
      return;
    end
  end
  sent = cycle;
  read_reg("b", STATUS, data);
  $display("%0d: A sent DATA 0 at %0d; B STATUS %0h", cycle, sent, data);
  if (status_hs_state(data) != HS_SYNC) begin
    fail_test($sformatf("B not in SYNC when A sent DATA 0 (STATUS %0h)", data));
    return;
  end

  // Reset B before DATA 0 arrives, and enable it in the first cycle
  u_a_mgr.accept_slverr = 1;
  rst_n_b <= 1'b0;
  repeat (8) @(posedge clk);
  rst_n_b <= 1'b1;
  released = cycle;
  u_b_apb.apb_write(CTRL, TRAIN_EN);
  arrival = sent + longint'(CovLongDelay);
  $display("%0d: B reset released at %0d; A's DATA 0 reaches B %0d cycles later", cycle, released,
           arrival - released);
  if (arrival - released < CovRealignTime || arrival - released >= CovQuiet) begin
    fail_test("DATA 0 does not arrive after B could align and inside the quiet time");
  end

  // A sees B's FRESH header as a peer reset, and its read ends in SLVERR
  cov_watch_quiet("b", released, 20000);
  wait_status("a", LINK_UP, 20000, ok);
  wait_phase("a", 0, 20000, "read of the old session");
  if (u_a_mgr.slverr_reads != 1) fail_test("the read in DATA 0 did not complete with SLVERR");
  expect_reg("a", CNT_PEER_RESET, 1, "CNT_PEER_RESET");
  expect_reg("b", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  $display("%0d: B m_axi presented nothing of the old session", cycle);

  // New session both ways
  stale_watch = 0;
  load_new_session();
  open_session();
  wait_traffic(100000);
  check_session();
endtask

// The PHY of A never finishes training after a drop of phy_train_done, so A fails from TRAIN
task automatic test_train_fail();
  logic [31:0] data;
  longint start;
  int last_state;
  bit ok;
  bit failed;
  reset_both();
  link_up_both();
  write_reg("a", TRAIN_TIMEOUT, CovShortTrain);
  train_rise_a = 0;
  cov_drop_train_done(ok);

  // A stays in TRAIN through every timeout until the retrain limit fails it
  start = cycle;
  failed = 0;
  last_state = -1;
  while (!failed && cycle - start < 5 * (CovShortTrain + CovRetrainMargin)) begin
    read_reg("a", STATUS, data);
    if ((data & STATUS_FAILED_MASK) != 0) begin
      failed = 1;
    end else begin
      if (status_lsm_state(data) != LSM_TRAIN && last_state == LSM_TRAIN) begin
        fail_test($sformatf("A left TRAIN for state %0d before it failed", status_lsm_state(data)));
      end
      last_state = status_lsm_state(data);
    end
  end
  if (!failed) fail_test("A never reached FAILED with its PHY held in training");
  if (last_state != LSM_TRAIN) fail_test($sformatf("A failed from state %0d", last_state));
  $display("%0d: A failed from TRAIN %0d cycles after the drop", cycle, cycle - start);

  // The drop and each of the three training timeouts count a retrain, and the last one fails
  expect_reg("a", CNT_RETRAIN, 4, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");

  // Software clears TRAIN_EN on both sides and trains again
  u_a_apb.apb_write(CTRL, 32'h0);
  u_b_apb.apb_write(CTRL, 32'h0);
  u_ab.train_hold = 0;
  repeat (16) @(posedge clk);
  relink_both(40000);
  u_ab.report();
  u_ba.report();
endtask

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "train_done_drop": test_train_done_drop();
    "train_fail": test_train_fail();
    "align_train_en_fall": test_align_train_en_fall();
    "queue_full": test_queue_full();
    "reset_quiet": test_reset_quiet();
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
