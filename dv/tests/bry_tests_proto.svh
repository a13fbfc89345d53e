// Message rule tests

// Message tags and AR slot fields of the interface specification
localparam logic [2:0] TagAr = 3'd3;
localparam logic [2:0] TagReserved6 = 3'd6;
localparam logic [2:0] TagReserved7 = 3'd7;
localparam int SlotBits = 128;
localparam int RowSlotCount = 8;

// Requests of an injected flit use addresses no model case uses
localparam logic [47:0] InjectBase = 48'h7000_0000_0000;
localparam logic [7:0] InjectRegion = InjectBase[47:40];

// Cycles of an idle packer before a flit is injected
localparam int PackerIdleCycles = 64;

// The link layer clears this many cycles after a malformed flit is released
localparam int ClearAfterRelease = 6;

typedef logic [RowSlotCount-1:0][SlotBits-1:0] tb_row_t;

// Rows forced onto A's packer output, static because a force cannot name an
// automatic variable
tb_row_t inject_row0 = '0;
tb_row_t inject_row1 = '0;

// Requests of the injected flit seen at B's m_axi
bit inject_watch = 0;

always @(posedge clk) begin
  if (inject_watch && rst_n_b && b_m_arvalid && b_m_araddr[47:40] == InjectRegion) begin
    fail_test($sformatf("B m_axi presented injected AR ID %0h addr %0h", b_m_arid, b_m_araddr));
  end
  if (inject_watch && rst_n_b && b_m_awvalid && b_m_awaddr[47:40] == InjectRegion) begin
    fail_test($sformatf("B m_axi presented AW ID %0h addr %0h", b_m_awid, b_m_awaddr));
  end
end

// Release of the injected flit at B, and the clear that follows
logic [SlotBits-1:0] inject_first_slot = '0;
longint inject_release_at = 0;
longint inject_clear_at = 0;

always @(posedge clk) begin
  if (inject_watch && rst_n_b && inject_release_at == 0 && u_b.rx_release.valid &&
      u_b.rx_release.slots[0] == inject_first_slot) begin
    inject_release_at = cycle;
  end
  if (inject_watch && rst_n_b && inject_release_at != 0 && inject_clear_at == 0 && u_b.link.clear)
  begin
    inject_clear_at = cycle;
  end
end

// Build an AR header slot, one beat of 128 bytes
function automatic logic [SlotBits-1:0] ar_slot(logic [7:0] id, logic [47:0] addr);
  logic [SlotBits-1:0] slot;
  slot = '0;
  slot[2:0] = TagAr;
  slot[10:3] = id;
  slot[58:11] = addr;
  slot[66:59] = 8'd0;
  slot[69:67] = 3'd7;
  slot[71:70] = INCR;
  return slot;
endfunction

function automatic logic [SlotBits-1:0] reserved_slot(logic [2:0] tag);
  logic [SlotBits-1:0] slot;
  slot = '0;
  slot[2:0] = tag;
  slot[10:3] = 8'hC3;
  return slot;
endfunction

function automatic bit packer_idle();
  return !u_a.u_pack.out_row1 && u_a.u_pack.row0_ready == '0;
endfunction

// Wait until A's packer has had nothing to send for a while
task automatic wait_packer_idle(longint limit);
  longint start;
  int idle;
  start = cycle;
  idle  = 0;
  while (idle < PackerIdleCycles) begin
    @(posedge clk);
    idle = packer_idle() ? idle + 1 : 0;
    if (cycle - start > limit) begin
      fail_test($sformatf("A's packer never idle for %0d cycles", PackerIdleCycles));
      return;
    end
  end
endtask

// Hand one flit to A's replay unit in place of the packer, so that A numbers
// it and protects it like any other DATA flit
task automatic inject_flit(tb_row_t row0, tb_row_t row1);
  longint start;
  inject_row0 = row0;
  inject_row1 = row1;
  start = cycle;
  do begin
    @(negedge clk);
    if (cycle - start > 4000) begin
      fail_test("the replay unit never offered a slot for a new flit");
      return;
    end
  end while (!(u_a.u_replay.new_ok && packer_idle()));

  force u_a.payload.valid = 1'b1;
  force u_a.payload.row = 1'b0;
  force u_a.payload.slots = inject_row0;
  @(negedge clk);
  if (!packer_idle()) fail_test("A's packer had a flit ready during the injection");
  force u_a.payload.row = 1'b1;
  force u_a.payload.slots = inject_row1;
  @(negedge clk);
  release u_a.payload.valid;
  release u_a.payload.row;
  release u_a.payload.slots;
  $display("%0d: injected one flit at A's packer output", cycle);
endtask

// Wait until B's s_axi has taken every request and W beat of the old session
task automatic wait_b_presented(longint limit);
  longint start;
  start = cycle;
  while ((u_b_mgr.ar_queue.size() != 0 && u_b_mgr.ar_queue[0].phase == 0) ||
         (u_b_mgr.aw_queue.size() != 0 && u_b_mgr.aw_queue[0].phase == 0) ||
         (u_b_mgr.w_queue.size() != 0 && u_b_mgr.w_queue[0].phase == 0)) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail_test("B's s_axi never took its requests");
      return;
    end
  end
endtask

// Wait until A's m_axi has nothing issued or presented
task automatic wait_a_memory_idle(longint limit);
  longint start;
  int quiet;
  start = cycle;
  quiet = 0;
  while (quiet < 100) begin
    @(posedge clk);
    if (a_m_arvalid || a_m_awvalid || a_m_wvalid || u_a_mem.reads.size() != 0 ||
        u_a_mem.writes.size() != 0 || u_a_mem.b_list.size() != 0) begin
      quiet = 0;
    end else begin
      quiet++;
    end
    if (cycle - start > limit) begin
      fail_test("A m_axi still busy with the old session");
      return;
    end
  end
endtask

// A malformed flit from A fails the link at B, and software brings it back
task automatic test_proto_error(string variant);
  tb_row_t row0;
  tb_row_t row1;
  int open_b;
  int slverr_b;
  bit ok;
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  slow_memories();
  zero_slverr_watch = 1;
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  u_b_mgr.accept_slverr = 1;

  // Hold B's requests at A's m_axi, so that A has nothing to send
  u_a_mem.ar_ready_pct = 0;
  u_a_mem.aw_ready_pct = 0;
  u_a_mem.w_ready_pct = 0;
  link_up_both();
  start_traffic();

  // A's requests complete and B's wait at A
  wait_phase("a", 0, 20000, "A's requests before the injection");
  wait_b_presented(20000);
  wait_packer_idle(20000);
  open_b = open_in_phase("b", 0);
  report_outstanding("b");
  if (open_b == 0) fail_test("B had nothing outstanding before the injection");
  if (reads_outstanding("b") == 0 || outstanding_writes("b") == 0) begin
    fail_test("B needs reads and writes outstanding before the injection");
  end

  // Build the malformed flit. Its requests must never reach B's m_axi.
  row0 = '0;
  row1 = '0;
  row0[0] = ar_slot(8'hA5, InjectBase);
  if (variant == "reserved") begin
    row0[1] = reserved_slot(TagReserved6);
    row0[5] = reserved_slot(TagReserved7);
  end else begin
    row0[1] = ar_slot(8'hA6, InjectBase + 48'h1000);
  end
  row1[0] = ar_slot(8'hA7, InjectBase + 48'h2000);
  inject_first_slot = row0[0];
  inject_watch = 1;
  stale_m_watch_b = 1;
  inject_flit(row0, row1);

  // B counts one protocol error and fails
  wait_status("b", STATUS_FAILED, 4000, ok);
  strict_b = cycle + longint'(ClearMargin);
  if (ok) $display("%0d: B reached FAILED", cycle);
  $display("%0d: B released the malformed flit in cycle %0d and cleared in cycle %0d", cycle,
           inject_release_at, inject_clear_at);
  if (inject_release_at == 0) begin
    fail_test("B never released the injected flit");
  end else if (inject_clear_at - inject_release_at != longint'(ClearAfterRelease)) begin
    fail_test($sformatf(
              "B cleared %0d cycles after the release, expected %0d",
              inject_clear_at - inject_release_at,
              ClearAfterRelease
              ));
  end
  expect_reg("b", CNT_PROTO_ERR, 1, "CNT_PROTO_ERR");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
  expect_reg("b", ERR_CNT, 2, "ERR_CNT");
  expect_reg("a", CNT_PROTO_ERR, 0, "CNT_PROTO_ERR");

  // B's outstanding transactions complete with SLVERR
  wait_phase("b", 0, 20000, "old session");
  slverr_b = u_b_mgr.slverr_reads + u_b_mgr.slverr_writes;
  $display("%0d: B completed %0d reads and %0d writes with SLVERR, %0d were outstanding", cycle,
           u_b_mgr.slverr_reads, u_b_mgr.slverr_writes, open_b);
  if (slverr_b != open_b) begin
    fail_test($sformatf("%0d of %0d outstanding transactions ended in SLVERR", slverr_b, open_b));
  end

  // Requests while FAILED complete at once
  u_b_mgr.phase_limit = 1;
  wait_phase("b", 1, 400, "requests while FAILED");
  expect_state("b", StateFailed, "after its requests");

  // Software clears TRAIN_EN on B and sets it again
  u_a_mem.ar_ready_pct = 100;
  u_a_mem.aw_ready_pct = 100;
  u_a_mem.w_ready_pct  = 100;
  write_reg("b", CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("b", StateDisabled, "after the TRAIN_EN clear");
  relink_both(60000);
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);
  expect_reg("a", CNT_PEER_RESET, 1, "CNT_PEER_RESET");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_PEER_RESET, 0, "CNT_PEER_RESET");

  // A's manager finishes what it issued before the peer reset
  wait_a_memory_idle(20000);
  stale_m_watch_b = 0;

  // New traffic both ways
  load_new_session();
  open_session();
  $display("%0d: new session opened", cycle);
  wait_traffic(200000);
  check_session();
  report_loss(test_name);
  expect_reg("a", CNT_PROTO_ERR, 0, "CNT_PROTO_ERR at the end");
  expect_reg("b", CNT_PROTO_ERR, 1, "CNT_PROTO_ERR at the end");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL at the end");
  inject_watch = 0;
endtask

// Run this group's tests
initial begin
  logic ran;
  test_groups++;
  wait (test_go);
  ran = 1'b1;
  case (test_name)
    "proto_rsvd_tag": test_proto_error("reserved");
    "proto_tag_twice": test_proto_error("twice");
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
