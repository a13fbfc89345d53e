// Receive sequencing and in-order release

module bry_reorder #(
    parameter int unsigned SeqW = 10,
    parameter int unsigned ReorderDepth = 128
) (
    input logic                clk,
    input logic                rst_n,
          bry_flit_if.dst      rx,
          bry_peer_if.src      peer,
          bry_rxstate_if.src   rxstate,
          bry_row_if.src       rows,
          bry_link_if.dst      link,
          bry_event_if.reorder evt
);

  import bry_pkg::RowW;
  import bry_pkg::SlotW;
  import bry_pkg::RowSeqLsb;
  import bry_pkg::LinkRun;
  import bry_pkg::LinkSync;
  import bry_pkg::FlitData;
  import bry_pkg::FlitNull;
  import bry_pkg::ChB;
  import bry_pkg::NakSingle;
  import bry_pkg::NakRange;
  import bry_pkg::nak_mode_e;

  localparam int unsigned HdrSeqW = bry_pkg::SeqW;
  localparam int unsigned SlotAW = $clog2(ReorderDepth);
  localparam int unsigned OffW = SlotAW + 1;
  localparam int unsigned RamAW = SlotAW + 1;
  localparam logic [SeqW-1:0] Depth = SeqW'(ReorderDepth);
  localparam logic [SeqW-1:0] HalfSpace = SeqW'(1) << (SeqW - 1);

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [ReorderDepth-1:0] slots_t;
  typedef logic [OffW-1:0] off_t;

  // Reject sizes that the slot index and the distance checks cannot hold
  if ((ReorderDepth < 2) || ((ReorderDepth & (ReorderDepth - 1)) != 0) ||
      (SeqW > HdrSeqW) || (ReorderDepth > (1 << (SeqW - 2)))) begin : g_size_check
    $error("ReorderDepth must be a power of two from 2 to 2^(SeqW-2), and SeqW at most 10");
  end

  // Find the lowest set bit with a balanced tree, log2 of the width deep
  function automatic logic [OffW-1:0] first_one(input slots_t bits);
    logic [ReorderDepth-1:0] found;
    logic [ReorderDepth-1:0][SlotAW-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < int'(SlotAW); level++) begin
      for (int node = 0; node < int'(ReorderDepth >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | SlotAW'(1 << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Rotate the valid bits so that bit i stands for the release point plus i
  function automatic slots_t rotate(input slots_t bits, input logic [SlotAW-1:0] start);
    logic [2*ReorderDepth-1:0] twice;
    twice = {bits, bits};
    return twice[OffW'(start)+:ReorderDepth];
  endfunction

  // Forward the header of every good flit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer.valid <= 1'b0;
    end else begin
      peer.valid <= rx.valid && !rx.row;
    end
  end

  always_ff @(posedge clk) begin
    if (rx.valid && !rx.row) begin
      peer.hdr <= rx.hdr;
    end
  end

  // Sequencing state
  seq_t rel_q;
  seq_t known_q;
  slots_t valid_q;
  logic [1:0] started_q;

  // Judge the arriving flit against the release point
  logic usable;
  logic arrive;
  logic in_data;
  logic in_null;
  seq_t in_seq;
  logic [SlotAW-1:0] in_slot;
  seq_t in_dist;
  logic in_behind;
  logic in_beyond;
  logic in_dup;
  logic out_busy;
  logic cut;
  logic store;

  assign usable = (rx.hdr.link_state == LinkRun) && ((link.state == LinkRun) ||
                                                     (link.state == LinkSync)) &&
      (rx.hdr.credit_ch <= ChB);
  assign arrive = rx.valid && !rx.row && usable && !link.clear;
  assign in_data = arrive && (rx.hdr.flit_type == FlitData);
  assign in_null = arrive && (rx.hdr.flit_type == FlitNull);
  assign in_seq = rx.hdr.seq[SeqW-1:0];
  assign in_slot = in_seq[SlotAW-1:0];
  assign in_dist = in_seq - rel_q;
  assign in_behind = in_dist[SeqW-1];
  assign in_beyond = !in_behind && (in_dist >= Depth);
  assign in_dup = in_behind || (!in_beyond && valid_q[in_slot]);

  // A release started in either of the last two cycles still owns the output
  // register, so an expected flit that arrives then is stored and follows it.
  assign out_busy = |started_q;
  assign cut = in_data && !in_dup && !in_beyond && (in_dist == '0) && !out_busy;
  assign store = in_data && !in_dup && !in_beyond && !cut;

  // Move the known-sent end, ignoring anything behind the release point
  seq_t known_cand;
  seq_t cand_dist;
  seq_t known_dist;
  logic known_move;

  assign known_cand = in_null ? in_seq : in_seq + 1'b1;
  assign cand_dist = known_cand - rel_q;
  assign known_dist = known_q - rel_q;
  assign known_move = (in_null || (in_data && !in_dup)) && (cand_dist > known_dist) &&
      (cand_dist <= HalfSpace);

  // Start a release whenever the flit at the release point is held
  logic [SlotAW-1:0] rel_slot;
  logic release_start;

  assign rel_slot = rel_q[SlotAW-1:0];
  assign release_start = valid_q[rel_slot] && !started_q[0] && !link.clear;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      rel_q     <= '0;
      known_q   <= '0;
      valid_q   <= '0;
      started_q <= '0;
    end else begin
      started_q <= {started_q[0], release_start};
      if (release_start || cut) begin
        rel_q <= rel_q + 1'b1;
      end
      if (known_move) begin
        known_q <= known_cand;
      end
      if (release_start) begin
        valid_q[rel_slot] <= 1'b0;
      end
      if (store) begin
        valid_q[in_slot] <= 1'b1;
      end
    end
  end

  // Remember what row 1 of the arriving flit must do
  logic cut_row1_q;
  logic store_row1_q;
  seq_t row1_seq_q;
  logic [SlotAW-1:0] read_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      cut_row1_q   <= 1'b0;
      store_row1_q <= 1'b0;
    end else begin
      cut_row1_q   <= cut;
      store_row1_q <= store;
    end
  end

  always_ff @(posedge clk) begin
    if (cut || store) begin
      row1_seq_q <= in_seq;
    end
    if (release_start) begin
      read_slot_q <= rel_slot;
    end
  end

  // Keep row 0 of slot s at address s and row 1 at ReorderDepth + s
  logic row1_in;
  logic ram_wr_en;
  logic [RamAW-1:0] ram_wr_addr;
  logic [RowW-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [RamAW-1:0] ram_rd_addr;
  logic [RowW-1:0] ram_rd_data;

  assign row1_in = rx.valid && rx.row;
  assign ram_wr_en = store || (store_row1_q && row1_in);
  assign ram_wr_addr = store ? {1'b0, in_slot} : {1'b1, row1_seq_q[SlotAW-1:0]};
  assign ram_wr_data = store ? rx.slots : {SlotW'(row1_seq_q), rx.slots[RowSeqLsb-1:0]};
  assign ram_rd_en = release_start || started_q[0];
  assign ram_rd_addr = release_start ? {1'b0, rel_slot} : {1'b1, read_slot_q};

  bry_ram_1r1w #(
      .Depth(2 * ReorderDepth),
      .Width(RowW)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Track the buffer read that lands in this cycle
  logic ram_out_q;
  logic ram_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      ram_out_q <= 1'b0;
      ram_row_q <= 1'b0;
    end else begin
      ram_out_q <= ram_rd_en;
      ram_row_q <= started_q[0];
    end
  end

  // Register released rows from the buffer or straight from the input
  logic out_valid_d;
  logic out_row_d;
  logic [RowW-1:0] out_source;
  logic out_valid_q;
  logic out_row_q;
  logic [RowW-1:0] out_slots_q;

  assign out_valid_d = ram_out_q || cut || (cut_row1_q && row1_in);
  assign out_row_d   = ram_out_q ? ram_row_q : cut_row1_q;
  assign out_source  = ram_out_q ? ram_rd_data : rx.slots;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      out_valid_q <= 1'b0;
      out_row_q   <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
      out_row_q   <= out_row_d;
    end
  end

  // Clear slot 7 of row 1, which holds the sequence number in the buffer
  always_ff @(posedge clk) begin
    if (out_valid_d) begin
      out_slots_q <= out_row_d ? {SlotW'(0), out_source[RowSeqLsb-1:0]} : out_source;
    end
  end

  assign rows.valid = out_valid_q;
  assign rows.row   = out_row_q;
  assign rows.slots = out_slots_q;

  // Rotate the valid bits to the release point, header stage 1
  //
  // The header fields depend only on the release point, the valid bits and the
  // known-sent end, and a release leaves them unchanged. Each stage carries its
  // own copy of the release point so the four stages see one consistent state.
  slots_t rot1_q;
  seq_t   rel1_q;
  seq_t   known1_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      rot1_q   <= '0;
      rel1_q   <= '0;
      known1_q <= '0;
    end else begin
      rot1_q   <= rotate(valid_q, rel_slot);
      rel1_q   <= rel_q;
      known1_q <= known_dist;
    end
  end

  // Find the expected sequence, the first flit not held, stage 2
  logic [OffW-1:0] gap_first;
  off_t exp2_q;
  slots_t rot2_q;
  seq_t rel2_q;
  seq_t known2_q;

  assign gap_first = first_one(~rot1_q);

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      exp2_q   <= '0;
      rot2_q   <= '0;
      rel2_q   <= '0;
      known2_q <= '0;
    end else begin
      exp2_q   <= gap_first[SlotAW] ? off_t'(gap_first[SlotAW-1:0]) : off_t'(ReorderDepth);
      rot2_q   <= rot1_q;
      rel2_q   <= rel1_q;
      known2_q <= known1_q;
    end
  end

  // Find the next held flit after the gap and the end of its run, stage 3
  slots_t above;
  logic [OffW-1:0] held_first;
  logic [OffW-1:0] hole_first;
  logic next_held;
  off_t held3_q;
  off_t run3_q;
  logic held3_found_q;
  logic next3_held_q;
  off_t exp3_q;
  seq_t rel3_q;
  seq_t known3_q;

  always_comb begin
    for (int i = 0; i < int'(ReorderDepth); i++) begin
      above[i] = off_t'(i) > exp2_q;
    end
  end

  assign held_first = first_one(rot2_q & above);
  assign hole_first = first_one(~rot2_q & above);
  assign next_held  = held_first[SlotAW] && (off_t'(held_first[SlotAW-1:0]) == exp2_q + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      held3_q       <= '0;
      run3_q        <= '0;
      held3_found_q <= 1'b0;
      next3_held_q  <= 1'b0;
      exp3_q        <= '0;
      rel3_q        <= '0;
      known3_q      <= '0;
    end else begin
      held3_q       <= off_t'(held_first[SlotAW-1:0]);
      run3_q        <= hole_first[SlotAW] ? off_t'(hole_first[SlotAW-1:0]) : off_t'(ReorderDepth);
      held3_found_q <= held_first[SlotAW];
      next3_held_q  <= next_held;
      exp3_q        <= exp2_q;
      rel3_q        <= rel2_q;
      known3_q      <= known2_q;
    end
  end

  // Form the ack and NAK fields from offsets to the release point, stage 4
  seq_t exp_off;
  logic nak_d;
  nak_mode_e mode_d;
  seq_t span;
  seq_t ack_d;
  seq_t nak_seq_d;

  always_comb begin
    exp_off = SeqW'(exp3_q);
    nak_d   = known3_q != exp_off;
    mode_d  = NakSingle;
    if (!nak_d) begin
      span = exp_off;
    end else if (next3_held_q) begin
      span = SeqW'(run3_q);
    end else if (known3_q == exp_off + 1'b1) begin
      span = exp_off + 1'b1;
    end else begin
      mode_d = NakRange;
      span   = held3_found_q ? SeqW'(held3_q) : known3_q;
    end
    ack_d = rel3_q + span - 1'b1;
    nak_seq_d = nak_d ? rel3_q + exp_off : '0;
  end

  seq_t ack_q;
  logic nak_valid_q;
  nak_mode_e nak_mode_q;
  seq_t nak_seq_q;
  logic nak_tx_q;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      ack_q       <= '1;
      nak_valid_q <= 1'b0;
      nak_mode_q  <= NakSingle;
      nak_seq_q   <= '0;
      nak_tx_q    <= 1'b0;
    end else begin
      ack_q       <= ack_d;
      nak_valid_q <= nak_d;
      nak_mode_q  <= mode_d;
      nak_seq_q   <= nak_seq_d;
      nak_tx_q    <= nak_d && (!nak_valid_q || (nak_seq_q != nak_seq_d) || (nak_mode_q != mode_d));
    end
  end

  assign rxstate.ack       = HdrSeqW'(ack_q);
  assign rxstate.nak_valid = nak_valid_q;
  assign rxstate.nak_mode  = nak_mode_q;
  assign rxstate.nak_seq   = HdrSeqW'(nak_seq_q);
  assign evt.nak_tx        = nak_tx_q;

endmodule
