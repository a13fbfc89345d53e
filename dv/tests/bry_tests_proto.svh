// Message rule and replay protocol error tests

// Message tags and AR slot fields of the interface specification
localparam logic [2:0] TagAw = 3'd1;
localparam logic [2:0] TagAr = 3'd3;
localparam logic [2:0] TagB = 3'd5;
localparam logic [2:0] TagReserved6 = 3'd6;
localparam logic [2:0] TagReserved7 = 3'd7;
localparam int SlotBits = 128;
localparam int RowSlotCount = 8;

// Requests of an injected flit use addresses no model case uses
localparam logic [47:0] InjectBase = 48'h7000_0000_0000;
localparam logic [7:0] InjectRegion = InjectBase[47:40];

// Injected B responses use IDs 0xB0 to 0xBF, which no model case uses
localparam logic [3:0] InjectBIdHigh = 4'hB;

// Cycles of an idle packer before a flit is injected
localparam int PackerIdleCycles = 64;

// The link layer clears this many cycles after a malformed flit is released
localparam int ClearAfterRelease = 6;

// A flit takes two cycles on the wire
localparam int FlitCycles = 2;

// Header fields of the ack and NAK state
localparam int HdrAckLsb = 13;
localparam int HdrNakValidBit = 23;
localparam int HdrNakModeBit = 24;
localparam int HdrNakSeqLsb = 25;
localparam int HdrSeqBits = 10;
localparam logic [47:0] AckNakMask = 48'h7_FFFF_E000;

// A header reaches the replay unit at most 9 cycles after it is on
// phy_rx_data. The replay unit's protocol error fails the link as a malformed
// flit does, so the clear may follow it by as long as a malformed flit takes.
localparam int HeaderToReplay = 9;
localparam int ReplayErrorClear = HeaderToReplay + ClearAfterRelease;

// A forged sequence lies this far past B's next one. B sends at most one flit
// every two cycles, 44 in the channel's one-way delay, so it is still unsent
// when the header arrives, and it stays below half the sequence space.
localparam int BadSeqLead = 128;

// At arrival the forged sequence must still lead B's transmitter by this much,
// which covers the flits inside B's transmit pipeline
localparam int ArrivalLead = 8;

// A stale NAK names the flit this far behind B's oldest held flit
localparam int StaleLag = 4;

typedef logic [RowSlotCount-1:0][SlotBits-1:0] tb_row_t;

// Rows forced onto A's packer output, static because a force cannot name an
// automatic variable
tb_row_t inject_row0 = '0;
tb_row_t inject_row1 = '0;

// Requests and responses of the injected flits seen at B
bit inject_watch = 0;

always @(posedge clk) begin
  if (inject_watch && rst_n_b && b_m_arvalid && b_m_araddr[47:40] == InjectRegion) begin
    fail_test($sformatf("B m_axi presented injected AR ID %0h addr %0h", b_m_arid, b_m_araddr));
  end
  if (inject_watch && rst_n_b && b_m_awvalid && b_m_awaddr[47:40] == InjectRegion) begin
    fail_test($sformatf("B m_axi presented AW ID %0h addr %0h", b_m_awid, b_m_awaddr));
  end
  if (inject_watch && rst_n_b && b_s_bvalid && b_s_bid[7:4] == InjectBIdHigh) begin
    fail_test($sformatf("B s_axi presented injected B ID %0h resp %0d", b_s_bid, b_s_bresp));
  end
end

// Release of the injected flits at B, and the clear that follows
logic [SlotBits-1:0] inject_first_slot = '0;
logic [SlotBits-1:0] follow_first_slot = '0;
longint inject_release_at = 0;
longint follow_release_at = 0;
longint inject_clear_at = 0;
int inject_seq = -1;
int follow_seq = -1;

always @(posedge clk) begin
  if (inject_watch && rst_n_b && inject_release_at == 0 && u_b.rx_release.valid &&
      u_b.rx_release.slots[0] == inject_first_slot) begin
    inject_release_at = cycle;
    inject_seq = int'(u_b.rx_release.seq);
  end
  if (inject_watch && rst_n_b && follow_first_slot != '0 && follow_release_at == 0 &&
      u_b.rx_release.valid && u_b.rx_release.slots[0] == follow_first_slot) begin
    follow_release_at = cycle;
    follow_seq = int'(u_b.rx_release.seq);
  end
  if (inject_watch && rst_n_b && inject_release_at != 0 && inject_clear_at == 0 && u_b.link.clear)
  begin
    inject_clear_at = cycle;
  end
end

// Arrival of the forged header at B, and the clear that follows
bit forge_watch = 0;
longint forged_rx_at = 0;
int forged_rx_next = -1;
longint replay_clear_at = 0;

int forged_errors_before = 0;

// Headers reach the transmitter every other cycle, so the error count is steady one cycle before
// and one cycle after the forged header
always @(posedge clk) begin
  if (forge_watch && rst_n_b && forged_rx_at == 0 && u_ab.forged_at >= 0 && ab_hdr_valid &&
      ab_hdr == u_ab.forged_header) begin
    forged_rx_at   = cycle;
    forged_rx_next = u_ba.next_seq;
  end else if (forge_watch && forged_rx_at == 0) begin
    forged_errors_before = u_ba.order_errors;
  end
  if (forge_watch && forged_rx_at != 0 && cycle == forged_rx_at + 1) begin
    provoked_wire_errors = u_ba.order_errors - forged_errors_before;
  end
  if (forge_watch && rst_n_b && forged_rx_at != 0 && replay_clear_at == 0 && u_b.link.clear) begin
    replay_clear_at = cycle;
  end
end

// Build an AW or AR header slot, one beat of 128 bytes
function automatic logic [SlotBits-1:0] ax_slot(logic [2:0] tag, logic [7:0] id, logic [47:0] addr);
  logic [SlotBits-1:0] slot;
  slot = '0;
  slot[2:0] = tag;
  slot[10:3] = id;
  slot[58:11] = addr;
  slot[66:59] = 8'd0;
  slot[69:67] = 3'd7;
  slot[71:70] = INCR;
  return slot;
endfunction

function automatic logic [SlotBits-1:0] ar_slot(logic [7:0] id, logic [47:0] addr);
  return ax_slot(TagAr, id, addr);
endfunction

function automatic logic [SlotBits-1:0] aw_slot(logic [7:0] id, logic [47:0] addr);
  return ax_slot(TagAw, id, addr);
endfunction

function automatic logic [SlotBits-1:0] b_slot(logic [3:0] id_low);
  logic [SlotBits-1:0] slot;
  slot = '0;
  slot[2:0] = TagB;
  slot[10:3] = {InjectBIdHigh, id_low};
  slot[12:11] = OKAY;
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
  return !u_a.u_pack.out_row1 && u_a.u_pack.u_select.row0_ready == '0;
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

// Wait until A's replay unit offers a slot for a new flit
task automatic wait_new_slot();
  longint start;
  start = cycle;
  do begin
    @(negedge clk);
    if (cycle - start > 4000) begin
      fail_test("the replay unit never offered a slot for a new flit");
      return;
    end
  end while (!(u_a.u_replay.new_ok && packer_idle()));
endtask

// Hand flits to A's replay unit in place of the packer, so that A numbers them
// and protects them like any other DATA flit. The list holds row 0 and row 1
// of each flit in turn, and each flit goes in the flit slot after the one
// before when the replay unit allows it.
task automatic inject_flits(tb_row_t rows[$]);
  wait_new_slot();
  for (int i = 0; i < rows.size(); i += 2) begin
    if (i != 0 && !u_a.u_replay.new_ok) begin
      fail_test("the replay unit had no slot for the next injected flit at once");
      release u_a.payload.valid;
      wait_new_slot();
    end
    inject_row0 = rows[i];
    force u_a.payload.valid = 1'b1;
    force u_a.payload.row = 1'b0;
    force u_a.payload.slots = inject_row0;
    @(negedge clk);
    if (!packer_idle()) fail_test("A's packer had a flit ready during the injection");
    inject_row1 = rows[i+1];
    force u_a.payload.row = 1'b1;
    force u_a.payload.slots = inject_row1;
    @(negedge clk);
  end
  release u_a.payload.valid;
  release u_a.payload.row;
  release u_a.payload.slots;
  $display("%0d: injected flits at A's packer output: %0d", cycle, rows.size() / 2);
endtask

task automatic inject_flit(tb_row_t row0, tb_row_t row1);
  tb_row_t rows[$];
  rows.push_back(row0);
  rows.push_back(row1);
  inject_flits(rows);
endtask

// Whether one side's s_axi has taken every request and W beat of the old session
function automatic bit old_session_taken(string side);
  if (side == "a") begin
    return !((u_a_mgr.ar_queue.size() != 0 && u_a_mgr.ar_queue[0].phase == 0) ||
             (u_a_mgr.aw_queue.size() != 0 && u_a_mgr.aw_queue[0].phase == 0) ||
             (u_a_mgr.w_queue.size() != 0 && u_a_mgr.w_queue[0].phase == 0));
  end
  return !((u_b_mgr.ar_queue.size() != 0 && u_b_mgr.ar_queue[0].phase == 0) ||
           (u_b_mgr.aw_queue.size() != 0 && u_b_mgr.aw_queue[0].phase == 0) ||
           (u_b_mgr.w_queue.size() != 0 && u_b_mgr.w_queue[0].phase == 0));
endfunction

// Wait until B's s_axi has taken every request and W beat of the old session
task automatic wait_b_presented(longint limit);
  longint start;
  start = cycle;
  while (!old_session_taken(
      "b"
  )) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail_test("B's s_axi never took its requests");
      return;
    end
  end
endtask

function automatic bit memory_busy(string side);
  if (side == "a") begin
    return a_m_arvalid || a_m_awvalid || a_m_wvalid || u_a_mem.reads.size() != 0 ||
        u_a_mem.writes.size() != 0 || u_a_mem.b_list.size() != 0;
  end
  return b_m_arvalid || b_m_awvalid || b_m_wvalid || u_b_mem.reads.size() != 0 ||
      u_b_mem.writes.size() != 0 || u_b_mem.b_list.size() != 0;
endfunction

// Wait until one side's m_axi has nothing issued or presented
task automatic wait_memory_idle(string side, longint limit);
  longint start;
  int quiet;
  start = cycle;
  quiet = 0;
  while (quiet < 100) begin
    @(posedge clk);
    quiet = memory_busy(side) ? 0 : quiet + 1;
    if (cycle - start > limit) begin
      fail_test($sformatf("%s m_axi still busy with the old session", side));
      return;
    end
  end
endtask

// Build the malformed flit of one variant. Each also holds legal requests,
// which must be dropped with it.
function automatic void malformed_rows(string variant, output tb_row_t row0, output tb_row_t row1);
  row0 = '0;
  row1 = '0;
  case (variant)
    "reserved": begin
      row0[0] = ar_slot(8'hA5, InjectBase);
      row0[1] = reserved_slot(TagReserved6);
      row0[5] = reserved_slot(TagReserved7);
      row1[0] = ar_slot(8'hA7, InjectBase + 48'h2000);
    end
    "aw_twice": begin
      row0[0] = aw_slot(8'hA5, InjectBase);
      row0[1] = aw_slot(8'hA6, InjectBase + 48'h1000);
      row1[0] = ar_slot(8'hA7, InjectBase + 48'h2000);
    end
    "b_twice": begin
      row0[0] = ar_slot(8'hA5, InjectBase);
      row0[2] = b_slot(4'h5);
      row0[6] = b_slot(4'h6);
      row1[0] = aw_slot(8'hA7, InjectBase + 48'h2000);
    end
    "row1_twice": begin
      row0[0] = ar_slot(8'hA5, InjectBase);
      row1[1] = ar_slot(8'hA6, InjectBase + 48'h1000);
      row1[6] = ar_slot(8'hA7, InjectBase + 48'h2000);
    end
    default: begin
      row0[0] = ar_slot(8'hA5, InjectBase);
      row0[1] = ar_slot(8'hA6, InjectBase + 48'h1000);
      row1[0] = ar_slot(8'hA7, InjectBase + 48'h2000);
    end
  endcase
endfunction

// The flit after the malformed one was released before the clear, and
// followed it in the next flit slot on the wire
function automatic void check_follower();
  longint gap;
  $display(
      "%0d: B released the following flit %0d in cycle %0d, the malformed flit %0d in cycle %0d",
      cycle, follow_seq, follow_release_at, inject_seq, inject_release_at);
  if (follow_release_at == 0) begin
    fail_test("B never released the flit after the malformed one");
    return;
  end
  if (follow_release_at <= inject_release_at || follow_release_at >= inject_clear_at) begin
    fail_test($sformatf(
              "B released the following flit in cycle %0d, not between the malformed flit (%0d) and the clear (%0d)",
              follow_release_at,
              inject_release_at,
              inject_clear_at
              ));
  end
  if (follow_seq != (inject_seq + 1) % SeqSpace) begin
    fail_test($sformatf("the following flit has sequence %0d after %0d", follow_seq, inject_seq));
    return;
  end
  gap = u_ab.first_sent[follow_seq] - u_ab.first_sent[inject_seq];
  if (gap != longint'(FlitCycles)) begin
    fail_test($sformatf("the following flit left A %0d cycles after the malformed one", gap));
  end
endfunction

// A malformed flit from A fails the link at B, and software brings it back
task automatic test_proto_error(string variant);
  tb_row_t row0;
  tb_row_t row1;
  tb_row_t follow0;
  tb_row_t follow1;
  tb_row_t rows[$];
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

  // Build the malformed flit, and a good one after it for next_flit. No
  // request or response of either may reach B's AXI ports.
  malformed_rows(variant == "next_flit" ? "twice" : variant, row0, row1);
  rows.push_back(row0);
  rows.push_back(row1);
  if (variant == "next_flit") begin
    follow0 = '0;
    follow1 = '0;
    follow0[0] = ar_slot(8'hA8, InjectBase + 48'h3000);
    follow0[3] = aw_slot(8'hA9, InjectBase + 48'h4000);
    follow1[2] = ar_slot(8'hAA, InjectBase + 48'h5000);
    follow_first_slot = follow0[0];
    rows.push_back(follow0);
    rows.push_back(follow1);
  end
  inject_first_slot = row0[0];
  inject_watch = 1;
  stale_m_watch_b = 1;
  u_b_mgr.accept_slverr = 1;
  inject_flits(rows);

  // B counts one protocol error and fails
  wait_status("b", STATUS_FAILED_MASK, 4000, ok);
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
  if (variant == "next_flit") check_follower();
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
  expect_state("b", LSM_FAILED, "after its requests");

  // Software clears TRAIN_EN on B and sets it again
  u_a_mem.ar_ready_pct = 100;
  u_a_mem.aw_ready_pct = 100;
  u_a_mem.w_ready_pct  = 100;
  write_reg("b", CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("b", LSM_DISABLED, "after the TRAIN_EN clear");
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
  wait_memory_idle("a", 20000);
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

function automatic int seq_ahead(int from, int to);
  return (to - from + SeqSpace) % SeqSpace;
endfunction

// Ack and NAK header fields, with a SINGLE NAK when nak is set
function automatic logic [47:0] ack_fields(int ack, bit nak, int nak_seq);
  logic [47:0] value;
  value = '0;
  value[HdrAckLsb+:HdrSeqBits] = HdrSeqBits'(ack);
  value[HdrNakValidBit] = nak;
  value[HdrNakModeBit] = 1'b0;
  value[HdrNakSeqLsb+:HdrSeqBits] = nak ? HdrSeqBits'(nak_seq) : '0;
  return value;
endfunction

// Wait for R data on its way in both directions
task automatic wait_reads_both(longint limit);
  longint start;
  start = cycle;
  while (partial_reads(
      "a", 2
  ) == 0 || partial_reads(
      "b", 2
  ) == 0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail_test("R data never flowed both ways at once");
      return;
    end
  end
endtask

// An ack or NAK from A that B's replay unit cannot match fails the link at B
task automatic test_replay_error(string variant);
  logic [47:0] value;
  int bad_seq;
  int open_at_clear;
  int slverr_b;
  longint start;
  bit ok;
  bit ok_a;
  bit ok_b;
  reset_both();
  load_case();
  slow_memories();
  zero_slverr_watch = 1;
  u_a_mgr.phase_limit = 0;
  u_b_mgr.phase_limit = 0;
  u_a_mgr.rready_pct = 50;
  u_b_mgr.rready_pct = 50;
  link_up_both();
  start_traffic();

  // Forge the header while R data flows both ways
  wait_reads_both(20000);
  report_outstanding("a");
  report_outstanding("b");
  $display("%0d: B has sent up to %0d, its oldest held flit is %0d", cycle,
           (u_ba.next_seq + SeqSpace - 1) % SeqSpace, u_ba.oldest);
  bad_seq = (u_ba.next_seq + BadSeqLead) % SeqSpace;
  case (variant)
    "ack": value = ack_fields(bad_seq, 0, 0);
    "nak": value = ack_fields(bad_seq, 1, bad_seq);
    default: begin
      bad_seq = (u_ba.oldest + SeqSpace - StaleLag) % SeqSpace;
      if (!u_ba.seq_sent[bad_seq] || u_ba.freed_at[bad_seq] < 0) begin
        fail_test($sformatf("B's flit %0d was not sent and acknowledged before the NAK", bad_seq));
      end
      value = ack_fields(bad_seq, 1, bad_seq);
    end
  endcase
  forge_watch = 1;
  u_a_mgr.accept_slverr = 1;
  u_b_mgr.accept_slverr = 1;
  u_ab.forge_mask = AckNakMask;
  u_ab.forge_value = value;
  u_ab.forge_armed = 1;

  // B clears once the header arrives
  start = cycle;
  while (replay_clear_at == 0) begin
    @(negedge clk);
    if (cycle - start > 4000) begin
      fail_test("B never cleared after the forged header");
      break;
    end
  end
  strict_b = replay_clear_at + longint'(ClearMargin);
  stale_m_watch_b = 1;
  open_at_clear = reads_outstanding("b") + outstanding_writes("b");

  // A's old session must all be taken before A's own clear, or a late request
  // would complete in the new session
  if (!old_session_taken("a")) fail_test("A still had old requests to present at B's clear");
  $display("%0d: forged header %012h left A in cycle %0d, reached B in cycle %0d", cycle,
           u_ab.forged_header, u_ab.forged_at, forged_rx_at);
  $display("%0d: B cleared in cycle %0d, %0d cycles after the header, with %0d transactions open",
           cycle, replay_clear_at, replay_clear_at - forged_rx_at, open_at_clear);

  // The header was one the sender cannot match, by the channel's own record
  if (variant != "nak_unheld" && seq_ahead(forged_rx_next, bad_seq) < ArrivalLead) begin
    fail_test($sformatf("B had reached %0d when sequence %0d arrived", forged_rx_next, bad_seq));
  end
  $display("%0d: the forged header gave %0d wire check errors, which the verdict leaves out",
           cycle, provoked_wire_errors);
  if (provoked_wire_errors == 0) begin
    fail_test("the channel model found nothing wrong with the forged header");
  end
  if (replay_clear_at != 0 && replay_clear_at - forged_rx_at > longint'(ReplayErrorClear)) begin
    fail_test($sformatf(
              "B cleared %0d cycles after the forged header reached it, at most %0d expected",
              replay_clear_at - forged_rx_at,
              ReplayErrorClear
              ));
  end

  // B counts one protocol error and fails
  wait_status("b", STATUS_FAILED_MASK, 4000, ok);
  if (ok) $display("%0d: B reached FAILED", cycle);
  expect_reg("b", CNT_PROTO_ERR, 1, "CNT_PROTO_ERR");
  expect_reg("b", CNT_LINK_FAIL, 1, "CNT_LINK_FAIL");
  expect_reg("b", ERR_CNT, 2, "ERR_CNT");
  expect_reg("b", CNT_BAD_FLIT, 0, "CNT_BAD_FLIT");
  expect_reg("a", CNT_PROTO_ERR, 0, "CNT_PROTO_ERR");

  // B's open transactions complete, SLVERR after the clear
  wait_phase("b", 0, 20000, "old session");
  slverr_b = u_b_mgr.slverr_reads + u_b_mgr.slverr_writes;
  $display("%0d: B completed %0d reads and %0d writes with SLVERR, %0d were open at the clear",
           cycle, u_b_mgr.slverr_reads, u_b_mgr.slverr_writes, open_at_clear);
  if (open_at_clear == 0) fail_test("B had nothing open at the clear");
  if (slverr_b == 0) fail_test("no transaction of B ended in SLVERR");

  // Requests while FAILED complete at once
  u_b_mgr.phase_limit = 1;
  wait_phase("b", 1, 400, "requests while FAILED");
  expect_state("b", LSM_FAILED, "after its requests");

  // Software clears TRAIN_EN on B and sets it again, and A sees a peer reset
  write_reg("b", CTRL, 32'h0);
  repeat (10) @(posedge clk);
  expect_state("b", LSM_DISABLED, "after the TRAIN_EN clear");
  fresh_watch_a = 1;
  fork
    relink_both(60000);
    begin
      start = cycle;
      while (fresh_at_a == 0 && cycle - start < 60000) @(posedge clk);
      if (fresh_at_a != 0) strict_a = fresh_at_a + longint'(PeerClearMargin);
    end
  join
  fork
    wait_status("a", LINK_UP, 40000, ok_a);
    wait_status("b", LINK_UP, 40000, ok_b);
  join
  if (ok_a && ok_b) $display("%0d: link up again on both instances", cycle);
  expect_reg("a", CNT_PEER_RESET, 1, "CNT_PEER_RESET");
  expect_reg("a", CNT_LINK_FAIL, 0, "CNT_LINK_FAIL");
  expect_reg("b", CNT_PEER_RESET, 0, "CNT_PEER_RESET");

  // A's open transactions complete, SLVERR after the peer reset
  wait_phase("a", 0, 20000, "old session");
  $display("%0d: A completed %0d reads and %0d writes with SLVERR", cycle, u_a_mgr.slverr_reads,
           u_a_mgr.slverr_writes);

  // Both managers finish what they issued before the clears
  wait_memory_idle("a", 20000);
  wait_memory_idle("b", 20000);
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
  forge_watch = 0;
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
    "proto_aw_twice": test_proto_error("aw_twice");
    "proto_b_twice": test_proto_error("b_twice");
    "proto_row1_twice": test_proto_error("row1_twice");
    "proto_next_flit": test_proto_error("next_flit");
    "proto_bad_ack": test_replay_error("ack");
    "proto_bad_nak": test_replay_error("nak");
    "proto_nak_unheld": test_replay_error("nak_unheld");
    default: ran = 1'b0;
  endcase
  if (ran) test_done = 1'b1;
  else test_groups_declined++;
end
