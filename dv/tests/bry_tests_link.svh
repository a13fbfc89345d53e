// Link failure, retraining and reset tests

localparam int AnyPhase = 32'h7FFF_FFFF;

// The TRAIN_EN register falls one cycle after its write and the link layer
// clears in the next. Two more cycles cover the R and B output registers, so
// a response first presented later than this belongs to the clear.
localparam int ClearMargin = 4;

// A part-delivered read with this many beats left outlasts the clear margin
localparam int LongRemainder = 8;

// Fresh presentations at s_axi that must be SLVERR once a clear has passed
longint strict_a = 0;
longint strict_b = 0;
logic   a_r_held = 1'b0;
logic   a_b_held = 1'b0;
logic   b_r_held = 1'b0;
logic   b_b_held = 1'b0;

always @(posedge clk) begin
  if (strict_a != 0 && cycle >= strict_a) begin
    if (a_s_rvalid && !a_r_held && a_s_rresp !== SLVERR) begin
      fail_test($sformatf(
                "A s_axi presented R ID %0h resp %0d last %0b data %s after the clear",
                a_s_rid,
                a_s_rresp,
                a_s_rlast,
                hex_head(
                    a_s_rdata
                )
                ));
    end
    if (a_s_bvalid && !a_b_held && a_s_bresp !== SLVERR) begin
      fail_test($sformatf("A s_axi presented B ID %0h resp %0d after the clear", a_s_bid, a_s_bresp
                ));
    end
  end
  if (strict_b != 0 && cycle >= strict_b) begin
    if (b_s_rvalid && !b_r_held && b_s_rresp !== SLVERR) begin
      fail_test($sformatf(
                "B s_axi presented R ID %0h resp %0d last %0b data %s after the clear",
                b_s_rid,
                b_s_rresp,
                b_s_rlast,
                hex_head(
                    b_s_rdata
                )
                ));
    end
    if (b_s_bvalid && !b_b_held && b_s_bresp !== SLVERR) begin
      fail_test($sformatf("B s_axi presented B ID %0h resp %0d after the clear", b_s_bid, b_s_bresp
                ));
    end
  end
  a_r_held <= rst_n_a && a_s_rvalid && !a_s_rready;
  a_b_held <= rst_n_a && a_s_bvalid && !a_s_bready;
  b_r_held <= rst_n_b && b_s_rvalid && !b_s_rready;
  b_b_held <= rst_n_b && b_s_bvalid && !b_s_bready;
end

// R and B handshakes at A's s_axi, printed while tracing
longint trace_until = 0;

always @(posedge clk) begin
  if (cycle < trace_until && a_s_rvalid && a_s_rready) begin
    $display("%0d: A s_axi R ID %0h resp %0d last %0b data %s", cycle, a_s_rid, a_s_rresp,
             a_s_rlast, hex_head(a_s_rdata));
  end
  if (cycle < trace_until && a_s_bvalid && a_s_bready) begin
    $display("%0d: A s_axi B ID %0h resp %0d", cycle, a_s_bid, a_s_bresp);
  end
end

// Training requests seen on each side
int   train_rise_a = 0;
int   train_rise_b = 0;
logic a_train_q = 1'b0;
logic b_train_q = 1'b0;

always @(posedge clk) begin
  a_train_q <= a_phy_train_req;
  b_train_q <= b_phy_train_req;
  if (a_phy_train_req === 1'b1 && a_train_q !== 1'b1) train_rise_a++;
  if (b_phy_train_req === 1'b1 && b_train_q !== 1'b1) train_rise_b++;
end

// Requests at B's m_axi while nothing may be sent to it
bit stale_watch = 0;
int stale_seen = 0;

always @(posedge clk) begin
  if (stale_watch && rst_n_b && (b_m_arvalid || b_m_awvalid || b_m_wvalid)) begin
    stale_seen++;
    if (stale_seen == 1) begin
      fail_test($sformatf(
                "B m_axi presented AR %0b AW %0b W %0b from the old session",
                b_m_arvalid,
                b_m_awvalid,
                b_m_wvalid
                ));
    end
  end
end

// First request cycles after a reset
longint first_ar_a = -1;
longint first_aw_a = -1;
longint first_ar_b = -1;
longint first_aw_b = -1;

always @(posedge clk) begin
  if (first_ar_a < 0 && rst_n_a && a_s_arvalid) first_ar_a = cycle;
  if (first_aw_a < 0 && rst_n_a && a_s_awvalid) first_aw_a = cycle;
  if (first_ar_b < 0 && rst_n_b && b_s_arvalid) first_ar_b = cycle;
  if (first_aw_b < 0 && rst_n_b && b_s_awvalid) first_aw_b = cycle;
end

function automatic int open_in_phase(string side, int phase);
  if (side == "a") return u_a_mgr.phase_open.exists(phase) ? u_a_mgr.phase_open[phase] : 0;
  return u_b_mgr.phase_open.exists(phase) ? u_b_mgr.phase_open[phase] : 0;
endfunction

// Wait until every request of one phase has completed
task automatic wait_phase(string side, int phase, longint limit, string what);
  longint start;
  start = cycle;
  while (open_in_phase(
      side, phase
  ) != 0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      report_progress();
      fail_test($sformatf(
                "%s: %s has %0d requests open after %0d cycles",
                side,
                what,
                open_in_phase(
                    side, phase
                ),
                limit
                ));
      return;
    end
  end
  $display("%0d: %s %s complete after %0d cycles", cycle, side, what, cycle - start);
endtask

task automatic read_reg(string side, logic [11:0] addr, output logic [31:0] data);
  if (side == "a") u_a_apb.apb_read(addr, data);
  else u_b_apb.apb_read(addr, data);
endtask

task automatic write_reg(string side, logic [11:0] addr, logic [31:0] data);
  if (side == "a") u_a_apb.apb_write(addr, data);
  else u_b_apb.apb_write(addr, data);
endtask

// Poll STATUS until every bit of mask is set; FAILED ends the poll when it is not wanted
task automatic wait_status(string side, logic [31:0] mask, longint limit, output bit ok);
  logic [31:0] data;
  longint start;
  start = cycle;
  ok = 0;
  while (cycle - start < limit) begin
    read_reg(side, STATUS, data);
    if ((data & mask) == mask) begin
      ok = 1;
      return;
    end
    if ((mask & STATUS_FAILED_MASK) == 0 && (data & STATUS_FAILED_MASK) != 0) begin
      fail_test($sformatf("%s reached FAILED (STATUS %0h)", side, data));
      return;
    end
  end
  fail_test($sformatf("%s STATUS never showed %0h within %0d cycles", side, mask, limit));
endtask

task automatic expect_state(string side, int state, string what);
  logic [31:0] data;
  read_reg(side, STATUS, data);
  if (status_lsm_state(data) != state) begin
    fail_test($sformatf("%s %s: LSM_STATE %0d, expected %0d (STATUS %0h)", side, what,
                        status_lsm_state(data), state, data));
  end
endtask

// Bring both links up from whatever state they are in, by TRAIN_EN rise alone
task automatic relink_both(longint limit);
  bit ok_a;
  bit ok_b;
  fork
    begin
      u_a_apb.apb_write(CTRL, TRAIN_EN);
      wait_status("a", LINK_UP, limit, ok_a);
    end
    begin
      u_b_apb.apb_write(CTRL, TRAIN_EN);
      wait_status("b", LINK_UP, limit, ok_b);
    end
  join
  if (ok_a && ok_b) $display("%0d: link up on both instances", cycle);
endtask

// Reads that have delivered some beats and have at least min_left still to come
function automatic int partial_reads(string side, int min_left);
  int count;
  int tag;
  count = 0;
  for (int id = 0; id < 256; id++) begin
    if (side == "a" && u_a_mgr.pending_reads[id].size() != 0) begin
      tag = u_a_mgr.pending_reads[id][0];
      if (u_a_mgr.beat_count.exists(
              tag
          ) && u_a_mgr.beat_count[tag] != 0 &&
              u_a_mgr.exp_beats[tag] - u_a_mgr.beat_count[tag] >= min_left) begin
        count++;
      end
    end
    if (side == "b" && u_b_mgr.pending_reads[id].size() != 0) begin
      tag = u_b_mgr.pending_reads[id][0];
      if (u_b_mgr.beat_count.exists(
              tag
          ) && u_b_mgr.beat_count[tag] != 0 &&
              u_b_mgr.exp_beats[tag] - u_b_mgr.beat_count[tag] >= min_left) begin
        count++;
      end
    end
  end
  return count;
endfunction

function automatic void partial_tags_a(ref int tags[$], input int min_left);
  int tag;
  tags.delete();
  for (int id = 0; id < 256; id++) begin
    if (u_a_mgr.pending_reads[id].size() != 0) begin
      tag = u_a_mgr.pending_reads[id][0];
      if (u_a_mgr.beat_count.exists(
              tag
          ) && u_a_mgr.beat_count[tag] != 0 &&
              u_a_mgr.exp_beats[tag] - u_a_mgr.beat_count[tag] >= min_left) begin
        tags.push_back(tag);
      end
    end
  end
endfunction

function automatic bit busy(string side);
  if (side == "a") begin
    return u_a_mgr.reads_issued - u_a_mgr.reads_done >= 4 &&
        u_a_mgr.writes_issued - u_a_mgr.writes_done >= 2 && partial_reads("a", LongRemainder) != 0;
  end
  return u_b_mgr.reads_issued - u_b_mgr.reads_done >= 4 &&
      u_b_mgr.writes_issued - u_b_mgr.writes_done >= 2 && partial_reads(
      "b", LongRemainder
  ) != 0;
endfunction

// Wait for reads and writes outstanding with a read part-delivered
task automatic wait_busy(string side, longint limit);
  longint start;
  start = cycle;
  while (!busy(
      side
  )) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail_test($sformatf("%s never had reads and writes outstanding", side));
      return;
    end
  end
endtask

function automatic void report_outstanding(string side);
  if (side == "a") begin
    $display("%0d: a outstanding: reads %0d (%0d part-delivered), writes %0d", cycle,
             u_a_mgr.reads_issued - u_a_mgr.reads_done, partial_reads("a", 1),
             u_a_mgr.writes_issued - u_a_mgr.writes_done);
  end else begin
    $display("%0d: b outstanding: reads %0d (%0d part-delivered), writes %0d", cycle,
             u_b_mgr.reads_issued - u_b_mgr.reads_done, partial_reads("b", 1),
             u_b_mgr.writes_issued - u_b_mgr.writes_done);
  end
endfunction

// Far requests and memory image of the new session only
task automatic load_new_session();
  u_a_mem.clear_expect();
  u_b_mem.clear_expect();
  u_a_mem.load_expect({case_dir, "/far_a_new.txt"});
  u_b_mem.load_expect({case_dir, "/far_b_new.txt"});
  u_a_mem.load_w_expect({case_dir, "/farw_a_new.txt"});
  u_b_mem.load_w_expect({case_dir, "/farw_b_new.txt"});
endtask

task automatic check_session();
  u_a_mgr.check_done();
  u_b_mgr.check_done();
  repeat (50) @(posedge clk);
  u_a_mem.check_done();
  u_b_mem.check_done();
  check_images();
  $display("%0d: A unexpected %0d mismatched %0d, B unexpected %0d mismatched %0d", cycle,
           u_a_mgr.unexpected, u_a_mgr.mismatched, u_b_mgr.unexpected, u_b_mgr.mismatched);
  u_ab.report();
  u_ba.report();
endtask

function automatic void open_session();
  strict_a = 0;
  strict_b = 0;
  u_a_mgr.accept_slverr = 0;
  u_b_mgr.accept_slverr = 0;
  u_a_mgr.rready_pct = 100;
  u_b_mgr.rready_pct = 100;
  u_a_mgr.bready_pct = 100;
  u_b_mgr.bready_pct = 100;
  u_a_mgr.phase_limit = AnyPhase;
  u_b_mgr.phase_limit = AnyPhase;
endfunction

function automatic void slow_memories();
  u_a_mem.latency_min = 20;
  u_a_mem.latency_max = 60;
  u_b_mem.latency_min = 20;
  u_b_mem.latency_max = 60;
endfunction

// TRAIN_EN cleared on A with reads and writes outstanding
task automatic test_train_en_fall();
  logic [31:0] data;
  bit ok;
  int partial[$];
  int split;
  reset_both();
  load_case();
  slow_memories();
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  u_a_mgr.rready_pct = 40;
  link_up_both();
  start_traffic();

  // Clear TRAIN_EN on A, from which on SLVERR completions are accepted
  wait_busy("a", 20000);
  report_outstanding("a");
  u_a_mgr.accept_slverr = 1;
  u_a_apb.apb_write(CTRL, 32'h0);
  strict_a = cycle + longint'(ClearMargin);
  partial_tags_a(partial, ClearMargin + 2);
  $display("%0d: TRAIN_EN cleared on A; R presented %0b ID %0h, B presented %0b ID %0h", cycle,
           a_s_rvalid, a_s_rid, a_s_bvalid, a_s_bid);
  trace_until = cycle + 16;
  wait_phase("a", 0, 20000, "old session");
  split = 0;
  foreach (partial[i]) if (u_a_mgr.failed_tag.exists(partial[i])) split++;
  $display("%0d: %0d of %0d part-delivered reads ended in SLVERR beats", cycle, split,
           partial.size());
  if (partial.size() == 0) fail_test("no read was part-delivered with beats left at the clear");
  if (split != partial.size()) fail_test("a part-delivered read ended without SLVERR beats");
  $display("%0d: A completed %0d reads and %0d writes with SLVERR", cycle, u_a_mgr.slverr_reads,
           u_a_mgr.slverr_writes);
  if (u_a_mgr.slverr_reads == 0) fail_test("no read of A completed with SLVERR");
  if (u_a_mgr.slverr_writes == 0) fail_test("no write of A completed with SLVERR");
  expect_state("a", LSM_DISABLED, "after the TRAIN_EN fall");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the TRAIN_EN fall");

  // Same-ID requests while A is DISABLED
  u_a_mgr.phase_limit = 1;
  wait_phase("a", 1, 400, "same-ID read and write while DISABLED");

  // B loses its partner and fails
  wait_status("b", STATUS_FAILED_MASK, 80000, ok);
  if (ok) $display("%0d: B reached FAILED", cycle);
  read_reg("b", CNT_RETRAIN, data);
  $display("%0d: B counted %0d retrains", cycle, data);
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after failing alone");
  u_b_apb.apb_write(CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("b", LSM_DISABLED, "after the TRAIN_EN clear in FAILED");

  // Retrain and run new traffic
  load_new_session();
  u_a_mgr.accept_slverr = 0;
  u_a_mgr.rready_pct = 100;
  relink_both(60000);
  open_session();
  wait_traffic(200000);
  check_session();
endtask

// B enabled 20,000 cycles after A
task automatic test_late_partner();
  logic [31:0] data;
  longint enabled;
  int trains;
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  train_rise_a = 0;
  u_a_apb.apb_write(CTRL, TRAIN_EN);
  enabled = cycle;
  $display("%0d: TRAIN_EN set on A alone", cycle);

  // Requests before the first LINK_UP complete at once
  start_traffic();
  wait_phase("a", 0, 400, "requests before LINK_UP");
  read_reg("a", STATUS, data);
  if ((data & (LINK_UP | STATUS_EVER_UP_MASK)) != 0) begin
    fail_test($sformatf("A STATUS %0h: link up without a partner", data));
  end

  // A trains alone
  while (cycle < enabled + 20000) begin
    read_reg("a", STATUS, data);
    if ((data & (LINK_UP | STATUS_FAILED_MASK)) != 0) begin
      fail_test($sformatf("A STATUS %0h while training alone", data));
      break;
    end
    repeat (200) @(posedge clk);
  end
  trains = train_rise_a;
  $display("%0d: A asked for training %0d times alone", cycle, trains);
  if (trains < 2) fail_test("A did not repeat training while alone");

  // Enable B
  u_b_apb.apb_write(CTRL, TRAIN_EN);
  $display("%0d: TRAIN_EN set on B", cycle);
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up on both instances", cycle);
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  read_reg("a", ERR_CNT, data);
  $display("%0d: A ERR_CNT %0d", cycle, data);
  read_reg("b", ERR_CNT, data);
  $display("%0d: B ERR_CNT %0d", cycle, data);

  // Traffic once the link is up
  u_a_mgr.phase_limit = AnyPhase;
  u_b_mgr.phase_limit = AnyPhase;
  wait_traffic(200000);
  check_session();
  read_reg("a", STATUS, data);
  if ((data & STATUS_FAILED_MASK) != 0) fail_test("A FAILED at the end");
  read_reg("b", STATUS, data);
  if ((data & STATUS_FAILED_MASK) != 0) fail_test("B FAILED at the end");
endtask

// Bad flits from A to B only, so that B alone retrains
task automatic test_one_side_retrain();
  logic [31:0] data;
  reset_both();
  load_case();
  slow_memories();
  link_up_both();
  train_rise_a = 0;
  train_rise_b = 0;
  start_traffic();

  // Spoil a run of flits in mid-traffic
  wait (u_a_mgr.r_beats > 400 && u_b_mgr.r_beats > 400);
  if (u_a_mgr.all_done() || u_b_mgr.all_done()) fail_test("traffic over before the errors");
  u_ab.spoil_next = RETRAIN_THRESH_RESET;
  $display("%0d: spoiling %0d consecutive flits from A to B", cycle, RETRAIN_THRESH_RESET);
  wait_traffic(300000);
  check_session();
  check_flit_counters(0, 1);

  // Only B retrained, once, and nobody failed
  $display("%0d: training requests after LINK_UP: A %0d, B %0d", cycle, train_rise_a, train_rise_b);
  if (train_rise_a != 0) fail_test("A asked for training");
  if (train_rise_b != 1) fail_test($sformatf("B asked for training %0d times", train_rise_b));
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 1, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("a", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  expect_reg("b", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  read_reg("b", CNT_BAD_FLIT, data);
  $display("%0d: B counted %0d bad flits", cycle, data);
  if (data < RETRAIN_THRESH_RESET) fail_test($sformatf("B counted %0d bad flits", data));
  read_reg("a", STATUS, data);
  if ((data & LINK_UP) == 0) fail_test($sformatf("A STATUS %0h: not LINK_UP", data));
  read_reg("b", STATUS, data);
  if ((data & LINK_UP) == 0) fail_test($sformatf("B STATUS %0h: not LINK_UP", data));
endtask

// Retrain limit exceeded on a dead channel
task automatic test_link_fail();
  logic [31:0] data;
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  slow_memories();
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  u_a_mgr.rready_pct = 50;
  u_b_mgr.rready_pct = 50;
  link_up_both();
  start_traffic();

  // Kill the channel both ways
  wait_busy("a", 20000);
  wait_busy("b", 20000);
  report_outstanding("a");
  report_outstanding("b");
  u_a_mgr.accept_slverr = 1;
  u_b_mgr.accept_slverr = 1;
  u_ab.spoil_next = 32'h7FFF_FFFF;
  u_ba.spoil_next = 32'h7FFF_FFFF;
  $display("%0d: channel dead both ways", cycle);
  fork
    begin
      wait_status("a", STATUS_FAILED_MASK, 100000, ok_a);
      strict_a = cycle + 1;
    end
    begin
      wait_status("b", STATUS_FAILED_MASK, 100000, ok_b);
      strict_b = cycle + 1;
    end
  join
  if (ok_a && ok_b) $display("%0d: both instances FAILED", cycle);

  // Every outstanding transaction completes
  fork
    wait_phase("a", 0, 30000, "old session");
    wait_phase("b", 0, 30000, "old session");
  join
  $display("%0d: SLVERR completions: A reads %0d writes %0d, B reads %0d writes %0d", cycle,
           u_a_mgr.slverr_reads, u_a_mgr.slverr_writes, u_b_mgr.slverr_reads,
           u_b_mgr.slverr_writes);
  if (u_a_mgr.slverr_reads + u_a_mgr.slverr_writes == 0) fail_test("A saw no SLVERR");
  if (u_b_mgr.slverr_reads + u_b_mgr.slverr_writes == 0) fail_test("B saw no SLVERR");

  // New requests get SLVERR at once
  u_a_mgr.phase_limit = 1;
  u_b_mgr.phase_limit = 1;
  fork
    wait_phase("a", 1, 400, "requests while FAILED");
    wait_phase("b", 1, 400, "requests while FAILED");
  join

  // FAILED holds
  repeat (5000) @(posedge clk);
  expect_state("a", LSM_FAILED, "5000 cycles after failing");
  expect_state("b", LSM_FAILED, "5000 cycles after failing");
  expect_reg("a", CNT_RETRAIN, RETRAIN_LIMIT_RESET + 1, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, RETRAIN_LIMIT_RESET + 1, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");

  // Clear TRAIN_EN, then retrain on a clean channel
  u_ab.spoil_next = 0;
  u_ba.spoil_next = 0;
  u_a_apb.apb_write(CTRL, 32'h0);
  u_b_apb.apb_write(CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("a", LSM_DISABLED, "after the TRAIN_EN clear");
  expect_state("b", LSM_DISABLED, "after the TRAIN_EN clear");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the TRAIN_EN clear in FAILED");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the TRAIN_EN clear in FAILED");
  load_new_session();
  u_a_mgr.accept_slverr = 0;
  u_b_mgr.accept_slverr = 0;
  relink_both(60000);
  open_session();
  wait_traffic(200000);
  check_session();
endtask

// READY held low at A's s_axi and B's m_axi while B alone is reset
task automatic test_held_ready_reset();
  longint start;
  logic [7:0] held_rid;
  logic [1023:0] held_rdata;
  logic [1:0] held_rresp;
  logic held_rlast;
  logic [7:0] held_bid;
  logic [1:0] held_bresp;
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  slow_memories();
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  u_a_mgr.max_reads = 40;
  u_a_mgr.max_writes = 20;
  link_up_both();
  start_traffic();
  wait (u_a_mgr.r_beats > 200 && u_a_mgr.writes_done > 4);

  // Hold READY low on both ports
  u_a_mgr.rready_pct = 0;
  u_a_mgr.bready_pct = 0;
  u_b_mem.ar_ready_pct = 0;
  u_b_mem.aw_ready_pct = 0;
  u_b_mem.w_ready_pct = 0;
  start = cycle;
  while (!(a_s_rvalid && a_s_bvalid && b_m_arvalid && b_m_awvalid)) begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      fail_test($sformatf(
                "no transfer held: A R %0b B %0b, B m_axi AR %0b AW %0b",
                a_s_rvalid,
                a_s_bvalid,
                b_m_arvalid,
                b_m_awvalid
                ));
      return;
    end
  end
  $display("%0d: R, B held at A s_axi and AR, AW held at B m_axi", cycle);

  // Stop new requests and let the W beats of issued writes in
  u_a_mgr.max_reads = 0;
  u_a_mgr.max_writes = 0;
  start = cycle;
  while (a_s_arvalid || a_s_awvalid ||
         (u_a_mgr.w_queue.size() != 0 && u_a_mgr.w_queue[0].write_index < u_a_mgr.aw_presented))
  begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      fail_test("A s_axi never took the last requests");
      return;
    end
  end
  report_outstanding("a");
  $display("%0d: dropped %0d requests of the old session that were never presented", cycle,
           u_a_mgr.drop_unpresented(0));
  held_rid   = a_s_rid;
  held_rdata = a_s_rdata;
  held_rresp = a_s_rresp;
  held_rlast = a_s_rlast;
  held_bid   = a_s_bid;
  held_bresp = a_s_bresp;
  $display("%0d: held R ID %0h resp %0d last %0b data %s, B ID %0h resp %0d", cycle, held_rid,
           held_rresp, held_rlast, hex_head(held_rdata), held_bid, held_bresp);

  // Reset B alone, then enable it again
  u_a_mgr.accept_slverr = 1;
  rst_n_b <= 1'b0;
  repeat (10) @(posedge clk);
  rst_n_b <= 1'b1;
  @(posedge clk);
  stale_watch = 1;
  $display("%0d: B reset released", cycle);
  u_b_apb.apb_write(CTRL, TRAIN_EN);
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);
  strict_a = cycle + 1;
  expect_reg("a", CNT_PEER_RESET, 1, "CNT_PEER_RESET");

  // The held transfers are still there, unchanged
  if (!a_s_rvalid || a_s_rid !== held_rid || a_s_rdata !== held_rdata ||
      a_s_rresp !== held_rresp || a_s_rlast !== held_rlast) begin
    fail_test("held R beat at A s_axi dropped or changed across the peer reset");
  end
  if (!a_s_bvalid || a_s_bid !== held_bid || a_s_bresp !== held_bresp) begin
    fail_test("held B response at A s_axi dropped or changed across the peer reset");
  end

  // Release A's READY; the old session drains
  u_a_mgr.rready_pct = 100;
  u_a_mgr.bready_pct = 100;
  $display("%0d: READY released at A s_axi", cycle);
  trace_until = cycle + 12;
  wait_phase("a", 0, 20000, "old session");
  $display("%0d: A completed %0d reads and %0d writes with SLVERR", cycle, u_a_mgr.slverr_reads,
           u_a_mgr.slverr_writes);
  stale_watch = 0;
  $display("%0d: B m_axi presented nothing from the old session", cycle);

  // Same-ID traffic in the new session
  u_b_mem.ar_ready_pct = 100;
  u_b_mem.aw_ready_pct = 100;
  u_b_mem.w_ready_pct  = 100;
  load_new_session();
  u_a_mgr.max_reads  = 1000;
  u_a_mgr.max_writes = 1000;
  open_session();
  wait_traffic(200000);
  check_session();
endtask

// APB write and read starting in the first cycle after a reset
task automatic first_cycle_apb(string side);
  logic [31:0] data;
  logic error;
  int waits;
  reg_access(side, RETRAIN_THRESH, 1, RETRAIN_THRESH_RESET + 1, 4'hF, data, error, waits);
  if (error !== 1'b0 || waits != 0) begin
    fail_test($sformatf("%s first-cycle APB write: PSLVERR %0b, %0d wait states", side, error, waits
              ));
  end
  reg_access(side, RETRAIN_THRESH, 0, '0, 4'hF, data, error, waits);
  if (data !== RETRAIN_THRESH_RESET + 1) begin
    fail_test($sformatf("%s RETRAIN_THRESH after the first-cycle write: %0h", side, data));
  end
  reg_access(side, RETRAIN_THRESH, 1, RETRAIN_THRESH_RESET, 4'hF, data, error, waits);
  expect_state(side, LSM_DISABLED, "after reset");
endtask

// Reset one or both instances; APB setup and AXI VALID come right after
task automatic reset_first_cycle(bit reset_a, bit reset_b, int phase);
  longint released;
  if (reset_a) rst_n_a <= 1'b0;
  if (reset_b) rst_n_b <= 1'b0;
  if (reset_a) u_a_mgr.phase_limit = phase;
  if (reset_b) u_b_mgr.phase_limit = phase;
  repeat (8) @(posedge clk);
  first_ar_a = -1;
  first_aw_a = -1;
  first_ar_b = -1;
  first_aw_b = -1;

  // The APB setup phase is driven on the edge that releases reset
  fork
    begin
      @(posedge clk);
      released = cycle;
      if (reset_a) rst_n_a <= 1'b1;
      if (reset_b) rst_n_b <= 1'b1;
    end
    if (reset_a) first_cycle_apb("a");
    if (reset_b) first_cycle_apb("b");
  join
  $display("%0d: reset of%s%s released at %0d; first AR/AW at +%0d/+%0d on A, +%0d/+%0d on B",
           cycle, reset_a ? " A" : "", reset_b ? " B" : "", released, first_ar_a - released,
           first_aw_a - released, first_ar_b - released, first_aw_b - released);

  // AXI VALID may rise on the first edge after reset is seen high, two edges after release
  if (reset_a && (first_ar_a - released != 2 || first_aw_a - released != 2)) begin
    fail_test("A's first AR and AW were not presented in the first cycle");
  end
  if (reset_b && (first_ar_b - released != 2 || first_aw_b - released != 2)) begin
    fail_test("B's first AR and AW were not presented in the first cycle");
  end
  if (reset_a) wait_phase("a", phase, 400, "first-cycle read and write");
  if (reset_b) wait_phase("b", phase, 400, "first-cycle read and write");
endtask

task automatic test_first_cycle();
  bit ok_a;
  bit ok_b;
  load_case();
  start_traffic();

  // Both instances
  reset_first_cycle(1, 1, 0);
  link_up_both();
  u_a_mgr.phase_limit = 2;
  u_b_mgr.phase_limit = 2;
  wait_phase("a", 2, 40000, "traffic after the reset of both");
  wait_phase("b", 2, 40000, "traffic after the reset of both");

  // A alone
  reset_first_cycle(1, 0, 3);
  u_a_apb.apb_write(CTRL, TRAIN_EN);
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  $display("%0d: link up again after the reset of A", cycle);
  u_a_mgr.phase_limit = 5;
  u_b_mgr.phase_limit = 5;
  wait_phase("a", 5, 40000, "traffic after the reset of A");
  wait_phase("b", 5, 40000, "traffic after the reset of A");

  // B alone
  reset_first_cycle(0, 1, 6);
  u_b_apb.apb_write(CTRL, TRAIN_EN);
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  $display("%0d: link up again after the reset of B", cycle);
  u_a_mgr.phase_limit = AnyPhase;
  u_b_mgr.phase_limit = AnyPhase;
  wait_traffic(100000);
  check_session();
endtask

localparam logic [1:0] HsFresh = 2'd0;
localparam logic [1:0] HsRun = 2'd2;
localparam int SeqSpace = 1024;

// Flits dropped in a row to open a gap that takes a long range resend
localparam int DropRun = 32;

// Flits of the resend that go before the far side starts to spoil
localparam int ResendLead = 16;

// A peer's FRESH header clears the link layer once it has passed alignment,
// the protection pipeline (7 cycles), header delivery (4) and the output
// registers. The alignment latency of bry_lsm is not given at the ports, so
// 32 cycles are allowed in all.
localparam int PeerClearMargin = 32;

// A stalled m_axi R port counts as full staging after this many cycles
localparam int StallCycles = 32;

// Local SLVERR completions carry zero data
bit zero_slverr_watch = 0;

always @(posedge clk) begin
  if (zero_slverr_watch && rst_n_a && a_s_rvalid && a_s_rready && a_s_rresp === SLVERR &&
      a_s_rdata !== '0) begin
    fail_test($sformatf("A s_axi SLVERR beat ID %0h with data %s", a_s_rid, hex_head(a_s_rdata)));
  end
  if (zero_slverr_watch && rst_n_b && b_s_rvalid && b_s_rready && b_s_rresp === SLVERR &&
      b_s_rdata !== '0) begin
    fail_test($sformatf("B s_axi SLVERR beat ID %0h with data %s", b_s_rid, hex_head(b_s_rdata)));
  end
end

// Cycles in a row with R presented and RREADY low at each m_axi
int a_m_r_stall = 0;
int b_m_r_stall = 0;

always @(posedge clk) begin
  a_m_r_stall <= (rst_n_a && a_m_rvalid && !a_m_rready) ? a_m_r_stall + 1 : 0;
  b_m_r_stall <= (rst_n_b && b_m_rvalid && !b_m_rready) ? b_m_r_stall + 1 : 0;
end

// Fresh AR or AW presentations at an m_axi while none may come
bit   stale_m_watch_a = 0;
bit   stale_m_watch_b = 0;
logic a_m_ar_held = 1'b0;
logic a_m_aw_held = 1'b0;
logic b_m_ar_held = 1'b0;
logic b_m_aw_held = 1'b0;

always @(posedge clk) begin
  if (stale_m_watch_a && rst_n_a && ((a_m_arvalid && !a_m_ar_held) ||
                                     (a_m_awvalid && !a_m_aw_held))) begin
    fail_test($sformatf("A m_axi presented AR %0b AW %0b after the clear", a_m_arvalid, a_m_awvalid
              ));
    stale_m_watch_a = 0;
  end
  if (stale_m_watch_b && rst_n_b && ((b_m_arvalid && !b_m_ar_held) ||
                                     (b_m_awvalid && !b_m_aw_held))) begin
    fail_test($sformatf("B m_axi presented AR %0b AW %0b after the clear", b_m_arvalid, b_m_awvalid
              ));
    stale_m_watch_b = 0;
  end
  a_m_ar_held <= rst_n_a && a_m_arvalid && !a_m_arready;
  a_m_aw_held <= rst_n_a && a_m_awvalid && !a_m_awready;
  b_m_ar_held <= rst_n_b && b_m_arvalid && !b_m_arready;
  b_m_aw_held <= rst_n_b && b_m_awvalid && !b_m_awready;
end

// A write burst part-accepted at each s_axi
bit a_w_mid = 0;
bit b_w_mid = 0;

always @(posedge clk) begin
  if (!rst_n_a) a_w_mid <= 0;
  else if (a_s_wvalid && a_s_wready) a_w_mid <= !a_s_wlast;
  if (!rst_n_b) b_w_mid <= 0;
  else if (b_s_wvalid && b_s_wready) b_w_mid <= !b_s_wlast;
end

// BRESP of one chosen write at each s_axi. Sampled on the falling edge, where
// the manager's queues still show the write that the next edge completes.
int watched_write_a = -1;
int watched_write_b = -1;
int watched_bresp_a = -1;
int watched_bresp_b = -1;

always @(negedge clk) begin
  if (watched_write_a >= 0 && rst_n_a && a_s_bvalid && a_s_bready &&
      u_a_mgr.pending_writes[a_s_bid].size() != 0 &&
      u_a_mgr.pending_writes[a_s_bid][0] == watched_write_a) begin
    watched_bresp_a = int'(a_s_bresp);
  end
  if (watched_write_b >= 0 && rst_n_b && b_s_bvalid && b_s_bready &&
      u_b_mgr.pending_writes[b_s_bid].size() != 0 &&
      u_b_mgr.pending_writes[b_s_bid][0] == watched_write_b) begin
    watched_bresp_b = int'(b_s_bresp);
  end
end

// The write whose W burst resumes in the middle after a long stall, which on a
// dead link only the clear ends
localparam int WStallCycles = 200;
bit w_resume_watch = 0;
int a_w_stall = 0;
int b_w_stall = 0;
int resumed_write_a = -1;
int resumed_write_b = -1;

function automatic int write_tag(string side, int index);
  if (side == "a") begin
    foreach (u_a_mgr.tag_write_index[tag]) if (u_a_mgr.tag_write_index[tag] == index) return tag;
  end else begin
    foreach (u_b_mgr.tag_write_index[tag]) if (u_b_mgr.tag_write_index[tag] == index) return tag;
  end
  return -1;
endfunction

always @(negedge clk) begin
  if (!rst_n_a || !a_s_wvalid) begin
    a_w_stall = 0;
  end else if (!a_s_wready) begin
    a_w_stall++;
  end else begin
    if (w_resume_watch && resumed_write_a < 0 && a_w_mid && a_w_stall >= WStallCycles &&
        u_a_mgr.w_queue.size() != 0) begin
      resumed_write_a = write_tag("a", u_a_mgr.w_queue[0].write_index);
      watched_write_a = resumed_write_a;
    end
    a_w_stall = 0;
  end
  if (!rst_n_b || !b_s_wvalid) begin
    b_w_stall = 0;
  end else if (!b_s_wready) begin
    b_w_stall++;
  end else begin
    if (w_resume_watch && resumed_write_b < 0 && b_w_mid && b_w_stall >= WStallCycles &&
        u_b_mgr.w_queue.size() != 0) begin
      resumed_write_b = write_tag("b", u_b_mgr.w_queue[0].write_index);
      watched_write_b = resumed_write_b;
    end
    b_w_stall = 0;
  end
end

// First FRESH header delivered to each receiver once armed
bit fresh_watch_a = 0;
bit fresh_watch_b = 0;
longint fresh_at_a = 0;
longint fresh_at_b = 0;

always @(posedge clk) begin
  if (fresh_watch_a && fresh_at_a == 0 && ba_hdr_valid && ba_hdr[2:1] == HsFresh) begin
    fresh_at_a = cycle;
  end
  if (fresh_watch_b && fresh_at_b == 0 && ab_hdr_valid && ab_hdr[2:1] == HsFresh) begin
    fresh_at_b = cycle;
  end
end

// Resends in A's transmitted flits, aligned as the channel model aligns them
bit a_tx_aligned = 0;
bit a_tx_half = 0;
int a_tx_next = 0;
int a_resends = 0;
int a_resend_last = -1;

always @(posedge clk) begin
  logic [47:0] header;
  if (!a_phy_tx_valid) begin
    a_tx_aligned = 0;
  end else begin
    if (a_phy_tx_sos) begin
      a_tx_aligned = 1;
      a_tx_half = 0;
    end else if (a_tx_aligned) begin
      a_tx_half = !a_tx_half;
    end
    if (a_tx_aligned && !a_tx_half) begin
      header = u_ab.parse_header(a_phy_tx_data);
      if (header[2:1] != HsRun) begin
        a_tx_next = 0;
      end else if (header[0]) begin
        if (int'(header[12:3]) == a_tx_next) begin
          a_tx_next = (a_tx_next + 1) % SeqSpace;
        end else begin
          a_resends++;
          a_resend_last = int'(header[12:3]);
        end
      end
    end
  end
end

// First NAK in B's transmitted headers once armed
bit b_tx_aligned = 0;
bit b_tx_half = 0;
bit nak_watch_b = 0;
longint b_nak_at = 0;
int b_nak_seq = 0;
int b_nak_ack = 0;
int b_nak_mode = 0;

always @(posedge clk) begin
  logic [47:0] header;
  if (!b_phy_tx_valid) begin
    b_tx_aligned = 0;
  end else begin
    if (b_phy_tx_sos) begin
      b_tx_aligned = 1;
      b_tx_half = 0;
    end else if (b_tx_aligned) begin
      b_tx_half = !b_tx_half;
    end
    if (nak_watch_b && b_nak_at == 0 && b_tx_aligned && !b_tx_half) begin
      header = u_ba.parse_header(b_phy_tx_data);
      if (header[2:1] == HsRun && header[23]) begin
        b_nak_at   = cycle;
        b_nak_seq  = int'(header[34:25]);
        b_nak_ack  = int'(header[22:13]);
        b_nak_mode = int'(header[24]);
      end
    end
  end
end

task automatic expect_at_least(string side, logic [11:0] addr, int minimum, string what);
  logic [31:0] data;
  read_reg(side, addr, data);
  $display("%0d: %s %s %0d", cycle, side, what, data);
  if (data < minimum)
    fail_test($sformatf("%s %s: %0d, expected at least %0d", side, what, data, minimum));
endtask

function automatic void report_loss(string test);
  $display(
      "MEASURE %s: lost %0d, duplicated %0d, reordered %0d", test,
      (u_a_mgr.reads_total - u_a_mgr.reads_done) + (u_a_mgr.writes_total - u_a_mgr.writes_done) + (u_b_mgr.reads_total - u_b_mgr.reads_done) + (u_b_mgr.writes_total - u_b_mgr.writes_done),
      u_a_mgr.unexpected + u_b_mgr.unexpected, u_a_mgr.mismatched + u_b_mgr.mismatched);
endfunction

// Wait for a rise of phy_train_req on one side
task automatic wait_train_rise(string side, int earlier, longint limit, output bit ok);
  longint start;
  start = cycle;
  ok = 0;
  while (cycle - start < limit) begin
    if ((side == "a" ? train_rise_a : train_rise_b) > earlier) begin
      ok = 1;
      return;
    end
    @(posedge clk);
  end
  fail_test($sformatf("%s never asked for training within %0d cycles", side, limit));
endtask

// Bad flits in a row both ways in mid-traffic, first one short of the threshold
task automatic test_retrain();
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  slow_memories();
  zero_slverr_watch = 1;
  link_up_both();
  train_rise_a = 0;
  train_rise_b = 0;
  start_traffic();
  wait (u_a_mgr.r_beats > 400 && u_b_mgr.r_beats > 400);

  // One flit short of the threshold retrains nothing
  u_ab.spoil_next = RETRAIN_THRESH_RESET - 1;
  u_ba.spoil_next = RETRAIN_THRESH_RESET - 1;
  $display("%0d: spoiling %0d flits in a row both ways", cycle, RETRAIN_THRESH_RESET - 1);
  repeat (2000) @(posedge clk);
  if (train_rise_a != 0 || train_rise_b != 0) begin
    fail_test($sformatf(
              "training requested below the threshold: A %0d, B %0d", train_rise_a, train_rise_b));
  end
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN below the threshold");
  expect_reg("b", CNT_RETRAIN, 0, "CNT_RETRAIN below the threshold");
  report_progress();

  // The threshold retrains both sides
  if (u_a_mgr.all_done() || u_b_mgr.all_done()) fail_test("traffic over before the retrain");
  u_ab.spoil_next = RETRAIN_THRESH_RESET;
  u_ba.spoil_next = RETRAIN_THRESH_RESET;
  $display("%0d: spoiling %0d flits in a row both ways", cycle, RETRAIN_THRESH_RESET);
  fork
    wait_train_rise("a", 0, 2000, ok_a);
    wait_train_rise("b", 0, 2000, ok_b);
  join
  $display("%0d: both sides asked for training", cycle);
  report_progress();
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);
  report_progress();

  // Everything completes exactly once
  wait_traffic(300000);
  check_session();
  check_flit_counters(1, 1);
  report_loss(test_name);
  $display("%0d: training requests after LINK_UP: A %0d, B %0d", cycle, train_rise_a, train_rise_b);
  if (train_rise_a != 1 || train_rise_b != 1) fail_test("expected one training request per side");
  expect_reg("a", CNT_RETRAIN, 1, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 1, "CNT_RETRAIN");
  expect_at_least("a", CNT_FULL_RESEND, 1, "CNT_FULL_RESEND");
  expect_at_least("b", CNT_FULL_RESEND, 1, "CNT_FULL_RESEND");
  expect_at_least("a", CNT_BAD_FLIT, 2 * RETRAIN_THRESH_RESET - 1, "CNT_BAD_FLIT");
  expect_at_least("b", CNT_BAD_FLIT, 2 * RETRAIN_THRESH_RESET - 1, "CNT_BAD_FLIT");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("a", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  expect_reg("b", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  expect_reg("a", STATUS, StatusRunning, "STATUS");
  expect_reg("b", STATUS, StatusRunning, "STATUS");
endtask

// A range resend from A, and A retrains before the resend reaches its end
task automatic test_retrain_during_replay();
  bit ok_a;
  bit ok_b;
  int range_end;
  int resends;
  int last_seq;
  longint start;
  reset_both();
  load_case();
  zero_slverr_watch = 1;
  u_ab.check_runs   = 1;
  u_ba.check_runs   = 1;
  link_up_both();
  train_rise_a = 0;
  train_rise_b = 0;
  start_traffic();
  wait (u_a_mgr.r_beats > 400 && u_b_mgr.r_beats > 400);

  // Drop a run of flits from A to B, which B reports in a NAK
  a_resends = 0;
  nak_watch_b = 1;
  u_ab.drop_next = DropRun;
  $display("%0d: dropping %0d flits in a row from A to B", cycle, DropRun);
  start = cycle;
  while (b_nak_at == 0) begin
    @(posedge clk);
    if (cycle - start > 4000) begin
      fail_test("B never sent a NAK");
      return;
    end
  end
  range_end = b_nak_mode == 1 ? b_nak_ack : b_nak_seq;
  $display("%0d: B sends %s NAK %0d, ack %0d", cycle, b_nak_mode == 1 ? "RANGE" : "SINGLE",
           b_nak_seq, b_nak_ack);

  // Spoil B's flits so that A retrains while its resend runs
  repeat (2 * ResendLead) @(posedge clk);
  u_ba.spoil_next = RETRAIN_THRESH_RESET;
  $display("%0d: spoiling %0d flits in a row from B to A", cycle, RETRAIN_THRESH_RESET);
  wait_train_rise("a", 0, 2000, ok_a);
  resends  = a_resends;
  last_seq = a_resend_last;
  $display("%0d: A asked for training after %0d resent flits, the last %0d of %0d to %0d", cycle,
           resends, last_seq, b_nak_seq, range_end);
  if (resends == 0) fail_test("A retrained before its resend started");
  else if (last_seq == range_end) fail_test("A retrained after its resend had ended");
  report_progress();
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);

  // Everything completes exactly once
  wait_traffic(300000);
  check_session();
  report_loss(test_name);
  $display("%0d: A resent %0d flits in all", cycle, a_resends);
  $display(
      "MEASURE retrain_during_replay: A->B resend runs on the wire %0d NAK, %0d full (%0d run to their end), %0d either, wire errors %0d",
      u_ab.runs_nak, u_ab.runs_full, u_ab.full_complete, u_ab.runs_either,
      u_ab.order_errors + u_ba.order_errors);
  if (u_ab.order_errors + u_ba.order_errors != 0) fail_test("resend check on the wire failed");
  if (u_ab.runs_full + u_ab.runs_either == 0) fail_test("A sent no full resend after its retrain");
  expect_reg("a", CNT_RETRAIN, 1, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_at_least("a", CNT_NAK_RX, 1, "CNT_NAK_RX");
  expect_at_least("a", CNT_FULL_RESEND, 1, "CNT_FULL_RESEND");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("a", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
  expect_reg("b", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
endtask

// Drop the old session from a manager that is reset with its instance. Every
// request of phase 0 goes, issued or not, and later writes are renumbered, so
// that their W beats still follow their own AW.
`define BRY_FORGET_OLD_SESSION(mgr, dropped) \
  begin \
    int gone_writes; \
    gone_writes = 0; \
    dropped = 0; \
    foreach (mgr.tag_write_index[tag]) if (mgr.tag_phase[tag] == 0) gone_writes++; \
    for (int id = 0; id < 256; id++) begin \
      dropped += mgr.pending_reads[id].size() + mgr.pending_writes[id].size(); \
      mgr.reads_issued -= mgr.pending_reads[id].size(); \
      mgr.writes_issued -= mgr.pending_writes[id].size(); \
      mgr.reads_total -= mgr.pending_reads[id].size(); \
      mgr.writes_total -= mgr.pending_writes[id].size(); \
      mgr.pending_reads[id].delete(); \
      mgr.pending_writes[id].delete(); \
    end \
    for (int i = mgr.ar_queue.size() - 1; i >= 0; i--) begin \
      if (mgr.ar_queue[i].phase == 0) begin \
        mgr.ar_queue.delete(i); \
        mgr.reads_total--; \
        dropped++; \
      end \
    end \
    for (int i = mgr.aw_queue.size() - 1; i >= 0; i--) begin \
      if (mgr.aw_queue[i].phase == 0) begin \
        mgr.aw_queue.delete(i); \
        mgr.writes_total--; \
        dropped++; \
      end \
    end \
    for (int i = mgr.w_queue.size() - 1; i >= 0; i--) begin \
      if (mgr.w_queue[i].phase == 0) mgr.w_queue.delete(i); \
      else mgr.w_queue[i].write_index -= gone_writes; \
    end \
    foreach (mgr.tag_write_index[tag]) begin \
      if (mgr.tag_phase[tag] != 0) mgr.tag_write_index[tag] -= gone_writes; \
    end \
    mgr.write_done_beats.delete(); \
    mgr.aw_presented = 0; \
    mgr.ar_presented = 0; \
    if (mgr.phase_open[0] != dropped) begin \
      fail_test($sformatf("forgot %0d requests, phase 0 had %0d open", dropped, \
                          mgr.phase_open[0])); \
    end \
    mgr.phase_open[0] = 0; \
  end

function automatic void set_phase_limit(string side, int limit);
  if (side == "a") u_a_mgr.phase_limit = limit;
  else u_b_mgr.phase_limit = limit;
endfunction

function automatic void set_request_limit(string side, int limit);
  if (side == "a") begin
    u_a_mgr.max_reads  = limit;
    u_a_mgr.max_writes = limit;
  end else begin
    u_b_mgr.max_reads  = limit;
    u_b_mgr.max_writes = limit;
  end
endfunction

function automatic bit requests_presented(string side);
  return side == "a" ? (a_s_arvalid || a_s_awvalid) : (b_s_arvalid || b_s_awvalid);
endfunction

function automatic int outstanding_writes(string side);
  return side == "a" ? u_a_mgr.writes_issued - u_a_mgr.writes_done :
      u_b_mgr.writes_issued - u_b_mgr.writes_done;
endfunction

function automatic int reads_outstanding(string side);
  return side == "a" ? u_a_mgr.reads_issued - u_a_mgr.reads_done :
      u_b_mgr.reads_issued - u_b_mgr.reads_done;
endfunction

// Part-delivered reads of either side with at least min_left beats to come
function automatic void partial_tags(string side, ref int tags[$], input int min_left);
  int tag;
  tags.delete();
  for (int id = 0; id < 256; id++) begin
    if (side == "a" && u_a_mgr.pending_reads[id].size() != 0) begin
      tag = u_a_mgr.pending_reads[id][0];
      if (u_a_mgr.beat_count.exists(
              tag
          ) && u_a_mgr.beat_count[tag] != 0 &&
              u_a_mgr.exp_beats[tag] - u_a_mgr.beat_count[tag] >= min_left) begin
        tags.push_back(tag);
      end
    end
    if (side == "b" && u_b_mgr.pending_reads[id].size() != 0) begin
      tag = u_b_mgr.pending_reads[id][0];
      if (u_b_mgr.beat_count.exists(
              tag
          ) && u_b_mgr.beat_count[tag] != 0 &&
              u_b_mgr.exp_beats[tag] - u_b_mgr.beat_count[tag] >= min_left) begin
        tags.push_back(tag);
      end
    end
  end
endfunction

function automatic int failed_count(string side, int tags[$]);
  int count;
  count = 0;
  foreach (tags[i]) begin
    if (side == "a" && u_a_mgr.failed_tag.exists(tags[i])) count++;
    if (side == "b" && u_b_mgr.failed_tag.exists(tags[i])) count++;
  end
  return count;
endfunction

function automatic void set_strict(string side, longint from);
  if (side == "a") strict_a = from;
  else strict_b = from;
endfunction

function automatic void set_stale_m_watch(string side, bit on);
  if (side == "a") stale_m_watch_a = on;
  else stale_m_watch_b = on;
endfunction

// Poll until the last retrain before failing, and check that the link has not failed yet
task automatic wait_last_retrain(string side, longint limit);
  logic [31:0] data;
  longint start;
  start = cycle;
  do begin
    read_reg(side, CNT_RETRAIN, data);
    if (cycle - start > limit) begin
      fail_test($sformatf("%s counted %0d retrains in %0d cycles", side, data, limit));
      return;
    end
  end while (data < RETRAIN_LIMIT_RESET);
  read_reg(side, CNT_LINK_FAIL, data);
  if (data != 0) fail_test($sformatf("%s had failed before it was sampled", side));
  else $display("%0d: %s at its last retrain before failing", cycle, side);
endtask

// Reset one instance alone in mid-traffic. The quick variant enables it again
// at once, the late one after the other side has retrained, and the never
// variant leaves it disabled until the other side has failed.
task automatic test_peer_reset_side(string reset_side, string variant);
  string stay;
  logic [31:0] data;
  longint start;
  longint clear_at;
  int partial[$];
  int dropped;
  int writes_at_clear;
  int split;
  int slverr_reads;
  int slverr_writes;
  int stall;
  bit ok;
  bit ok_a;
  bit ok_b;
  stay = reset_side == "a" ? "b" : "a";
  reset_both();
  load_case();
  slow_memories();

  // Keep several bursts in production at the reset side, so that the reset
  // leaves reads of the other side part-delivered
  if (reset_side == "a") begin
    u_a_mem.interleave = 1;
    u_a_mem.r_gap_pct  = 50;
  end else begin
    u_b_mem.interleave = 1;
    u_b_mem.r_gap_pct  = 50;
  end
  zero_slverr_watch   = 1;
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  link_up_both();
  start_traffic();

  // Reads and writes outstanding both ways
  wait_busy(stay, 20000);
  start = cycle;
  while (reads_outstanding(
      reset_side
  ) < 4 || outstanding_writes(
      reset_side
  ) < 2) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail_test($sformatf("%s never had reads and writes outstanding", reset_side));
      break;
    end
  end
  report_outstanding("a");
  report_outstanding("b");

  // Fill the R staging of the far m_axi behind R credits at zero
  if (reset_side == "a") u_a_mgr.rready_pct = 0;
  else u_b_mgr.rready_pct = 0;
  start = cycle;
  do begin
    @(posedge clk);
    stall = stay == "a" ? a_m_r_stall : b_m_r_stall;
  end while (stall < StallCycles && cycle - start < 20000);
  if (stall < StallCycles) fail_test($sformatf("%s m_axi R staging never filled", stay));
  else $display("%0d: %s m_axi R held by full staging", cycle, stay);

  // Stop new requests on the other side and let the presented ones in
  set_request_limit(stay, 0);
  start = cycle;
  while (requests_presented(
      stay
  )) begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      fail_test($sformatf("%s s_axi never took its presented requests", stay));
      break;
    end
  end
  dropped = stay == "a" ? u_a_mgr.drop_unpresented(0) : u_b_mgr.drop_unpresented(0);
  $display("%0d: %s dropped %0d requests of the old session that were never presented", cycle,
           stay, dropped);
  report_outstanding("a");
  report_outstanding("b");

  // Reset one side, whose own manager forgets its requests
  if (stay == "a") fresh_watch_a = 1;
  else fresh_watch_b = 1;
  $display("%0d: reset %s alone (%s)", cycle, reset_side, variant);
  if (stay == "a") u_a_mgr.accept_slverr = 1;
  else u_b_mgr.accept_slverr = 1;
  if (reset_side == "a") rst_n_a <= 1'b0;
  else rst_n_b <= 1'b0;
  repeat (10) @(posedge clk);
  if (reset_side == "a") begin
    `BRY_FORGET_OLD_SESSION(u_a_mgr, dropped)
    u_a_mgr.rready_pct = 100;
    rst_n_a <= 1'b1;
  end else begin
    `BRY_FORGET_OLD_SESSION(u_b_mgr, dropped)
    u_b_mgr.rready_pct = 100;
    rst_n_b <= 1'b1;
  end
  @(posedge clk);
  $display("%0d: %s reset released, its manager forgot %0d requests", cycle, reset_side, dropped);

  // Bring the reset side back, or let the other side fail
  if (variant == "quick") begin
    write_reg(reset_side, CTRL, TRAIN_EN);
    $display("%0d: TRAIN_EN set on %s", cycle, reset_side);
  end else if (variant == "late") begin
    start = cycle;
    do begin
      repeat (100) @(posedge clk);
      read_reg(stay, CNT_RETRAIN, data);
    end while (data == 0 && cycle - start < 20000);
    if (data == 0) fail_test($sformatf("%s never retrained after the reset", stay));
    read_reg(stay, STATUS, data);
    if ((data & STATUS_FAILED_MASK) != 0) begin
      fail_test($sformatf("%s FAILED before the reset side came back", stay));
    end
    read_reg(stay, CNT_RETRAIN, data);
    write_reg(reset_side, CTRL, TRAIN_EN);
    $display("%0d: %s retrained %0d times; TRAIN_EN set on %s", cycle, stay, data, reset_side);
  end

  // Sample the other side just before its clear
  if (variant == "never") begin
    wait_last_retrain(stay, 60000);
  end else begin
    start = cycle;
    while ((stay == "a" ? fresh_at_a : fresh_at_b) == 0) begin
      @(posedge clk);
      if (cycle - start > 40000) begin
        fail_test($sformatf("%s never received a FRESH header", stay));
        break;
      end
    end
    $display("%0d: %s received the first FRESH header", cycle, stay);
  end
  partial_tags(stay, partial, 2);
  writes_at_clear = outstanding_writes(stay);
  $display("%0d: %s has %0d part-delivered reads and %0d writes outstanding before the clear",
           cycle, stay, partial.size(), writes_at_clear);
  if (partial.size() == 0) fail_test("no read was part-delivered with beats left at the clear");
  if (writes_at_clear == 0) fail_test("no write was outstanding at the clear");

  // Clear on the other side
  if (variant == "never") begin
    wait_status(stay, STATUS_FAILED_MASK, 60000, ok);
    clear_at = cycle + longint'(ClearMargin);
    if (ok) $display("%0d: %s reached FAILED", cycle, stay);
  end else begin
    clear_at = (stay == "a" ? fresh_at_a : fresh_at_b) + longint'(PeerClearMargin);
  end
  while (cycle < clear_at) @(posedge clk);
  set_strict(stay, clear_at);
  set_stale_m_watch(stay, 1);

  // The old session of the other side completes with SLVERR
  wait_phase(stay, 0, 30000, "old session");
  split = failed_count(stay, partial);
  slverr_reads = stay == "a" ? u_a_mgr.slverr_reads : u_b_mgr.slverr_reads;
  slverr_writes = stay == "a" ? u_a_mgr.slverr_writes : u_b_mgr.slverr_writes;
  $display("%0d: %0d of %0d part-delivered reads ended in SLVERR beats", cycle, split,
           partial.size());
  $display("%0d: %s completed %0d reads and %0d writes with SLVERR", cycle, stay, slverr_reads,
           slverr_writes);
  if (split != partial.size()) fail_test("a part-delivered read ended without SLVERR beats");
  if (writes_at_clear != 0 && slverr_writes == 0) fail_test("no write completed with SLVERR");

  // Requests while FAILED complete at once, then software retrains
  if (variant == "never") begin
    set_request_limit(stay, 1000);
    set_phase_limit(stay, 1);
    wait_phase(stay, 1, 400, "requests while FAILED");
    expect_state(stay, LSM_FAILED, "after its requests");
    expect_reg(stay, CNT_RETRAIN, RETRAIN_LIMIT_RESET + 1, "CNT_RETRAIN");
    expect_reg(stay, CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
    expect_reg(stay, CNT_PEER_RESET, 0, "CNT_PEER_RESET");
    write_reg(stay, CTRL, 32'h0);
    repeat (10) @(posedge clk);
    expect_state(stay, LSM_DISABLED, "after the TRAIN_EN clear");
    relink_both(60000);
  end else begin
    fork
      wait_status("a", LINK_UP, 40000, ok_a);
      wait_status("b", LINK_UP, 40000, ok_b);
    join
    if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);
    expect_reg(stay, CNT_PEER_RESET, 1, "CNT_PEER_RESET");
    expect_reg(stay, CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
    read_reg(stay, CNT_RETRAIN, data);
    $display("%0d: %s counted %0d retrains", cycle, stay, data);
    if (variant == "quick" && data != 0) fail_test("retrain counted on a quick peer reset");
    if (variant == "late" && (data == 0 || data > RETRAIN_LIMIT_RESET)) begin
      fail_test($sformatf("%0d retrains counted on a late peer reset", data));
    end
  end
  expect_reg(reset_side, CNT_RETRAIN, 0, "CNT_RETRAIN of the reset side");
  expect_reg(reset_side, CNT_LINK_FAIL, 0, "CNT_LINK_FAIL of the reset side");
  expect_reg(reset_side, CNT_PEER_RESET, 0, "CNT_PEER_RESET of the reset side");

  // Same-ID traffic both ways in the new session
  set_stale_m_watch(stay, 0);
  load_new_session();
  set_request_limit(stay, 1000);
  open_session();
  $display("%0d: new session opened", cycle);
  wait_traffic(200000);
  check_session();
  report_loss(test_name);
endtask

// Retrain limit exceeded with reads part-delivered and writes part-accepted. The far memories stop
// taking W beats and then stop sending R beats, until each s_axi holds a write stalled inside its
// burst and a read with beats still to come, and only then does the channel die.
task automatic test_link_fail_partial();
  // A stall this long outlasts every credit return, so only the far memory can end it
  localparam int SettleCycles = 1000;
  localparam int StepLimit = 64;
  localparam longint HoldLimit = 200000;
  int partial_a[$];
  int partial_b[$];
  int partial[$];
  bit ok_a;
  bit ok_b;
  bit held[2];
  bit stepping[2];
  int quiet[2];
  int steps[2];
  longint w_beats_held[2];
  bit moved;
  bit far_moved;
  bit mid;
  string name;
  longint start;
  reset_both();
  load_case();
  slow_memories();
  u_a_mem.interleave = 1;
  u_b_mem.interleave = 1;
  u_a_mem.r_gap_pct = 50;
  u_b_mem.r_gap_pct = 50;
  zero_slverr_watch = 1;
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  link_up_both();
  start_traffic();
  wait_busy("a", 20000);
  wait_busy("b", 20000);
  report_outstanding("a");
  report_outstanding("b");

  // Hold both far WREADYs low until each s_axi W stalls inside a burst. A stall between two
  // bursts is moved on by one far beat at a time, because a beat that leaves the far W buffer
  // returns a credit and lets the next burst start.
  u_a_mem.w_ready_pct = 0;
  u_b_mem.w_ready_pct = 0;
  $display("%0d: far m_axi WREADY low both ways", cycle);
  held = '{0, 0};
  stepping = '{0, 0};
  quiet = '{0, 0};
  steps = '{0, 0};
  start = cycle;
  while (!(held[0] && held[1])) begin
    @(posedge clk);
    for (int side = 0; side < 2; side++) begin
      name = side == 0 ? "a" : "b";
      moved = side == 0 ? (a_s_wvalid && a_s_wready) : (b_s_wvalid && b_s_wready);
      far_moved = side == 0 ? (b_m_wvalid && b_m_wready) : (a_m_wvalid && a_m_wready);
      mid = side == 0 ? (a_w_mid && a_s_wvalid) : (b_w_mid && b_s_wvalid);
      quiet[side] = moved ? 0 : quiet[side] + 1;
      if (stepping[side]) begin
        if (far_moved) begin
          if (side == 0) u_b_mem.w_ready_pct = 0;
          else u_a_mem.w_ready_pct = 0;
          stepping[side] = 0;
          quiet[side] = 0;
        end
      end else if (!held[side] && quiet[side] >= SettleCycles) begin
        if (mid) begin
          held[side] = 1;
          w_beats_held[side] = side == 0 ? u_a_mgr.w_beats : u_b_mgr.w_beats;
          $display("%0d: %s s_axi W stalled inside a burst, %0d far beats let through", cycle,
                   name, steps[side]);
        end else if (steps[side] == StepLimit) begin
          fail_test($sformatf("%s s_axi W never stalled inside a burst", name));
          return;
        end else begin
          steps[side]++;
          stepping[side] = 1;
          if (side == 0) u_b_mem.w_ready_pct = 100;
          else u_a_mem.w_ready_pct = 100;
          $display("%0d: %s s_axi W stalled between bursts, one far beat let through", cycle, name);
        end
      end
    end
    if (cycle - start > HoldLimit) begin
      fail_test($sformatf("s_axi W not stalled inside a burst after %0d cycles", HoldLimit));
      return;
    end
  end

  // Stop both far R channels until each s_axi has a read part-delivered. A side without one gets
  // one far beat at a time, which starts a burst or moves one on.
  u_a_mem.r_gap_pct = 100;
  u_b_mem.r_gap_pct = 100;
  $display("%0d: far m_axi R stopped both ways", cycle);
  held = '{0, 0};
  stepping = '{0, 0};
  quiet = '{0, 0};
  steps = '{0, 0};
  start = cycle;
  while (!(held[0] && held[1])) begin
    @(posedge clk);
    for (int side = 0; side < 2; side++) begin
      name = side == 0 ? "a" : "b";
      moved = side == 0 ? (a_s_rvalid && a_s_rready) : (b_s_rvalid && b_s_rready);
      far_moved = side == 0 ? (b_m_rvalid && b_m_rready) : (a_m_rvalid && a_m_rready);
      quiet[side] = moved ? 0 : quiet[side] + 1;
      if (stepping[side]) begin
        if (far_moved) begin
          if (side == 0) u_b_mem.r_gap_pct = 100;
          else u_a_mem.r_gap_pct = 100;
          stepping[side] = 0;
          quiet[side] = 0;
        end
      end else if (!held[side] && quiet[side] >= SettleCycles) begin
        partial_tags(name, partial, 2);
        if (partial.size() != 0) begin
          held[side] = 1;
          $display("%0d: %s s_axi R idle with %0d reads part-delivered, %0d far beats let through",
                   cycle, name, partial.size(), steps[side]);
        end else if (steps[side] == StepLimit) begin
          fail_test($sformatf("%s never had a read part-delivered", name));
          return;
        end else begin
          steps[side]++;
          stepping[side] = 1;
          if (side == 0) u_b_mem.r_gap_pct = 0;
          else u_a_mem.r_gap_pct = 0;
          $display("%0d: %s s_axi R idle with no read part-delivered, one far beat let through",
                   cycle, name);
        end
      end
    end
    if (cycle - start > HoldLimit) begin
      fail_test($sformatf("no read part-delivered on both sides after %0d cycles", HoldLimit));
      return;
    end
  end
  report_outstanding("a");
  report_outstanding("b");

  // Kill the channel both ways
  u_a_mgr.accept_slverr = 1;
  u_b_mgr.accept_slverr = 1;
  train_rise_a = 0;
  train_rise_b = 0;
  u_ab.spoil_next = 32'h7FFF_FFFF;
  u_ba.spoil_next = 32'h7FFF_FFFF;
  $display("%0d: channel dead both ways", cycle);

  // Restart the far memories once both receivers have asked for training. Every flit sent before
  // the channel died has then arrived, so no credit or R beat reaches either s_axi again.
  fork
    wait_train_rise("a", 0, 2000, ok_a);
    wait_train_rise("b", 0, 2000, ok_b);
  join
  u_a_mem.w_ready_pct = 100;
  u_b_mem.w_ready_pct = 100;
  u_a_mem.r_gap_pct   = 50;
  u_b_mem.r_gap_pct   = 50;
  $display("%0d: both sides asked for training, far memories running again", cycle);

  // Sample both sides before their clear
  resumed_write_a = -1;
  resumed_write_b = -1;
  watched_write_a = -1;
  watched_write_b = -1;
  w_resume_watch  = 1;
  fork
    begin
      wait_last_retrain("a", 100000);
      partial_tags("a", partial_a, 2);
      $display(
          "%0d: A has %0d part-delivered reads, W burst part-accepted %0b, %0d W beats since its stall",
          cycle, partial_a.size(), a_w_mid, u_a_mgr.w_beats - w_beats_held[0]);
      wait_status("a", STATUS_FAILED_MASK, 100000, ok_a);
      strict_a = cycle + longint'(ClearMargin);
    end
    begin
      wait_last_retrain("b", 100000);
      partial_tags("b", partial_b, 2);
      $display(
          "%0d: B has %0d part-delivered reads, W burst part-accepted %0b, %0d W beats since its stall",
          cycle, partial_b.size(), b_w_mid, u_b_mgr.w_beats - w_beats_held[1]);
      wait_status("b", STATUS_FAILED_MASK, 100000, ok_b);
      strict_b = cycle + longint'(ClearMargin);
    end
  join
  if (ok_a && ok_b) $display("%0d: both instances FAILED", cycle);
  if (partial_a.size() == 0) fail_test("A had no part-delivered read at the clear");
  if (partial_b.size() == 0) fail_test("B had no part-delivered read at the clear");

  // Every outstanding transaction completes
  fork
    wait_phase("a", 0, 30000, "old session");
    wait_phase("b", 0, 30000, "old session");
  join
  w_resume_watch = 0;
  $display("%0d: writes part-accepted at the clear: A tag %0d, B tag %0d", cycle, resumed_write_a,
           resumed_write_b);
  if (resumed_write_a < 0) fail_test("A had no part-accepted write at the clear");
  if (resumed_write_b < 0) fail_test("B had no part-accepted write at the clear");
  $display("%0d: SLVERR completions: A reads %0d writes %0d, B reads %0d writes %0d", cycle,
           u_a_mgr.slverr_reads, u_a_mgr.slverr_writes, u_b_mgr.slverr_reads,
           u_b_mgr.slverr_writes);
  $display("%0d: part-delivered reads ending in SLVERR: A %0d of %0d, B %0d of %0d", cycle,
           failed_count("a", partial_a), partial_a.size(), failed_count("b", partial_b),
           partial_b.size());
  if (failed_count(
          "a", partial_a
      ) != partial_a.size() || failed_count(
          "b", partial_b
      ) != partial_b.size()) begin
    fail_test("a part-delivered read ended without SLVERR beats");
  end
  $display("%0d: BRESP of the part-accepted writes: A %0d, B %0d", cycle, watched_bresp_a,
           watched_bresp_b);
  if (watched_write_a >= 0 && watched_bresp_a != int'(SLVERR)) begin
    fail_test($sformatf("A part-accepted write ended with BRESP %0d", watched_bresp_a));
  end
  if (watched_write_b >= 0 && watched_bresp_b != int'(SLVERR)) begin
    fail_test($sformatf("B part-accepted write ended with BRESP %0d", watched_bresp_b));
  end

  // New requests get SLVERR at once
  u_a_mgr.phase_limit = 1;
  u_b_mgr.phase_limit = 1;
  fork
    wait_phase("a", 1, 400, "requests while FAILED");
    wait_phase("b", 1, 400, "requests while FAILED");
  join
  expect_reg("a", CNT_RETRAIN, RETRAIN_LIMIT_RESET + 1, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, RETRAIN_LIMIT_RESET + 1, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");

  // Clear TRAIN_EN, then retrain on a clean channel
  u_ab.spoil_next = 0;
  u_ba.spoil_next = 0;
  u_a_apb.apb_write(CTRL, 32'h0);
  u_b_apb.apb_write(CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("a", LSM_DISABLED, "after the TRAIN_EN clear");
  expect_state("b", LSM_DISABLED, "after the TRAIN_EN clear");
  load_new_session();
  relink_both(60000);
  open_session();
  wait_traffic(200000);
  check_session();
endtask

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "retrain": test_retrain();
    "retrain_during_replay": test_retrain_during_replay();
    "peer_reset_a": test_peer_reset_side("a", "quick");
    "peer_reset_b": test_peer_reset_side("b", "quick");
    "peer_reset_a_late": test_peer_reset_side("a", "late");
    "peer_reset_b_late": test_peer_reset_side("b", "late");
    "peer_reset_a_never": test_peer_reset_side("a", "never");
    "peer_reset_b_never": test_peer_reset_side("b", "never");
    "link_fail_partial": test_link_fail_partial();
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
