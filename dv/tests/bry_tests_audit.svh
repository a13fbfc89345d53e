// Port behavior tests

// Reads and writes that may be outstanding at s_axi, in each direction
localparam int AuditOutstanding = 64;

// Far memory latency that keeps every remote burst outstanding while the
// local completions of the same IDs arrive
localparam int AuditSlowMin = 400;
localparam int AuditSlowMax = 500;

// Good flits that recover a retrain, and the wait that covers them with margin
localparam int AuditRecoverFlits = 200;
localparam int AuditRecoverWait = 2000;
localparam int AuditRetrainLimit = 1;

// Consecutive bad flits that would start a retrain in the ERR_CNT test
localparam int AuditRetrainOff = 255;

// Distinct values for the RW registers in the APB test, within their fields
localparam logic [31:0] AuditThresh = 32'd9;
localparam logic [31:0] AuditLimit = 32'd5;
localparam logic [31:0] AuditRecover = 32'd77;
localparam logic [31:0] AuditHoldoff = 32'd300;
localparam logic [31:0] AuditWeight = 32'd6;

localparam logic [1:0] AuditExokay = 2'd1;

// Response mix seen at each s_axi
longint audit_r_resp[2][4];
longint audit_b_resp[2][4];
longint audit_locked = 0;

always @(posedge clk) begin
  if (rst_n_a && a_s_rvalid && a_s_rready) audit_r_resp[0][a_s_rresp]++;
  if (rst_n_b && b_s_rvalid && b_s_rready) audit_r_resp[1][b_s_rresp]++;
  if (rst_n_a && a_s_bvalid && a_s_bready) audit_b_resp[0][a_s_bresp]++;
  if (rst_n_b && b_s_bvalid && b_s_bready) audit_b_resp[1][b_s_bresp]++;
  if (a_m_arvalid && a_m_arready && a_m_arlock) audit_locked++;
  if (a_m_awvalid && a_m_awready && a_m_awlock) audit_locked++;
  if (b_m_arvalid && b_m_arready && b_m_arlock) audit_locked++;
  if (b_m_awvalid && b_m_awready && b_m_awlock) audit_locked++;
end

// Control fields that go with a VALID: zero after reset and held while VALID is low.
// Channels 0 to 4 are A's s_axi B and R and m_axi AW, AR and W, 5 to 9 the same of B.
localparam int AuditChannels = 10;
localparam int AuditFieldBits = 129;

bit audit_fields_on = 0;
logic [AuditFieldBits-1:0] audit_fields[AuditChannels];
logic audit_valid[AuditChannels];
logic audit_rst_n[AuditChannels];
logic [AuditFieldBits-1:0] audit_held[AuditChannels];
bit audit_armed[AuditChannels];
longint audit_holds = 0;
longint audit_nonzero_holds = 0;
longint audit_reset_checks = 0;
int audit_field_errors = 0;
string audit_channel_names[AuditChannels] = '{
    "A s_axi B",
    "A s_axi R",
    "A m_axi AW",
    "A m_axi AR",
    "A m_axi W",
    "B s_axi B",
    "B s_axi R",
    "B m_axi AW",
    "B m_axi AR",
    "B m_axi W"
};

always_comb begin
  audit_fields[0] = AuditFieldBits'({a_s_bid, a_s_bresp});
  audit_fields[1] = AuditFieldBits'({a_s_rid, a_s_rresp, a_s_rlast});
  audit_fields[2] = AuditFieldBits'({
    a_m_awid,
    a_m_awaddr,
    a_m_awlen,
    a_m_awsize,
    a_m_awburst,
    a_m_awlock,
    a_m_awcache,
    a_m_awprot,
    a_m_awqos,
    a_m_awregion
  });
  audit_fields[3] = AuditFieldBits'({
    a_m_arid,
    a_m_araddr,
    a_m_arlen,
    a_m_arsize,
    a_m_arburst,
    a_m_arlock,
    a_m_arcache,
    a_m_arprot,
    a_m_arqos,
    a_m_arregion
  });
  audit_fields[4] = AuditFieldBits'({a_m_wstrb, a_m_wlast});
  audit_fields[5] = AuditFieldBits'({b_s_bid, b_s_bresp});
  audit_fields[6] = AuditFieldBits'({b_s_rid, b_s_rresp, b_s_rlast});
  audit_fields[7] = AuditFieldBits'({
    b_m_awid,
    b_m_awaddr,
    b_m_awlen,
    b_m_awsize,
    b_m_awburst,
    b_m_awlock,
    b_m_awcache,
    b_m_awprot,
    b_m_awqos,
    b_m_awregion
  });
  audit_fields[8] = AuditFieldBits'({
    b_m_arid,
    b_m_araddr,
    b_m_arlen,
    b_m_arsize,
    b_m_arburst,
    b_m_arlock,
    b_m_arcache,
    b_m_arprot,
    b_m_arqos,
    b_m_arregion
  });
  audit_fields[9] = AuditFieldBits'({b_m_wstrb, b_m_wlast});
  audit_valid[0] = a_s_bvalid;
  audit_valid[1] = a_s_rvalid;
  audit_valid[2] = a_m_awvalid;
  audit_valid[3] = a_m_arvalid;
  audit_valid[4] = a_m_wvalid;
  audit_valid[5] = b_s_bvalid;
  audit_valid[6] = b_s_rvalid;
  audit_valid[7] = b_m_awvalid;
  audit_valid[8] = b_m_arvalid;
  audit_valid[9] = b_m_wvalid;
  for (int i = 0; i < AuditChannels; i++)
  audit_rst_n[i] = i < AuditChannels / 2 ? rst_n_a : rst_n_b;
end

always @(posedge clk) begin
  if (audit_fields_on) begin
    for (int i = 0; i < AuditChannels; i++) begin
      if (!audit_rst_n[i]) begin
        audit_held[i]  = '0;
        audit_armed[i] = 1;
      end else if (audit_armed[i] && audit_valid[i] === 1'b1) begin
        audit_held[i] = audit_fields[i];
      end else if (audit_armed[i]) begin
        audit_holds++;
        if (audit_held[i] == '0) audit_reset_checks++;
        else audit_nonzero_holds++;
        if (audit_fields[i] !== audit_held[i]) begin
          audit_field_errors++;
          if (audit_field_errors <= 10) begin
            fail_test($sformatf(
                      "%s: fields %0h with VALID low, expected %0h",
                      audit_channel_names[i],
                      audit_fields[i],
                      audit_held[i]
                      ));
          end
        end
      end
    end
  end
end

// Far m_axi answers each R beat with the low two bits of its data and each B
// with the low two bits of its ID, which is the model's rule for this case
task automatic audit_force_responses();
  force a_m_rresp = a_m_rdata[1:0];
  force b_m_rresp = b_m_rdata[1:0];
  force a_m_bresp = a_m_bid[1:0];
  force b_m_bresp = b_m_bid[1:0];
endtask

// Exclusive and attribute-carrying bursts, with all four responses mixed inside bursts
task automatic test_axi_attributes();
  random_backpressure();
  u_a_mem.interleave = 1;
  u_b_mem.interleave = 1;
  u_a_mem.b_reorder  = 1;
  u_b_mem.b_reorder  = 1;
  audit_force_responses();
  run_traffic(300000);
  for (int side = 0; side < 2; side++) begin
    $display(
        "%0d: %s s_axi R beats OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d, B OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d",
        cycle, side == 0 ? "A" : "B", audit_r_resp[side][0], audit_r_resp[side][1],
        audit_r_resp[side][2], audit_r_resp[side][3], audit_b_resp[side][0], audit_b_resp[side][1],
        audit_b_resp[side][2], audit_b_resp[side][3]);
    if (audit_r_resp[side][AuditExokay] == 0 || audit_b_resp[side][AuditExokay] == 0) begin
      fail_test($sformatf("%s s_axi saw no EXOKAY response", side == 0 ? "A" : "B"));
    end
  end
  $display("%0d: exclusive requests at the far m_axi ports %0d", cycle, audit_locked);
  if (audit_locked == 0) fail_test("no exclusive request reached an m_axi port");
endtask

// Exactly 64 reads and 64 writes outstanding on each s_axi while the far memories hold R and B
task automatic test_outstanding_64();
  reset_both();
  load_case();
  u_a_mem.r_gap_pct = 100;
  u_b_mem.r_gap_pct = 100;
  u_a_mem.b_gap_pct = 100;
  u_b_mem.b_gap_pct = 100;
  link_up_both();
  start_traffic();

  // Let every request that can go reach the far side, twice over
  repeat (2) begin
    repeat (3000) @(posedge clk);
    $display(
        "%0d: outstanding at s_axi A reads %0d writes %0d, B reads %0d writes %0d; far m_axi at B AR %0d AW %0d W %0d, at A AR %0d AW %0d W %0d",
        cycle, u_a_mgr.reads_issued - u_a_mgr.reads_done,
        u_a_mgr.writes_issued - u_a_mgr.writes_done, u_b_mgr.reads_issued - u_b_mgr.reads_done,
        u_b_mgr.writes_issued - u_b_mgr.writes_done, u_b_mem.ar_count, u_b_mem.aw_count,
        u_b_mem.w_count, u_a_mem.ar_count, u_a_mem.aw_count, u_a_mem.w_count);
    if (u_a_mgr.reads_issued != AuditOutstanding || u_a_mgr.writes_issued != AuditOutstanding ||
        u_b_mgr.reads_issued != AuditOutstanding || u_b_mgr.writes_issued != AuditOutstanding) begin
      fail_test($sformatf(
                "s_axi took A %0d reads %0d writes, B %0d reads %0d writes, expected %0d of each",
                u_a_mgr.reads_issued,
                u_a_mgr.writes_issued,
                u_b_mgr.reads_issued,
                u_b_mgr.writes_issued,
                AuditOutstanding
                ));
    end
    if (u_b_mem.ar_count != AuditOutstanding || u_b_mem.aw_count != AuditOutstanding ||
        u_b_mem.w_count != AuditOutstanding || u_a_mem.ar_count != AuditOutstanding ||
        u_a_mem.aw_count != AuditOutstanding || u_a_mem.w_count != AuditOutstanding) begin
      fail_test($sformatf(
                "far m_axi ports issued B %0d AR %0d AW, A %0d AR %0d AW, expected %0d",
                u_b_mem.ar_count,
                u_b_mem.aw_count,
                u_a_mem.ar_count,
                u_a_mem.aw_count,
                AuditOutstanding
                ));
    end
  end

  // Release the responses and finish against the model
  $display("%0d: far memories release R and B", cycle);
  u_a_mem.r_gap_pct = 0;
  u_b_mem.r_gap_pct = 0;
  u_a_mem.b_gap_pct = 0;
  u_b_mem.b_gap_pct = 0;
  wait_traffic(100000);
  check_traffic();
endtask

// INCR bursts with unaligned starts at a 4 KB boundary
task automatic test_incr_4k_edge();
  random_backpressure();
  run_traffic(100000);
  if (u_a_mem.ar_count + u_a_mem.aw_count != counts["far_ar_a"] + counts["far_aw_a"] ||
      u_b_mem.ar_count + u_b_mem.aw_count != counts["far_ar_b"] + counts["far_aw_b"]) begin
    fail_test("far requests differ from the model's legal bursts");
  end
endtask

// Remote reads and writes outstanding per ID at each s_axi, and the illegal bursts taken
// while one with the same ID was outstanding
int audit_reads_out[2][256];
int audit_writes_out[2][256];
longint audit_behind_reads = 0;
longint audit_behind_writes = 0;

// Burst legality of the interface specification
function automatic bit audit_legal(logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                   logic [1:0] burst);
  logic [47:0] aligned;
  logic [47:0] last;
  if (burst == 2'd3) return 0;
  if (burst == FIXED) return len <= 15;
  if (burst == WRAP) begin
    return (len == 1 || len == 3 || len == 7 || len == 15) && (addr & ((48'd1 << size) - 1)) == 0;
  end
  aligned = (addr >> size) << size;
  last = aligned + ((48'(len) + 1) << size) - 1;
  return addr[47:12] == last[47:12];
endfunction

always @(posedge clk) begin
  if (!rst_n_a) begin
    for (int i = 0; i < 256; i++) begin
      audit_reads_out[0][i]  = 0;
      audit_writes_out[0][i] = 0;
    end
  end else begin
    if (a_s_arvalid && a_s_arready) begin
      if (!audit_legal(
              a_s_araddr, a_s_arlen, a_s_arsize, a_s_arburst
          ) && audit_reads_out[0][a_s_arid] != 0)
        audit_behind_reads++;
      audit_reads_out[0][a_s_arid]++;
    end
    if (a_s_rvalid && a_s_rready && a_s_rlast) audit_reads_out[0][a_s_rid]--;
    if (a_s_awvalid && a_s_awready) begin
      if (!audit_legal(
              a_s_awaddr, a_s_awlen, a_s_awsize, a_s_awburst
          ) && audit_writes_out[0][a_s_awid] != 0)
        audit_behind_writes++;
      audit_writes_out[0][a_s_awid]++;
    end
    if (a_s_bvalid && a_s_bready) audit_writes_out[0][a_s_bid]--;
  end
  if (!rst_n_b) begin
    for (int i = 0; i < 256; i++) begin
      audit_reads_out[1][i]  = 0;
      audit_writes_out[1][i] = 0;
    end
  end else begin
    if (b_s_arvalid && b_s_arready) begin
      if (!audit_legal(
              b_s_araddr, b_s_arlen, b_s_arsize, b_s_arburst
          ) && audit_reads_out[1][b_s_arid] != 0)
        audit_behind_reads++;
      audit_reads_out[1][b_s_arid]++;
    end
    if (b_s_rvalid && b_s_rready && b_s_rlast) audit_reads_out[1][b_s_rid]--;
    if (b_s_awvalid && b_s_awready) begin
      if (!audit_legal(
              b_s_awaddr, b_s_awlen, b_s_awsize, b_s_awburst
          ) && audit_writes_out[1][b_s_awid] != 0)
        audit_behind_writes++;
      audit_writes_out[1][b_s_awid]++;
    end
    if (b_s_bvalid && b_s_bready) audit_writes_out[1][b_s_bid]--;
  end
end

// An illegal burst behind a remote burst with the same ID
task automatic test_local_after_remote();
  reset_both();
  load_case();
  u_a_mem.latency_min = AuditSlowMin;
  u_a_mem.latency_max = AuditSlowMax;
  u_b_mem.latency_min = AuditSlowMin;
  u_b_mem.latency_max = AuditSlowMax;
  link_up_both();
  start_traffic();
  wait_traffic(100000);
  check_traffic();
  $display(
      "%0d: illegal bursts taken behind an outstanding one with the same ID: %0d reads, %0d writes",
      cycle, audit_behind_reads, audit_behind_writes);
  if (audit_behind_reads == 0 || audit_behind_writes == 0) begin
    fail_test("no illegal read or no illegal write met an outstanding burst with its ID");
  end
endtask

// Illegal bursts and bad flits at once, so that ERR_CNT sees events in the same cycle
longint audit_illegal_cycles = 0;
longint audit_double_cycles = 0;
bit audit_count_illegal = 0;

always @(posedge clk) begin
  if (audit_count_illegal && rst_n_a) begin
    if ((a_s_arvalid && a_s_arready) || (a_s_awvalid && a_s_awready)) audit_illegal_cycles++;
    if (a_s_arvalid && a_s_arready && a_s_awvalid && a_s_awready) audit_double_cycles++;
  end
end

task automatic test_err_cnt_same_cycle();
  longint start;
  longint bad_start;
  longint window;
  longint bad;
  reset_both();
  load_case();
  link_up_both();
  u_a_apb.apb_write(RETRAIN_THRESH, AuditRetrainOff);
  $display("%0d: RETRAIN_THRESH %0d at A, one flit in 3 spoiled B->A", cycle, AuditRetrainOff);
  u_ba.flit_err = 3;
  u_ba.byte_err = 5;
  start = cycle;
  bad_start = u_ba.counted_bad;
  audit_count_illegal = 1;
  start_traffic();
  wait_traffic(100000);
  audit_count_illegal = 0;
  window = cycle - start;
  bad = u_ba.counted_bad - bad_start;
  $display(
      "MEASURE err_cnt_same_cycle: %0d cycles, %0d with an illegal AR or AW taken (%0d with both), %0d bad flits at A, about %0.0f of them in a cycle with an illegal burst",
      window, audit_illegal_cycles, audit_double_cycles, bad,
      real'(bad) * real'(audit_illegal_cycles) / real'(window));

  u_a_mgr.check_done();
  u_b_mgr.check_done();
  repeat (50) @(posedge clk);
  u_a_mem.check_done();
  u_b_mem.check_done();
  check_images();
  check_flit_counters(0, 0);
  u_ba.flit_err = 0;
  u_ba.byte_err = 0;
  if (audit_double_cycles == 0) fail_test("no cycle took an illegal AR and AW together");
  if (bad == 0) fail_test("no bad flit reached A during the illegal bursts");
endtask

// Control fields after reset from random state, held while VALID is low, and zero after a
// second reset that follows traffic
task automatic test_reset_fields();
  audit_fields_on = 1;
  random_backpressure();
  u_a_mem.interleave = 1;
  u_b_mem.interleave = 1;
  run_traffic(400000);
  $display("%0d: reset both instances after the traffic", cycle);
  reset_both();
  repeat (100) @(posedge clk);
  audit_fields_on = 0;
  $display(
      "%0d: field checks with VALID low %0d, %0d against a held nonzero value, %0d against the reset value, %0d errors",
      cycle, audit_holds, audit_nonzero_holds, audit_reset_checks, audit_field_errors);
  if (audit_nonzero_holds == 0) fail_test("no field was held at a nonzero value");
  if (audit_reset_checks == 0) fail_test("no field was checked against its reset value");
endtask

// Recovered retrains do not add up to a failure, and unrecovered ones do
task automatic audit_retrain_b(int count, bit recover);
  bit ok;
  $display("%0d: spoiling %0d flits A->B for retrain %0d of B", cycle, RETRAIN_THRESH_RESET, count);
  u_ab.spoil_next = RETRAIN_THRESH_RESET;
  cov_wait_retrains("b", count, 20000, ok);
  if (!ok) return;
  wait_status("b", LINK_UP, 20000, ok);
  if (!ok) return;
  $display("%0d: B up again after retrain %0d", cycle, count);
  if (recover) repeat (AuditRecoverWait) @(posedge clk);
endtask

task automatic test_retrain_recover();
  bit ok;
  reset_both();
  load_case();
  slow_memories();
  link_up_both();
  write_reg("b", RETRAIN_LIMIT, AuditRetrainLimit);
  write_reg("b", RECOVER_FLITS, AuditRecoverFlits);
  $display("%0d: B RETRAIN_LIMIT %0d, RECOVER_FLITS %0d", cycle, AuditRetrainLimit,
           AuditRecoverFlits);
  train_rise_a = 0;
  train_rise_b = 0;
  start_traffic();

  // Retrain three times in mid-traffic, each recovered before the next
  wait (u_a_mgr.r_beats > 400 && u_b_mgr.r_beats > 400);
  for (int count = 1; count <= 3; count++) audit_retrain_b(count, 1);
  if (u_a_mgr.all_done() || u_b_mgr.all_done()) fail_test("traffic over before the last retrain");
  wait_traffic(300000);
  check_session();
  check_flit_counters(0, 3);
  expect_reg("b", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL after three recovered retrains");
  expect_reg("b", STATUS, StatusRunning, "STATUS after three recovered retrains");
  expect_reg("a", CNT_RETRAIN, 0, "CNT_RETRAIN");

  // Retrain twice more with no recovery between, which exceeds the limit of one
  audit_retrain_b(4, 0);
  $display("%0d: spoiling %0d flits A->B before B recovers", cycle, RETRAIN_THRESH_RESET);
  u_ab.spoil_next = RETRAIN_THRESH_RESET;
  wait_status("b", STATUS_FAILED_MASK, 20000, ok);
  if (ok) $display("%0d: B FAILED", cycle);
  expect_reg("b", CNT_RETRAIN, 5, "CNT_RETRAIN after the unrecovered retrains");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the unrecovered retrains");
endtask

// Zero in RETRAIN_THRESH and RECOVER_FLITS acts as one. One bad flit starts each retrain, and one
// good flit recovers it, so three retrains stay within a RETRAIN_LIMIT of one.
localparam int AuditZeroRetrains = 3;
localparam int AuditZeroWait = 200;

task automatic test_zero_settings();
  bit ok;
  reset_both();
  read_counts();
  link_up_both();
  write_reg("b", RETRAIN_THRESH, 32'h0);
  write_reg("b", RECOVER_FLITS, 32'h0);
  write_reg("b", RETRAIN_LIMIT, AuditRetrainLimit);
  $display("%0d: B RETRAIN_THRESH 0, RECOVER_FLITS 0, RETRAIN_LIMIT %0d", cycle, AuditRetrainLimit);
  for (int count = 1; count <= AuditZeroRetrains; count++) begin
    $display("%0d: spoiling one flit A->B for retrain %0d of B", cycle, count);
    u_ab.spoil_next = 1;
    cov_wait_retrains("b", count, 20000, ok);
    if (!ok) return;
    wait_status("b", LINK_UP, 20000, ok);
    if (!ok) return;
    $display("%0d: B up again after retrain %0d", cycle, count);
    repeat (AuditZeroWait) @(posedge clk);
  end
  check_flit_counters(0, AuditZeroRetrains);
  expect_reg("b", STATUS, StatusRunning, "STATUS after the retrains");
endtask

// Register reads right behind the TRAIN_EN clear that clears the link layer, and EVER_UP
// across the new session
int audit_clear_accesses = 0;

always @(posedge clk) begin
  if (rst_n_a && u_a.link.clear && a_apb_psel) audit_clear_accesses++;
end

task automatic audit_read_back(logic [11:0] addr, logic [31:0] expected, string name);
  logic [31:0] data;
  logic error;
  int waits;
  reg_access("a", addr, 0, '0, 4'hF, data, error, waits);
  if (data !== expected || error !== 1'b0 || waits != 0) begin
    fail_test($sformatf(
              "a %s near the clear: read %0h, PSLVERR %0b, %0d wait states, expected %0h",
              name,
              data,
              error,
              waits,
              expected
              ));
  end
endtask

task automatic test_apb_clear();
  logic [31:0] data;
  bit ok;
  int polls;
  reset_both();
  link_up_both();
  write_reg("a", RETRAIN_THRESH, AuditThresh);
  write_reg("a", RETRAIN_LIMIT, AuditLimit);
  write_reg("a", RECOVER_FLITS, AuditRecover);
  write_reg("a", NAK_HOLDOFF, AuditHoldoff);
  write_reg("a", RESP_WEIGHT, AuditWeight);

  // Clear TRAIN_EN and read the settings back to back
  $display("%0d: A clears TRAIN_EN and reads its registers back to back", cycle);
  write_reg("a", CTRL, 32'h0);
  audit_read_back(RETRAIN_THRESH, AuditThresh, "RETRAIN_THRESH");
  audit_read_back(RETRAIN_LIMIT, AuditLimit, "RETRAIN_LIMIT");
  audit_read_back(RECOVER_FLITS, AuditRecover, "RECOVER_FLITS");
  audit_read_back(NAK_HOLDOFF, AuditHoldoff, "NAK_HOLDOFF");
  audit_read_back(RESP_WEIGHT, AuditWeight, "RESP_WEIGHT");
  audit_read_back(CTRL, 32'h0, "CTRL");
  $display("%0d: APB cycles with PSEL high in a clear of A %0d", cycle, audit_clear_accesses);
  if (audit_clear_accesses == 0) fail_test("no APB access met the clear");
  expect_state("a", LSM_DISABLED, "after the TRAIN_EN clear");
  expect_reg("a", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL after the TRAIN_EN clear");

  // EVER_UP reads zero from the TRAIN_EN rise until LINK_UP
  write_reg("a", CTRL, TRAIN_EN);
  polls = 0;
  ok = 0;
  while (!ok && polls < 20000) begin
    read_reg("a", STATUS, data);
    polls++;
    if ((data & LINK_UP) != 0) ok = 1;
    else if ((data & STATUS_EVER_UP_MASK) != 0) begin
      fail_test($sformatf("a STATUS %0h: EVER_UP before LINK_UP in the new session", data));
      break;
    end
  end
  if (!ok) fail_test("A never came up again");
  $display("%0d: A up again after %0d STATUS reads", cycle, polls);
  wait_status("b", LINK_UP, 20000, ok);
  expect_reg("a", STATUS, StatusRunning, "STATUS in the new session");
  expect_reg("b", STATUS, StatusRunning, "STATUS in the new session");
  expect_reg("b", CNT_PEER_RESET, 1, "CNT_PEER_RESET");
  expect_reg("a", CNT_PEER_RESET, 0, "CNT_PEER_RESET");
endtask

// Flit format on the transmit pins, decoded from the interface specification. Direction 0 is
// what A transmits and 1 what B transmits. Every request, W beat, R beat and B response in the
// slot stream of new DATA flits is compared with the model's files, and every header and slot
// with the bit rules of the flit and message formats.
localparam int WireFlitBytes = 256;
localparam int WireHalfBytes = 128;
localparam int WireSlots = 15;
localparam int WireRowSlots = 8;
localparam int WireSeqSpace = 1024;
localparam int WireCreditChannels = 5;
localparam logic [2:0] WireTagPad = 3'd0;
localparam logic [2:0] WireTagAw = 3'd1;
localparam logic [2:0] WireTagW = 3'd2;
localparam logic [2:0] WireTagAr = 3'd3;
localparam logic [2:0] WireTagR = 3'd4;
localparam logic [2:0] WireTagB = 3'd5;
localparam logic [1:0] WireRun = 2'd2;

typedef struct {
  logic [1023:0] data;
  logic [1:0]    resp;
  logic          last;
} audit_r_beat_t;

typedef struct {
  logic [127:0]  strb;
  logic [1023:0] data;
  logic          last;
} audit_w_beat_t;

bit wire_on = 0;
int wire_format_errors = 0;

// Expected traffic per direction
req_t wire_ar_exp[2][$];
req_t wire_aw_exp[2][$];
audit_w_beat_t wire_w_exp[2][$];
audit_r_beat_t wire_r_exp[2][256][$];
logic [1:0] wire_b_exp[2][256][$];

// Flit assembly, which the settings tests use as well
bit wire_aligned[2];
bit wire_half[2];
longint wire_half0_cycle[2];
logic [7:0] wire_bytes[2][WireFlitBytes];

// Header history
bit wire_prev_run[2];
int wire_prev_credit[2];
int wire_next_seq[2];
longint wire_flits[2];
longint wire_data_flits[2];
longint wire_resent[2];
longint wire_null_flits[2];

// Slot stream parse state
logic [2:0] wire_tag[2];
int wire_beats[2];
int wire_beat[2];
int wire_slot[2];
logic [3:0] wire_full[2];
logic [7:0] wire_resps[2];
logic wire_last[2];
logic [7:0] wire_id[2];
logic [127:0] wire_strb[2];
logic [1023:0] wire_data[2];
logic [7:0] wire_row_tags[2];
longint wire_messages[2][8];

function automatic void wire_fail(int dir, string message);
  wire_format_errors++;
  if (wire_format_errors <= 20)
    fail_test($sformatf("wire %s: %s", dir == 0 ? "A->B" : "B->A", message));
endfunction

// Copy the expectations that the BFMs loaded before they consume them
task automatic wire_load();
  for (int dir = 0; dir < 2; dir++) begin
    for (int id = 0; id < 256; id++) begin
      wire_r_exp[dir][id].delete();
      wire_b_exp[dir][id].delete();
    end
    wire_ar_exp[dir].delete();
    wire_aw_exp[dir].delete();
    wire_w_exp[dir].delete();
    wire_aligned[dir] = 0;
    wire_prev_run[dir] = 0;
    wire_next_seq[dir] = 0;
    wire_tag[dir] = WireTagPad;
    wire_row_tags[dir] = '0;
  end

  // Requests from A's s_axi travel A->B, and so do the responses to B's requests
  foreach (u_b_mem.ar_expect[i]) wire_ar_exp[0].push_back(u_b_mem.ar_expect[i]);
  foreach (u_b_mem.aw_expect[i]) wire_aw_exp[0].push_back(u_b_mem.aw_expect[i]);
  foreach (u_b_mem.w_expect[i]) begin
    wire_w_exp[0].push_back('{u_b_mem.w_expect[i].strb, u_b_mem.w_expect[i].data,
                            u_b_mem.w_expect[i].last});
  end
  foreach (u_a_mem.ar_expect[i]) wire_ar_exp[1].push_back(u_a_mem.ar_expect[i]);
  foreach (u_a_mem.aw_expect[i]) wire_aw_exp[1].push_back(u_a_mem.aw_expect[i]);
  foreach (u_a_mem.w_expect[i]) begin
    wire_w_exp[1].push_back('{u_a_mem.w_expect[i].strb, u_a_mem.w_expect[i].data,
                            u_a_mem.w_expect[i].last});
  end
  foreach (u_b_mgr.ar_queue[i]) begin
    req_t req;
    int   tag;
    req = u_b_mgr.ar_queue[i];
    tag = req.tag;
    if (!audit_legal(req.addr, req.len, req.size, req.burst)) continue;
    for (int beat = 0; beat < u_b_mgr.exp_beats[tag]; beat++) begin
      wire_r_exp[0][req.id].push_back('{u_b_mgr.exp_data[u_b_mgr.exp_base[tag]+beat],
                                      u_b_mgr.exp_rresp[u_b_mgr.exp_base[tag]+beat],
                                      beat == u_b_mgr.exp_beats[tag] - 1});
    end
  end
  foreach (u_a_mgr.ar_queue[i]) begin
    req_t req;
    int   tag;
    req = u_a_mgr.ar_queue[i];
    tag = req.tag;
    if (!audit_legal(req.addr, req.len, req.size, req.burst)) continue;
    for (int beat = 0; beat < u_a_mgr.exp_beats[tag]; beat++) begin
      wire_r_exp[1][req.id].push_back('{u_a_mgr.exp_data[u_a_mgr.exp_base[tag]+beat],
                                      u_a_mgr.exp_rresp[u_a_mgr.exp_base[tag]+beat],
                                      beat == u_a_mgr.exp_beats[tag] - 1});
    end
  end
  foreach (u_b_mgr.aw_queue[i]) begin
    req_t req;
    req = u_b_mgr.aw_queue[i];
    if (audit_legal(req.addr, req.len, req.size, req.burst)) begin
      wire_b_exp[0][req.id].push_back(u_b_mgr.exp_bresp[req.tag]);
    end
  end
  foreach (u_a_mgr.aw_queue[i]) begin
    req_t req;
    req = u_a_mgr.aw_queue[i];
    if (audit_legal(req.addr, req.len, req.size, req.burst)) begin
      wire_b_exp[1][req.id].push_back(u_a_mgr.exp_bresp[req.tag]);
    end
  end
  $display("%0d: wire check loaded A->B %0d AR %0d AW %0d W beats, B->A %0d AR %0d AW %0d W beats",
           cycle, wire_ar_exp[0].size(), wire_aw_exp[0].size(), wire_w_exp[0].size(),
           wire_ar_exp[1].size(), wire_aw_exp[1].size(), wire_w_exp[1].size());
endtask

function automatic logic [127:0] wire_slot_bits(int dir, int slot);
  logic [127:0] value;
  for (int j = 0; j < 16; j++) value[8*j+:8] = wire_bytes[dir][6+16*slot+j];
  return value;
endfunction

function automatic void wire_request(int dir, logic [127:0] slot, bit write);
  req_t want;
  req_t seen;
  seen.id = slot[10:3];
  seen.addr = slot[58:11];
  seen.len = slot[66:59];
  seen.size = slot[69:67];
  seen.burst = slot[71:70];
  seen.lock = slot[72];
  seen.cache = slot[76:73];
  seen.prot = slot[79:77];
  seen.qos = slot[83:80];
  seen.region = slot[87:84];
  if (slot[127:88] != '0)
    wire_fail(dir, $sformatf("request slot with nonzero bits 127:88 %0h", slot));
  if (write ? wire_aw_exp[dir].size() == 0 : wire_ar_exp[dir].size() == 0) begin
    wire_fail(dir, $sformatf(
              "%s slot ID %0h addr %0h with none expected", write ? "AW" : "AR", seen.id, seen.addr
              ));
    return;
  end
  want = write ? wire_aw_exp[dir].pop_front() : wire_ar_exp[dir].pop_front();
  if ({seen.id, seen.addr, seen.len, seen.size, seen.burst, seen.lock, seen.cache, seen.prot,
       seen.qos, seen.region} !== {want.id, want.addr, want.len, want.size, want.burst,
                                   want.lock, want.cache, want.prot, want.qos, want.region}) begin
    wire_fail(dir, $sformatf(
              "%s slot %0h: expected ID %0h addr %0h len %0d size %0d burst %0d attr %h",
              write ? "AW" : "AR",
              slot,
              want.id,
              want.addr,
              want.len,
              want.size,
              want.burst,
              {
                want.lock, want.cache, want.prot, want.qos, want.region
              }
              ));
  end
endfunction

// Check one whole beat of an R or W message
function automatic void wire_beat_done(int dir);
  bit final_beat;
  final_beat = wire_beat[dir] == wire_beats[dir] - 1;
  if (wire_tag[dir] == WireTagR) begin
    audit_r_beat_t want;
    if (wire_r_exp[dir][wire_id[dir]].size() == 0) begin
      wire_fail(dir, $sformatf("R beat with ID %0h and none expected", wire_id[dir]));
      return;
    end
    want = wire_r_exp[dir][wire_id[dir]].pop_front();
    if (wire_data[dir] !== want.data || wire_resps[dir][2*wire_beat[dir]+:2] !== want.resp) begin
      wire_fail(dir, $sformatf(
                "R ID %0h beat %0d of %0d: expected resp %0d data %s, seen resp %0d data %s",
                wire_id[dir],
                wire_beat[dir],
                wire_beats[dir],
                want.resp,
                hex_head(
                    want.data
                ),
                wire_resps[dir][2*wire_beat[dir]+:2],
                hex_head(
                    wire_data[dir]
                )
                ));
    end
    if (final_beat ? wire_last[dir] !== want.last : want.last) begin
      wire_fail(dir, $sformatf(
                "R ID %0h message of %0d beats: last flag %0b at beat %0d, RLAST %0b",
                wire_id[dir],
                wire_beats[dir],
                wire_last[dir],
                wire_beat[dir],
                want.last
                ));
    end
  end else begin
    audit_w_beat_t want;
    logic [1023:0] mask;
    if (wire_w_exp[dir].size() == 0) begin
      wire_fail(dir, "W beat with none expected");
      return;
    end
    want = wire_w_exp[dir].pop_front();
    for (int lane = 0; lane < 128; lane++) mask[8*lane+:8] = {8{want.strb[lane]}};
    if (wire_strb[dir] !== want.strb || (wire_data[dir] & mask) !== (want.data & mask)) begin
      wire_fail(dir, $sformatf(
                "W beat: expected strobes %0h data %s, seen strobes %0h data %s",
                want.strb,
                hex_head(
                    want.data & mask
                ),
                wire_strb[dir],
                hex_head(
                    wire_data[dir] & mask
                )
                ));
    end
    if (final_beat ? wire_last[dir] !== want.last : want.last) begin
      wire_fail(dir, $sformatf(
                "W message of %0d beats: last flag %0b at beat %0d, WLAST %0b",
                wire_beats[dir],
                wire_last[dir],
                wire_beat[dir],
                want.last
                ));
    end
  end
  wire_beat[dir]++;
  wire_slot[dir] = 0;
  wire_strb[dir] = '1;
  if (final_beat) wire_tag[dir] = WireTagPad;
endfunction

// Take one slot of the stream: a message header, PAD, or the next slot of an open message
function automatic void wire_take_slot(int dir, int index, logic [127:0] slot);
  logic [2:0] tag;
  if (index == 0 || index == WireRowSlots) wire_row_tags[dir] = '0;

  // Continue an open R or W message
  if (wire_tag[dir] == WireTagR || wire_tag[dir] == WireTagW) begin
    bit strobe_slot;
    strobe_slot = wire_tag[dir] == WireTagW && !wire_full[dir][wire_beat[dir]];
    if (strobe_slot && wire_slot[dir] == 0) begin
      wire_strb[dir] = slot;
    end else begin
      int data_slot;
      data_slot = wire_slot[dir] - int'(strobe_slot);
      wire_data[dir][128*data_slot+:128] = slot;
    end
    wire_slot[dir]++;
    if (wire_slot[dir] == 8 + int'(strobe_slot)) wire_beat_done(dir);
    return;
  end

  // Start a message
  tag = slot[2:0];
  wire_messages[dir][tag]++;
  if (tag != WireTagPad) begin
    if (wire_row_tags[dir][tag])
      wire_fail(dir, $sformatf("two headers of tag %0d in one row", tag));
    wire_row_tags[dir][tag] = 1'b1;
  end
  case (tag)
    WireTagPad: if (slot != '0) wire_fail(dir, $sformatf("PAD slot %0h is not all zero", slot));
    WireTagAw: wire_request(dir, slot, 1);
    WireTagAr: wire_request(dir, slot, 0);
    WireTagB: begin
      if (slot[127:13] != '0)
        wire_fail(dir, $sformatf("B slot with nonzero bits 127:13 %0h", slot));
      if (wire_b_exp[dir][slot[10:3]].size() == 0) begin
        wire_fail(dir, $sformatf("B slot ID %0h with none expected", slot[10:3]));
      end else begin
        logic [1:0] want;
        want = wire_b_exp[dir][slot[10:3]].pop_front();
        if (slot[12:11] !== want) begin
          wire_fail(dir, $sformatf(
                    "B slot ID %0h: expected resp %0d, seen %0d", slot[10:3], want, slot[12:11]));
        end
      end
    end
    WireTagR: begin
      wire_tag[dir] = WireTagR;
      wire_id[dir] = slot[10:3];
      wire_beats[dir] = int'(slot[12:11]) + 1;
      wire_resps[dir] = slot[20:13];
      wire_last[dir] = slot[21];
      wire_beat[dir] = 0;
      wire_slot[dir] = 0;
      if (slot[127:22] != '0)
        wire_fail(dir, $sformatf("R header with nonzero bits 127:22 %0h", slot));
      if (wire_beats[dir] < 4 && (slot[20:13] >> (2 * wire_beats[dir])) != '0) begin
        wire_fail(dir, $sformatf(
                  "R header %0h: resp bits beyond its %0d beats", slot, wire_beats[dir]));
      end
    end
    WireTagW: begin
      wire_tag[dir]   = WireTagW;
      wire_beats[dir] = int'(slot[4:3]) + 1;
      wire_full[dir]  = slot[8:5];
      wire_last[dir]  = slot[9];
      wire_beat[dir]  = 0;
      wire_slot[dir]  = 0;
      wire_strb[dir]  = '1;
      if (slot[127:10] != '0)
        wire_fail(dir, $sformatf("W header with nonzero bits 127:10 %0h", slot));
      if (wire_beats[dir] < 4 && (slot[8:5] >> wire_beats[dir]) != '0) begin
        wire_fail(dir, $sformatf(
                  "W header %0h: full bits beyond its %0d beats", slot, wire_beats[dir]));
      end
    end
    default: wire_fail(dir, $sformatf("slot with reserved tag %0d", tag));
  endcase
endfunction

// Check one whole flit as transmitted
function automatic void wire_flit(int dir);
  logic [47:0] header;
  bit data_flit;
  logic [1:0] link_state;
  int seq;
  int credit;
  for (int k = 0; k < 6; k++) header[8*k+:8] = wire_bytes[dir][k];
  data_flit = header[0];
  link_state = header[2:1];
  seq = int'(header[12:3]);
  credit = int'(header[37:35]);
  wire_flits[dir]++;

  // Header fields
  if (link_state == 2'd3) wire_fail(dir, "header with the reserved link_state 3");
  if (credit >= WireCreditChannels) wire_fail(dir, $sformatf("header with credit_ch %0d", credit));
  if (!header[23] && header[34:24] != '0) begin
    wire_fail(dir, $sformatf("header %0h: nak_mode or nak_seq set without nak_valid", header));
  end
  if (link_state == WireRun && wire_prev_run[dir] &&
      credit != (wire_prev_credit[dir] + 1) % WireCreditChannels) begin
    wire_fail(dir, $sformatf("credit_ch %0d after %0d", credit, wire_prev_credit[dir]));
  end
  wire_prev_run[dir] = link_state == WireRun;
  wire_prev_credit[dir] = credit;

  // NULL flits carry zero slots
  if (!data_flit) begin
    wire_null_flits[dir]++;
    for (int i = 6; i < 6 + 16 * WireSlots; i++) begin
      if (wire_bytes[dir][i] != '0) begin
        wire_fail(dir, $sformatf("NULL flit with nonzero payload byte %0d", i));
        break;
      end
    end
    return;
  end

  // DATA flits only in RUN, each new one next in sequence, resends skipped
  if (link_state != WireRun) wire_fail(dir, $sformatf("DATA flit with link_state %0d", link_state));
  if (seq != wire_next_seq[dir]) begin
    if ((wire_next_seq[dir] - seq + WireSeqSpace) % WireSeqSpace < WireSeqSpace / 2) begin
      wire_resent[dir]++;
    end else begin
      wire_fail(dir, $sformatf("DATA flit %0d, expected %0d", seq, wire_next_seq[dir]));
    end
    return;
  end
  wire_next_seq[dir] = (wire_next_seq[dir] + 1) % WireSeqSpace;
  wire_data_flits[dir]++;
  for (int slot = 0; slot < WireSlots; slot++) wire_take_slot(dir, slot, wire_slot_bits(dir, slot));
endfunction

// Assemble flits from the lane words: byte b of a half is byte b/8 of lane b mod 8. Return 1
// when the second half of a flit is in.
function automatic bit wire_half_in(int dir, logic valid, logic sos, logic [1023:0] data);
  if (!valid) begin
    wire_aligned[dir] = 0;
    return 0;
  end
  if (sos) begin
    wire_aligned[dir] = 1;
    wire_half[dir] = 0;
  end
  if (!wire_aligned[dir]) return 0;
  if (!wire_half[dir]) wire_half0_cycle[dir] = cycle;
  for (int b = 0; b < WireHalfBytes; b++) begin
    wire_bytes[dir][WireHalfBytes*int'(wire_half[dir])+b] = data[128*(b%8)+8*(b/8)+:8];
  end
  wire_half[dir] = !wire_half[dir];
  return !wire_half[dir];
endfunction

always @(posedge clk) begin
  if (wire_on) begin
    if (wire_half_in(0, rst_n_a && a_phy_tx_valid, a_phy_tx_sos, a_phy_tx_data)) wire_flit(0);
    if (wire_half_in(1, rst_n_b && b_phy_tx_valid, b_phy_tx_sos, b_phy_tx_data)) wire_flit(1);
  end
end

// Random traffic on a clean channel, every flit decoded on the transmit pins
task automatic test_wire_format();
  random_backpressure();
  u_a_mem.interleave = 1;
  u_b_mem.interleave = 1;
  u_a_mem.b_reorder  = 1;
  u_b_mem.b_reorder  = 1;
  reset_both();
  load_case();
  wire_load();
  wire_on = 1;
  link_up_both();
  start_traffic();
  wait_traffic(400000);
  check_traffic();
  repeat (200) @(posedge clk);
  wire_on = 0;

  // Everything expected went over the wire
  for (int dir = 0; dir < 2; dir++) begin
    int r_left;
    int b_left;
    r_left = 0;
    b_left = 0;
    for (int id = 0; id < 256; id++) begin
      r_left += wire_r_exp[dir][id].size();
      b_left += wire_b_exp[dir][id].size();
    end
    $display(
        "MEASURE wire_format %s: %0d flits, %0d NULL, %0d new DATA, %0d resent; messages PAD %0d AW %0d W %0d AR %0d R %0d B %0d; left AR %0d AW %0d W %0d R %0d B %0d",
        dir == 0 ? "A->B" : "B->A", wire_flits[dir], wire_null_flits[dir], wire_data_flits[dir],
        wire_resent[dir], wire_messages[dir][WireTagPad], wire_messages[dir][WireTagAw],
        wire_messages[dir][WireTagW], wire_messages[dir][WireTagAr], wire_messages[dir][WireTagR],
        wire_messages[dir][WireTagB], wire_ar_exp[dir].size(), wire_aw_exp[dir].size(),
        wire_w_exp[dir].size(), r_left, b_left);
    if (wire_ar_exp[dir].size() + wire_aw_exp[dir].size() + wire_w_exp[dir].size() + r_left +
        b_left != 0) begin
      wire_fail(dir, "expected traffic never seen in the slot stream");
    end
    if (wire_tag[dir] != WireTagPad) wire_fail(dir, "slot stream ends inside a message");
  end
  if (wire_data_flits[0] == 0 || wire_data_flits[1] == 0) fail_test("no DATA flit decoded");
endtask

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "axi_attributes": test_axi_attributes();
    "outstanding_64": test_outstanding_64();
    "incr_4k_edge": test_incr_4k_edge();
    "local_after_remote": test_local_after_remote();
    "err_cnt_same_cycle": test_err_cnt_same_cycle();
    "reset_fields": test_reset_fields();
    "retrain_recover": test_retrain_recover();
    "apb_clear": test_apb_clear();
    "wire_format": test_wire_format();
    "zero_settings": test_zero_settings();
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
