// Link failure, retraining and reset tests

localparam logic [11:0] RETRAIN_THRESH = 12'h010;
localparam logic [11:0] RETRAIN_LIMIT = 12'h014;
localparam logic [11:0] CNT_PEER_RESET = 12'h064;
localparam int RetrainThreshReset = 4;
localparam int RetrainLimitReset = 3;
localparam int AnyPhase = 32'h7FFF_FFFF;

// The TRAIN_EN register falls one cycle after its write and the link layer
// clears in the next. Two more cycles cover the R and B output registers, so
// a response first presented later than this belongs to the clear.
localparam int ClearMargin = 4;

// A part-delivered read with this many beats left outlasts the clear margin
localparam int LongRemainder = 8;

localparam int StateDisabled = 0;
localparam int StateFailed = 4;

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
    if ((mask & STATUS_FAILED) == 0 && (data & STATUS_FAILED) != 0) begin
      fail_test($sformatf("%s reached FAILED (STATUS %0h)", side, data));
      return;
    end
  end
  fail_test($sformatf("%s STATUS never showed %0h within %0d cycles", side, mask, limit));
endtask

task automatic expect_state(string side, int state, string what);
  logic [31:0] data;
  read_reg(side, STATUS, data);
  if (int'(data[4:2]) != state) begin
    fail_test($sformatf(
              "%s %s: LSM_STATE %0d, expected %0d (STATUS %0h)", side, what, data[4:2], state, data
              ));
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
  u_a_mem.ar_expect.delete();
  u_a_mem.aw_expect.delete();
  u_b_mem.ar_expect.delete();
  u_b_mem.aw_expect.delete();
  u_a_mem.load_expect({case_dir, "/far_a_new.txt"});
  u_b_mem.load_expect({case_dir, "/far_b_new.txt"});
endtask

task automatic check_session();
  int lines_a;
  int lines_b;
  u_a_mgr.check_done();
  u_b_mgr.check_done();
  repeat (50) @(posedge clk);
  u_a_mem.check_done();
  u_b_mem.check_done();
  u_a_mem.check_image({case_dir, "/mem_a.txt"}, lines_a);
  u_b_mem.check_image({case_dir, "/mem_b.txt"}, lines_b);
  $display("%0d: checked %0d memory lines at A and %0d at B", cycle, lines_a, lines_b);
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
  u_a_mgr.accept_slverr = 1;
  u_a_mgr.rready_pct = 40;
  link_up_both();
  start_traffic();

  // Clear TRAIN_EN on A
  wait_busy("a", 20000);
  report_outstanding("a");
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
  expect_state("a", StateDisabled, "after the TRAIN_EN fall");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the TRAIN_EN fall");

  // Same-ID requests while A is DISABLED
  u_a_mgr.phase_limit = 1;
  wait_phase("a", 1, 400, "same-ID read and write while DISABLED");

  // B loses its partner and fails
  wait_status("b", STATUS_FAILED, 80000, ok);
  if (ok) $display("%0d: B reached FAILED", cycle);
  read_reg("b", CNT_RETRAIN, data);
  $display("%0d: B counted %0d retrains", cycle, data);
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after failing alone");
  u_b_apb.apb_write(CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("b", StateDisabled, "after the TRAIN_EN clear in FAILED");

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
  if (data[0] || data[7]) fail_test($sformatf("A STATUS %0h: link up without a partner", data));

  // A trains alone
  while (cycle < enabled + 20000) begin
    read_reg("a", STATUS, data);
    if ((data & (LINK_UP | STATUS_FAILED)) != 0) begin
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
  if (data[1]) fail_test("A FAILED at the end");
  read_reg("b", STATUS, data);
  if (data[1]) fail_test("B FAILED at the end");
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
  u_ab.spoil_next = RetrainThreshReset;
  $display("%0d: spoiling %0d consecutive flits from A to B", cycle, RetrainThreshReset);
  wait_traffic(300000);
  check_session();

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
  if (data < RetrainThreshReset) fail_test($sformatf("B counted %0d bad flits", data));
  read_reg("a", STATUS, data);
  if (!data[0]) fail_test($sformatf("A STATUS %0h: not LINK_UP", data));
  read_reg("b", STATUS, data);
  if (!data[0]) fail_test($sformatf("B STATUS %0h: not LINK_UP", data));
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
  u_a_mgr.accept_slverr = 1;
  u_b_mgr.accept_slverr = 1;
  u_a_mgr.rready_pct = 50;
  u_b_mgr.rready_pct = 50;
  link_up_both();
  start_traffic();

  // Kill the channel both ways
  wait_busy("a", 20000);
  wait_busy("b", 20000);
  report_outstanding("a");
  report_outstanding("b");
  u_ab.spoil_next = 32'h7FFF_FFFF;
  u_ba.spoil_next = 32'h7FFF_FFFF;
  $display("%0d: channel dead both ways", cycle);
  fork
    begin
      wait_status("a", STATUS_FAILED, 100000, ok_a);
      strict_a = cycle + 1;
    end
    begin
      wait_status("b", STATUS_FAILED, 100000, ok_b);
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
  expect_state("a", StateFailed, "5000 cycles after failing");
  expect_state("b", StateFailed, "5000 cycles after failing");
  expect_reg("a", CNT_RETRAIN, RetrainLimitReset + 1, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, RetrainLimitReset + 1, "CNT_RETRAIN");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");

  // Clear TRAIN_EN, then retrain on a clean channel
  u_ab.spoil_next = 0;
  u_ba.spoil_next = 0;
  u_a_apb.apb_write(CTRL, 32'h0);
  u_b_apb.apb_write(CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("a", StateDisabled, "after the TRAIN_EN clear");
  expect_state("b", StateDisabled, "after the TRAIN_EN clear");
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
  u_a_mgr.accept_slverr = 1;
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
  reg_access(side, RETRAIN_THRESH, 1, RetrainThreshReset + 1, 4'hF, data, error, waits);
  if (error !== 1'b0 || waits != 0) begin
    fail_test($sformatf("%s first-cycle APB write: PSLVERR %0b, %0d wait states", side, error, waits
              ));
  end
  reg_access(side, RETRAIN_THRESH, 0, '0, 4'hF, data, error, waits);
  if (data !== RetrainThreshReset + 1) begin
    fail_test($sformatf("%s RETRAIN_THRESH after the first-cycle write: %0h", side, data));
  end
  reg_access(side, RETRAIN_THRESH, 1, RetrainThreshReset, 4'hF, data, error, waits);
  expect_state(side, StateDisabled, "after reset");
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
