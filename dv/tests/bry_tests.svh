// Test cases

// Sustained R bytes per cycle at A's s_axi over 20,000 cycles after warm-up
task automatic measure_r_rate(output real rate);
  longint beats_start;
  longint beats_end;
  u_b_mem.latency_min = 8;
  u_b_mem.latency_max = 8;
  reset_both();
  load_case();
  link_up_both();
  u_ab.clear_loop();
  u_ba.clear_loop();
  start_traffic();

  // Warm up, then measure
  wait (u_a_mgr.r_beats != 0);
  repeat (2000) @(posedge clk);
  report_progress();
  beats_start = u_a_mgr.r_beats;
  repeat (20000) @(posedge clk);
  beats_end = u_a_mgr.r_beats;
  report_progress();
  if (u_a_mgr.reads_done == u_a_mgr.reads_total) fail_test("stimulus ran out inside the window");
  rate = real'(beats_end - beats_start) * LineBytes / 20000.0;
  u_ab.report();
  u_ba.report();
endtask

task automatic test_rd_stream();
  real rate;
  measure_r_rate(rate);
  $display("MEASURE rd_stream: R bytes per cycle at A s_axi over 20000 cycles %0.2f, target 104",
           rate);
  if (rate < 104.0) fail_test($sformatf("R rate %0.2f B/cycle below 104", rate));
  wait_traffic(100000);
  check_traffic();
endtask

// Turn on every resend check of both channels
function automatic void wire_checks_on();
  u_ab.check_order = 1;
  u_ba.check_order = 1;
  u_ab.check_skip = 1;
  u_ba.check_skip = 1;
  u_ab.check_timeout = 1;
  u_ba.check_timeout = 1;
  u_ab.check_runs = 1;
  u_ba.check_runs = 1;
  loss_check_repeats();
endfunction

// rd_stream traffic under channel errors, against the error-free figure of the same seed
task automatic test_replay_storm();
  real rate;
  real reference;
  int  lost;
  wire_checks_on();
  measure_r_rate(rate);
  wait_traffic(200000);
  check_traffic();
  lost = u_a_mgr.reads_total - u_a_mgr.reads_done;
  $display("MEASURE replay_storm: R bytes per cycle %0.2f; lost %0d, duplicated %0d, reordered %0d",
           rate, lost, u_a_mgr.unexpected, u_a_mgr.mismatched);
  if (!$value$plusargs("REF_RATE=%f", reference)) begin
    fail_test("no error-free reference figure (+REF_RATE)");
  end else begin
    $display("MEASURE replay_storm: %0.1f%% of the error-free %0.2f, target 97%%",
             100.0 * rate / reference, reference);
    if (rate < 0.97 * reference)
      fail_test($sformatf("rate %0.2f below 97%% of %0.2f", rate, reference));
  end
endtask

// R plus W bytes per cycle for each link direction
task automatic test_mix_bidir();
  longint ab_start;
  longint ba_start;
  longint ab_end;
  longint ba_end;
  real ab_rate;
  real ba_rate;
  longint a_w_start;
  longint a_r_start;
  longint b_w_start;
  longint b_r_start;
  u_a_mem.latency_min = 8;
  u_a_mem.latency_max = 8;
  u_b_mem.latency_min = 8;
  u_b_mem.latency_max = 8;
  // Issue reads and writes one for one, so the window sees a 50/50 mix
  u_a_mgr.balance = 2;
  u_b_mgr.balance = 2;
  reset_both();
  load_case();
  link_up_both();
  start_traffic();

  // A to B carries A's W beats and the R beats of B's reads
  wait (u_a_mgr.r_beats != 0 && u_b_mgr.r_beats != 0);
  repeat (2000) @(posedge clk);
  report_progress();
  a_w_start = u_a_mgr.w_beats;
  a_r_start = u_a_mgr.r_beats;
  b_w_start = u_b_mgr.w_beats;
  b_r_start = u_b_mgr.r_beats;
  ab_start  = u_a_mgr.w_beats + u_b_mgr.r_beats;
  ba_start  = u_b_mgr.w_beats + u_a_mgr.r_beats;
  repeat (20000) @(posedge clk);
  ab_end = u_a_mgr.w_beats + u_b_mgr.r_beats;
  ba_end = u_b_mgr.w_beats + u_a_mgr.r_beats;
  report_progress();
  if (u_a_mgr.all_done() || u_b_mgr.all_done()) fail_test("stimulus ran out inside the window");
  ab_rate = real'(ab_end - ab_start) * LineBytes / 20000.0;
  ba_rate = real'(ba_end - ba_start) * LineBytes / 20000.0;
  $display("MEASURE mix_bidir: R+W bytes per cycle A->B %0.2f, B->A %0.2f, target 96 each",
           ab_rate, ba_rate);
  $display("mix_bidir: beats in the window A->B W %0d R %0d, B->A W %0d R %0d",
           u_a_mgr.w_beats - a_w_start, u_b_mgr.r_beats - b_r_start, u_b_mgr.w_beats - b_w_start,
           u_a_mgr.r_beats - a_r_start);
  u_ab.report();
  u_ba.report();
  if (ab_rate < 96.0) fail_test($sformatf("A->B rate %0.2f B/cycle below 96", ab_rate));
  if (ba_rate < 96.0) fail_test($sformatf("B->A rate %0.2f B/cycle below 96", ba_rate));

  wait_traffic(100000);
  check_traffic();
endtask

task automatic test_wrap_4k();
  random_backpressure();
  run_traffic(100000);
endtask

task automatic test_wstrb_zero_256();
  random_backpressure();
  run_traffic(100000);
endtask

// Far memory interleaves R beats of different IDs
task automatic test_id_interleave();
  random_backpressure();
  u_a_mem.interleave = 1;
  u_b_mem.interleave = 1;
  u_a_mem.r_gap_pct  = 0;
  u_b_mem.r_gap_pct  = 0;
  run_traffic(300000);
endtask

// Every burst type and length, backpressure on every channel
task automatic test_rand_traffic();
  random_backpressure();
  wire_checks_on();
  u_a_mem.interleave = 1;
  u_b_mem.interleave = 1;
  u_a_mem.b_reorder  = 1;
  u_b_mem.b_reorder  = 1;
  u_a_mem.aw_wait_w  = 1;
  u_a_mgr.w_may_lead = 1;
  run_traffic(400000);
endtask

// Illegal bursts complete locally and are counted
task automatic test_illegal_burst();
  random_backpressure();
  run_traffic(100000);
  if (u_a_mem.ar_count + u_a_mem.aw_count != counts["far_ar_a"] + counts["far_aw_a"] ||
        u_b_mem.ar_count + u_b_mem.aw_count != counts["far_ar_b"] + counts["far_aw_b"]) begin
    fail_test("an illegal burst reached the far memory");
  end

  // Clear the counter by writing it
  u_a_apb.apb_write(CNT_ILLEGAL_BURST, 32'h0);
  u_b_apb.apb_write(CNT_ILLEGAL_BURST, 32'h5);
  expect_reg("a", CNT_ILLEGAL_BURST, 0, "CNT_ILLEGAL_BURST after clear");
  expect_reg("b", CNT_ILLEGAL_BURST, 0, "CNT_ILLEGAL_BURST after clear");
endtask

// B resets in mid-traffic and stays disabled; every request of A completes
task automatic test_peer_reset();
  logic [31:0] data;
  reset_both();
  load_case();
  link_up_both();
  start_traffic();
  wait (u_a_mgr.r_beats > 800);
  $display("%0d: reset B in mid-traffic, B stays disabled", cycle);
  u_a_mgr.accept_slverr = 1;
  rst_n_b <= 1'b0;
  repeat (10) @(posedge clk);
  rst_n_b <= 1'b1;

  // Silence and alignment timeouts must fail A, never hang it
  wait_traffic(100000);
  u_a_mgr.check_done();
  u_a_apb.apb_poll(STATUS, STATUS_FAILED_MASK, 20000);
  if (!u_a_apb.poll_ok) fail_test("A never reached FAILED");
  u_a_apb.apb_read(CNT_LINK_FAIL, data);
  if (data == 0) fail_test("A counted no link failure");
  $display("%0d: A reads OK %0d, SLVERR %0d; writes OK %0d, SLVERR %0d", cycle,
           u_a_mgr.reads_done - u_a_mgr.slverr_reads, u_a_mgr.slverr_reads,
           u_a_mgr.writes_done - u_a_mgr.slverr_writes, u_a_mgr.slverr_writes);
  if (u_a_mgr.slverr_reads == 0) fail_test("no read saw the link failure");
endtask

// Firmware bring-up on both instances
task automatic bring_up_one(string side);
  logic [31:0] data;
  longint start;
  start = cycle;
  if (side == "a") begin
    u_a_apb.apb_write(CTRL, TRAIN_EN);
    u_a_apb.apb_poll(STATUS, LINK_UP);
    if (!u_a_apb.poll_ok) fail_test("A never reached LINK_UP");
  end else begin
    u_b_apb.apb_write(CTRL, TRAIN_EN);
    u_b_apb.apb_poll(STATUS, LINK_UP);
    if (!u_b_apb.poll_ok) fail_test("B never reached LINK_UP");
  end
  $display("%0d: %s link up after %0d cycles", cycle, side, cycle - start);
  expect_reg(side, ERR_CNT, 0, "ERR_CNT");
  expect_reg(side, STATUS, StatusRunning, "STATUS");
endtask

logic [1:0] train_seen;
always @(posedge clk) begin
  if (a_phy_train_req) train_seen[0] <= 1'b1;
  if (b_phy_train_req) train_seen[1] <= 1'b1;
end

task automatic test_bring_up();
  train_seen = '0;
  reset_both();
  read_counts();
  expect_reg("a", STATUS, 0, "STATUS before TRAIN_EN");
  expect_reg("b", STATUS, 0, "STATUS before TRAIN_EN");
  fork
    bring_up_one("a");
    bring_up_one("b");
  join
  if (train_seen != 2'b11) fail_test("phy_train_req never rose");
  if (a_phy_train_req || b_phy_train_req) fail_test("phy_train_req still high after LINK_UP");
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN");
  expect_reg("b", CNT_RETRAIN, 0, "CNT_RETRAIN");
  u_ab.report();
  u_ba.report();
endtask

// Reset values and access types of every register
task automatic regs_one(string side);
  int fd;
  string kind;
  string name;
  string access;
  logic [11:0] offset;
  logic [31:0] reset_value;
  logic [31:0] mask;
  logic [31:0] data;
  logic [31:0] pattern;
  logic [11:0] offsets[$];
  string names[$];
  string accesses[$];
  logic [31:0] resets[$];
  logic [31:0] masks[$];
  logic [11:0] unmapped[$];
  int waits;
  logic error;

  fd = $fopen({case_dir, "/regs.txt"}, "r");
  if (fd == 0) begin
    fail_test("cannot open regs.txt");
    return;
  end
  while ($fscanf(
      fd, "%s", kind
  ) == 1) begin
    if (kind == "REG" && $fscanf(
            fd, "%h %s %s %h %h", offset, name, access, reset_value, mask
        ) == 5 && (access == "RW" || access == "RO" || access == "RC")) begin
      offsets.push_back(offset);
      names.push_back(name);
      accesses.push_back(access);
      resets.push_back(reset_value);
      masks.push_back(mask);
    end else if (kind == "NONE" && $fscanf(fd, "%h", offset) == 1) begin
      unmapped.push_back(offset);
    end else begin
      break;
    end
  end
  if (!$feof(fd)) begin
    fail_test($sformatf(
              "%s: unparsed line in regs.txt after %0d registers and %0d unmapped",
              side,
              offsets.size(),
              unmapped.size()
              ));
  end
  $fclose(fd);

  // Check that every register and unmapped address of the model was loaded
  if (offsets.size() != model_count(
          "registers"
      ) || unmapped.size() != model_count(
          "unmapped"
      )) begin
    fail_test($sformatf(
              "%s: loaded %0d registers and %0d unmapped addresses, the model wrote %0d and %0d",
              side,
              offsets.size(),
              unmapped.size(),
              model_count(
                  "registers"
              ),
              model_count(
                  "unmapped"
              )
              ));
  end
  $display("%0d: %s walks %0d registers and %0d unmapped addresses", cycle, side, offsets.size(),
           unmapped.size());

  // Reset values
  foreach (offsets[i]) begin
    reg_access(side, offsets[i], 0, '0, 4'hF, data, error, waits);
    if (data !== resets[i] || error !== 1'b0 || waits != 0) begin
      fail_test($sformatf(
                "%s %s reset: expected %0h, seen %0h, PSLVERR %0b, %0d wait states",
                side,
                names[i],
                resets[i],
                data,
                error,
                waits
                ));
    end
  end

  // Writes by access type
  foreach (offsets[i]) begin
    if (names[i] == "CTRL") continue;
    pattern = $urandom();
    reg_access(side, offsets[i], 1, pattern, 4'hF, data, error, waits);
    if (error !== 1'b0 || waits != 0) begin
      fail_test($sformatf("%s %s write: PSLVERR %0b, %0d wait states", side, names[i], error, waits
                ));
    end
    reg_access(side, offsets[i], 0, '0, 4'hF, data, error, waits);
    if (accesses[i] == "RW" && data !== (pattern & masks[i])) begin
      fail_test($sformatf(
                "%s %s: wrote %0h, read %0h, expected %0h",
                side,
                names[i],
                pattern,
                data,
                pattern & masks[i]
                ));
    end
    if (accesses[i] != "RW" && data !== resets[i]) begin
      fail_test($sformatf("%s %s (%s): write changed it to %0h", side, names[i], accesses[i], data
                ));
    end
    // Every write updates the whole register, whatever PSTRB says
    if (accesses[i] == "RW") begin
      reg_access(side, offsets[i], 1, resets[i], 4'h0, data, error, waits);
      reg_access(side, offsets[i], 0, '0, 4'hF, data, error, waits);
      if (data !== resets[i]) begin
        fail_test(
            $sformatf(
            "%s %s: write with PSTRB 0 left %0h, expected %0h", side, names[i], data, resets[i]));
      end
    end
  end

  // Unmapped addresses
  foreach (unmapped[i]) begin
    reg_access(side, unmapped[i], 1, 32'hFFFF_FFFF, 4'hF, data, error, waits);
    if (error !== 1'b1) fail_test($sformatf("%s write %0h: no PSLVERR", side, unmapped[i]));
    reg_access(side, unmapped[i], 0, '0, 4'hF, data, error, waits);
    if (error !== 1'b1 || data !== 0) begin
      fail_test(
          $sformatf(
          "%s read %0h: PSLVERR %0b data %0h, expected 1 and 0", side, unmapped[i], error, data));
    end
  end

  // Nothing aliased
  foreach (offsets[i]) begin
    reg_access(side, offsets[i], 0, '0, 4'hF, data, error, waits);
    if (data !== resets[i]) begin
      fail_test($sformatf(
                "%s %s after unmapped writes: %0h, expected %0h", side, names[i], data, resets[i]));
    end
  end

  // TRAIN_EN starts training; clearing it before the first LINK_UP counts nothing
  reg_access(side, CTRL, 1, TRAIN_EN, 4'hF, data, error, waits);
  reg_access(side, CTRL, 0, '0, 4'hF, data, error, waits);
  if (data !== TRAIN_EN) fail_test($sformatf("%s CTRL: read %0h after TRAIN_EN", side, data));
  repeat (10) @(posedge clk);
  reg_access(side, STATUS, 0, '0, 4'hF, data, error, waits);
  if (status_lsm_state(data) == LSM_DISABLED) begin
    fail_test($sformatf("%s STATUS %0h: still DISABLED", side, data));
  end
  reg_access(side, CTRL, 1, 32'h0, 4'hF, data, error, waits);
  repeat (10) @(posedge clk);
  reg_access(side, STATUS, 0, '0, 4'hF, data, error, waits);
  if (status_lsm_state(data) != LSM_DISABLED) begin
    fail_test($sformatf("%s STATUS %0h: not DISABLED", side, data));
  end
  expect_reg(side, CNT_LINK_FAIL, 0, "CNT_LINK_FAIL after TRAIN_EN fall before LINK_UP");
  expect_reg(side, ERR_CNT, 0, "ERR_CNT after TRAIN_EN fall before LINK_UP");
  expect_reg(side, CNT_RETRAIN, 0, "CNT_RETRAIN before LINK_UP");
endtask

// Clearing TRAIN_EN on a running link counts one link failure on that side
task automatic regs_link_fail();
  logic [31:0] data;
  logic error;
  int waits;
  link_up_both();
  reg_access("a", CTRL, 1, 32'h0, 4'hF, data, error, waits);
  repeat (10) @(posedge clk);
  reg_access("a", STATUS, 0, '0, 4'hF, data, error, waits);
  if (status_lsm_state(data) != LSM_DISABLED) begin
    fail_test($sformatf("a STATUS %0h: not DISABLED", data));
  end
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after TRAIN_EN fall in RUN");
  expect_reg("a", ERR_CNT, 1, "ERR_CNT after TRAIN_EN fall in RUN");
  reg_access("a", ERR_CNT, 1, 32'h0, 4'hF, data, error, waits);
  expect_reg("a", ERR_CNT, 0, "ERR_CNT after clear");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after ERR_CNT clear");
endtask

task automatic reg_access(string side, logic [11:0] addr, bit write, logic [31:0] wdata,
                          logic [3:0] strb, output logic [31:0] rdata, output logic error,
                          output int waits);
  if (side == "a") begin
    if (write) u_a_apb.apb_write(addr, wdata, strb);
    else u_a_apb.apb_read(addr, rdata);
    error = u_a_apb.last_err;
    waits = u_a_apb.last_wait;
  end else begin
    if (write) u_b_apb.apb_write(addr, wdata, strb);
    else u_b_apb.apb_read(addr, rdata);
    error = u_b_apb.last_err;
    waits = u_b_apb.last_wait;
  end
endtask

task automatic test_regs();
  reset_both();
  read_counts();
  fork
    regs_one("a");
    regs_one("b");
  join
  reset_both();
  regs_link_fail();
endtask

// Select the test
initial begin
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "rd_stream";
  if (!$value$plusargs("CASE=%s", case_dir)) case_dir = {"build/tb/cases/", test_name};
  void'($value$plusargs("SEED=%d", seed));
  void'($value$plusargs("FLIT_ERR=%d", flit_err));
  void'($value$plusargs("BYTE_ERR=%d", byte_err));
  if (!$value$plusargs("TIMEOUT=%d", timeout)) timeout = 400000;
  u_a_mem.seed  = seed;
  u_b_mem.seed  = seed;
  u_ab.flit_err = flit_err;
  u_ba.flit_err = flit_err;
  u_ab.byte_err = byte_err;
  u_ba.byte_err = byte_err;
  if ($value$plusargs("FLIT_DUMP=%d", dump_flits)) begin
    u_ab.open_dump({case_dir, "/flits_ab.txt"}, dump_flits);
    u_ba.open_dump({case_dir, "/flits_ba.txt"}, dump_flits);
  end
  $display("%s: seed %0d, FLIT_ERR %0d, BYTE_ERR %0d, case %s, watchdog %0d cycles", test_name,
           seed, flit_err, byte_err, case_dir, timeout);
  case (test_name)
    "rd_stream": test_rd_stream();
    "replay_storm": test_replay_storm();
    "mix_bidir": test_mix_bidir();
    "wrap_4k": test_wrap_4k();
    "wstrb_zero_256": test_wstrb_zero_256();
    "id_interleave": test_id_interleave();
    "rand_traffic": test_rand_traffic();
    "peer_reset": test_peer_reset();
    "bring_up": test_bring_up();
    "illegal_burst": test_illegal_burst();
    "regs": test_regs();
    "train_en_fall": test_train_en_fall();
    "late_partner": test_late_partner();
    "one_side_retrain": test_one_side_retrain();
    "link_fail": test_link_fail();
    "held_ready_reset": test_held_ready_reset();
    "first_cycle": test_first_cycle();
    default: begin
      test_go = 1'b1;
      wait (test_done || (test_groups_declined == test_groups));
      if (!test_done) fail_test({"unknown test ", test_name});
    end
  endcase
  finish_test();
end
