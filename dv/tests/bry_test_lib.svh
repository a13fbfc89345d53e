// Test library

// Run settings
string test_name = "";

// Test groups in initial blocks of their own. The simulator inlines every task that a block
// calls into one coroutine, and a single block holding every test takes the C++ compiler
// many minutes.
logic test_go = 1'b0;
logic test_done = 1'b0;
int test_groups = 0;
int test_groups_declined = 0;
string case_dir = "";
int seed = 1;
int flit_err = 0;
int byte_err = 0;
longint timeout = 0;
longint cycle = 0;
int test_errors = 0;
string fail_reason = "";
int counts[string];
int dump_flits = 0;

always @(posedge clk) cycle <= cycle + 1;

// Watchdog
always @(posedge clk) begin
  if (timeout != 0 && cycle == timeout) begin
    $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
    $finish;
  end
end

function automatic void fail_test(string reason);
  test_errors++;
  if (fail_reason == "") fail_reason = reason;
  $display("ERROR %0d %s: %s", cycle, test_name, reason);
endfunction

function automatic int bfm_errors();
  return u_a_mgr.errors + u_b_mgr.errors + u_a_mem.errors + u_b_mem.errors + u_a_apb.errors +
        u_b_apb.errors + u_a.u_s_axi_sva.errors + u_a.u_m_axi_sva.errors +
        u_b.u_s_axi_sva.errors + u_b.u_m_axi_sva.errors;
endfunction

// Count every $error and $fatal, also those that a raised +verilator+error+limit lets pass.
// The simulator has no system function for its error count, so it is read from its context.
function automatic int assertion_failures();
  return $c32("Verilated::threadContextp()->errorCount()");
endfunction

int verdict_failures = 0;

// Wire check errors that a test provokes on purpose, such as a forged header, are not counted
int provoked_wire_errors = 0;

function automatic int wire_errors();
  return u_ab.order_errors + u_ba.order_errors - provoked_wire_errors;
endfunction

function automatic string verdict_reason(int errors, int failures, int channel);
  string tally;
  tally = $sformatf("%0d assertion failures, %0d BFM errors, %0d wire check errors", failures,
                    errors, channel);
  if (fail_reason != "") return {fail_reason, " (", tally, ")"};
  return {tally, ", first one above"};
endfunction

// Give the flits still on the link time to be released, then fail the test for any that the
// order checkers still count as owed. Every test gives its verdict in finish_test and so after
// this check, and only a run that the watchdog stops, which has failed already, ends without it.
// The limit covers a replay timeout and a NAK holdoff at their reset values.
localparam int DrainLimit = 8192;

task automatic drain_link();
  longint start;
  start = cycle;
  while ((u_order_ab_sva.owed || u_order_ba_sva.owed) && cycle - start < DrainLimit) begin
    @(posedge clk);
  end
  if (cycle != start) begin
    $display("%0d: waited %0d cycles for the flits on the link to be released", cycle,
             cycle - start);
  end
  if (u_order_ab_sva.owed) begin
    fail_test($sformatf("A to B: expected every sent flit released, %0d never were",
                        u_order_ab_sva.in_flight));
  end
  if (u_order_ba_sva.owed) begin
    fail_test($sformatf("B to A: expected every sent flit released, %0d never were",
                        u_order_ba_sva.in_flight));
  end
endtask

task automatic finish_test();
  int errors;
  int failures;
  int channel;
  drain_link();
  errors = bfm_errors();
  failures = assertion_failures();
  channel = wire_errors();
  verdict_failures = failures;
  u_ab.close_dump();
  u_ba.close_dump();
  if (test_errors == 0 && errors == 0 && failures == 0 && channel == 0) begin
    $display("PASS %s", test_name);
  end else begin
    $display("FAIL %s: %s", test_name, verdict_reason(errors, failures, channel));
  end
  $finish;
endtask

// Catch an assertion that fails after the verdict, in the cycle of $finish
final begin
  if (assertion_failures() > verdict_failures) begin
    $display("FAIL %s: %0d assertion failures by the end of the run", test_name,
             assertion_failures());
  end
end

// Hold both resets, then release them together
task automatic reset_both();
  rst_n_a <= 1'b0;
  rst_n_b <= 1'b0;
  repeat (8) @(posedge clk);
  rst_n_a <= 1'b1;
  rst_n_b <= 1'b1;
  @(posedge clk);
  $display("%0d: reset released", cycle);
endtask

// Enable both links and wait for LINK_UP
task automatic link_up_both();
  fork
    begin
      u_a_apb.apb_write(CTRL, TRAIN_EN);
      u_a_apb.apb_poll(STATUS, LINK_UP);
    end
    begin
      u_b_apb.apb_write(CTRL, TRAIN_EN);
      u_b_apb.apb_poll(STATUS, LINK_UP);
    end
  join
  if (!u_a_apb.poll_ok) fail_test("A never reached LINK_UP");
  if (!u_b_apb.poll_ok) fail_test("B never reached LINK_UP");
  $display("%0d: link up on both instances", cycle);
endtask

task automatic read_counts();
  int fd;
  string key;
  int value;
  fd = $fopen({case_dir, "/counts.txt"}, "r");
  if (fd == 0) begin
    fail_test({"cannot open ", case_dir, "/counts.txt"});
    return;
  end
  while ($fscanf(fd, "%s %d", key, value) == 2) counts[key] = value;
  if (!$feof(fd)) fail_test({"unparsed line in ", case_dir, "/counts.txt"});
  $fclose(fd);
endtask

// A count that the model wrote, or a failure when it is missing
function automatic int model_count(string key);
  if (counts.exists(key)) return counts[key];
  fail_test({"no ", key, " in counts.txt"});
  return -1;
endfunction

// Stimulus and expectations from the model's case folder
task automatic load_case();
  read_counts();
  u_a_mgr.load({case_dir, "/stim_a.txt"}, {case_dir, "/exp_a.txt"});
  u_b_mgr.load({case_dir, "/stim_b.txt"}, {case_dir, "/exp_b.txt"});
  u_a_mem.load_expect({case_dir, "/far_a.txt"});
  u_b_mem.load_expect({case_dir, "/far_b.txt"});
  u_a_mem.load_w_expect({case_dir, "/farw_a.txt"});
  u_b_mem.load_w_expect({case_dir, "/farw_b.txt"});

  // Check that every request of the model was loaded
  if (u_a_mgr.reads_loaded != model_count("reads_a") ||
      u_a_mgr.writes_loaded != model_count("writes_a") ||
      u_b_mgr.reads_loaded != model_count("reads_b") ||
      u_b_mgr.writes_loaded != model_count("writes_b")) begin
    fail_test($sformatf(
              "loaded reads and writes A %0d %0d, B %0d %0d, the model wrote A %0d %0d, B %0d %0d",
              u_a_mgr.reads_loaded,
              u_a_mgr.writes_loaded,
              u_b_mgr.reads_loaded,
              u_b_mgr.writes_loaded,
              model_count(
                  "reads_a"
              ),
              model_count(
                  "writes_a"
              ),
              model_count(
                  "reads_b"
              ),
              model_count(
                  "writes_b"
              )
              ));
  end
endtask

// Compare both memory images with the model's, every line of its files
task automatic check_images();
  int lines_a;
  int lines_b;
  u_a_mem.check_image({case_dir, "/mem_a.txt"}, lines_a);
  u_b_mem.check_image({case_dir, "/mem_b.txt"}, lines_b);
  $display("%0d: checked %0d memory lines at A and %0d at B", cycle, lines_a, lines_b);
  if (lines_a != model_count("lines_a") || lines_b != model_count("lines_b")) begin
    fail_test($sformatf("the model wrote %0d memory lines for A and %0d for B",
                        model_count("lines_a"), model_count("lines_b")));
  end
endtask

task automatic start_traffic();
  u_a_mgr.enable = 1;
  u_b_mgr.enable = 1;
endtask

task automatic report_progress();
  $display("%0d: A reads %0d/%0d writes %0d/%0d | B reads %0d/%0d writes %0d/%0d", cycle,
           u_a_mgr.reads_done, u_a_mgr.reads_total, u_a_mgr.writes_done, u_a_mgr.writes_total,
           u_b_mgr.reads_done, u_b_mgr.reads_total, u_b_mgr.writes_done, u_b_mgr.writes_total);
endtask

// Wait until every transaction has completed
task automatic wait_traffic(longint limit);
  longint start;
  start = cycle;
  while (!(u_a_mgr.all_done() && u_b_mgr.all_done())) begin
    @(posedge clk);
    if ((cycle - start) % 5000 == 0) report_progress();
    if (cycle - start > limit) begin
      report_progress();
      fail_test($sformatf("traffic incomplete after %0d cycles", limit));
      return;
    end
  end
  report_progress();
endtask

// Read a register and compare it
task automatic expect_reg(string side, logic [11:0] addr, logic [31:0] expected, string what);
  logic [31:0] data;
  if (side == "a") u_a_apb.apb_read(addr, data);
  else u_b_apb.apb_read(addr, data);
  if (data !== expected) begin
    fail_test($sformatf("%s %s: expected %0h, seen %0h", side, what, expected, data));
  end
endtask

// Responses, far requests, final memory and counters
task automatic check_traffic();
  u_a_mgr.check_done();
  u_b_mgr.check_done();
  repeat (50) @(posedge clk);
  u_a_mem.check_done();
  u_b_mem.check_done();
  check_images();
  expect_reg("a", CNT_ILLEGAL_BURST, counts["illegal_a"], "CNT_ILLEGAL_BURST");
  expect_reg("b", CNT_ILLEGAL_BURST, counts["illegal_b"], "CNT_ILLEGAL_BURST");
  u_ab.report();
  u_ba.report();
  if (flit_err != 0 || byte_err != 0) check_flit_counters();
  if (flit_err == 0 && byte_err == 0) begin
    expect_reg("a", ERR_CNT, counts["illegal_a"], "ERR_CNT");
    expect_reg("b", ERR_CNT, counts["illegal_b"], "ERR_CNT");
    expect_reg("a", CNT_BAD_FLIT, 0, "CNT_BAD_FLIT");
    expect_reg("b", CNT_BAD_FLIT, 0, "CNT_BAD_FLIT");
  end
endtask

// Error counters against the flits that each channel delivered while the receiver was aligned
// A flit reaches the counters about ten cycles after its half 0 is on phy_rx_data. The margin is
// generous, as nothing is spoiled while it runs out.
localparam int CounterSettle = 40;

// The other events that ERR_CNT counts are expected from the test, never read from the block:
// the retrains that the test causes, the model's illegal bursts, and nothing else.
task automatic check_side_counters(string side, longint bad, longint fixed, int retrains);
  logic [31:0] counted_bad;
  logic [31:0] counted_fixed;
  logic [31:0] errors;
  logic [31:0] others[5];
  logic [11:0] offsets[5] = '{
      CNT_PROTO_ERR,
      CNT_RETRAIN,
      CNT_LINK_FAIL,
      CNT_PEER_RESET,
      CNT_ILLEGAL_BURST
  };
  string names[5] = '{
      "CNT_PROTO_ERR",
      "CNT_RETRAIN",
      "CNT_LINK_FAIL",
      "CNT_PEER_RESET",
      "CNT_ILLEGAL_BURST"
  };
  longint expected_others[5];
  longint expected_errors;
  expected_others = '{0, retrains, 0, 0, model_count({"illegal_", side})};
  read_side(side, CNT_BAD_FLIT, counted_bad);
  read_side(side, CNT_CORRECTED, counted_fixed);
  read_side(side, ERR_CNT, errors);
  expected_errors = bad;
  foreach (offsets[i]) begin
    read_side(side, offsets[i], others[i]);
    expected_errors += expected_others[i];
    if (longint'(others[i]) != expected_others[i]) begin
      fail_test($sformatf("%s %s: expected %0d, seen %0d", side, names[i], expected_others[i],
                          others[i]));
    end
  end
  $display(
      "%0d: %s CNT_BAD_FLIT %0d (expected %0d), CNT_CORRECTED %0d (expected %0d), ERR_CNT %0d (expected %0d with %0d retrains and %0d illegal bursts; seen %0d protocol errors, %0d retrains, %0d link failures, %0d peer resets, %0d illegal bursts)",
      cycle, side, counted_bad, bad, counted_fixed, fixed, errors, expected_errors,
      expected_others[1], expected_others[4], others[0], others[1], others[2], others[3],
      others[4]);
  if (longint'(counted_bad) != bad) begin
    fail_test($sformatf("%s CNT_BAD_FLIT: expected %0d, seen %0d", side, bad, counted_bad));
  end
  if (longint'(counted_fixed) != fixed) begin
    fail_test($sformatf("%s CNT_CORRECTED: expected %0d, seen %0d", side, fixed, counted_fixed));
  end
  if (longint'(errors) != expected_errors) begin
    fail_test($sformatf("%s ERR_CNT: expected %0d, seen %0d", side, expected_errors, errors));
  end
endtask

task automatic read_side(string side, logic [11:0] addr, output logic [31:0] data);
  if (side == "a") u_a_apb.apb_read(addr, data);
  else u_b_apb.apb_read(addr, data);
endtask

// Stop the random errors and let the flits in flight reach the counters, so that the channels'
// counts stand still while the registers are read
task automatic check_flit_counters(int retrains_a = 0, int retrains_b = 0);
  int ab_flit_err;
  int ab_byte_err;
  int ba_flit_err;
  int ba_byte_err;
  longint ab_bad;
  longint ab_fixed;
  longint ba_bad;
  longint ba_fixed;
  ab_flit_err   = u_ab.flit_err;
  ab_byte_err   = u_ab.byte_err;
  ba_flit_err   = u_ba.flit_err;
  ba_byte_err   = u_ba.byte_err;
  u_ab.flit_err = 0;
  u_ab.byte_err = 0;
  u_ba.flit_err = 0;
  u_ba.byte_err = 0;
  repeat ((u_ab.delay > u_ba.delay ? u_ab.delay : u_ba.delay) + CounterSettle) @(posedge clk);
  ab_bad   = u_ab.counted_bad;
  ab_fixed = u_ab.counted_fixed;
  ba_bad   = u_ba.counted_bad;
  ba_fixed = u_ba.counted_fixed;
  $display("%0d: error counters against the channels, errors stopped %0d cycles ago", cycle,
           (u_ab.delay > u_ba.delay ? u_ab.delay : u_ba.delay) + CounterSettle);
  check_side_counters("b", ab_bad, ab_fixed, retrains_b);
  check_side_counters("a", ba_bad, ba_fixed, retrains_a);
  if (u_ab.counted_bad != ab_bad || u_ab.counted_fixed != ab_fixed || u_ba.counted_bad != ba_bad ||
      u_ba.counted_fixed != ba_fixed) begin
    fail_test("a channel delivered bad or corrected flits while the counters were read");
  end
  u_ab.flit_err = ab_flit_err;
  u_ab.byte_err = ab_byte_err;
  u_ba.flit_err = ba_flit_err;
  u_ba.byte_err = ba_byte_err;
endtask

// Settings for traffic with random backpressure
task automatic random_backpressure();
  u_a_mgr.rready_pct = 60 + $urandom_range(30);
  u_b_mgr.rready_pct = 60 + $urandom_range(30);
  u_a_mgr.bready_pct = 50 + $urandom_range(40);
  u_b_mgr.bready_pct = 50 + $urandom_range(40);
  u_a_mgr.ar_gap_pct = $urandom_range(30);
  u_b_mgr.ar_gap_pct = $urandom_range(30);
  u_a_mgr.aw_gap_pct = $urandom_range(30);
  u_b_mgr.aw_gap_pct = $urandom_range(30);
  u_a_mgr.w_gap_pct = $urandom_range(30);
  u_b_mgr.w_gap_pct = $urandom_range(30);
  u_a_mem.aw_ready_pct = 50 + $urandom_range(40);
  u_b_mem.aw_ready_pct = 50 + $urandom_range(40);
  u_a_mem.w_ready_pct = 50 + $urandom_range(40);
  u_b_mem.w_ready_pct = 50 + $urandom_range(40);
  u_a_mem.ar_ready_pct = 50 + $urandom_range(40);
  u_b_mem.ar_ready_pct = 50 + $urandom_range(40);
  u_a_mem.r_gap_pct = $urandom_range(30);
  u_b_mem.r_gap_pct = $urandom_range(30);
  u_a_mem.b_gap_pct = $urandom_range(30);
  u_b_mem.b_gap_pct = $urandom_range(30);
  u_a_mem.latency_min = 0;
  u_b_mem.latency_min = 0;
  u_a_mem.latency_max = 40;
  u_b_mem.latency_max = 40;
endtask

// Reset, link up, run the model's traffic and check it
task automatic run_traffic(longint limit);
  reset_both();
  load_case();
  link_up_both();
  start_traffic();
  wait_traffic(limit);
  check_traffic();
endtask
