// Receive sequencing and in-order release

module bry_reorder #(
    parameter int unsigned SeqW = bry_pkg::SeqW,
    parameter int unsigned ReorderDepth = bry_pkg::ReorderDepth,
    parameter int unsigned SlotW = bry_pkg::SlotW
) (
    input logic                clk,
    input logic                rst_n,
          bry_flit_if.dst      rx,
          bry_peer_if.src      peer,
          bry_rxstate_if.src   rxstate,
          bry_release_if.src   release_out,
          bry_link_if.dst      link,
          bry_event_if.reorder evt
);

  import bry_pkg::SlotsPerRow;
  import bry_pkg::SlotsPerFlit;
  import bry_pkg::LinkRun;
  import bry_pkg::LinkSync;
  import bry_pkg::FlitData;
  import bry_pkg::FlitNull;
  import bry_pkg::ChB;
  import bry_pkg::NakSingle;
  import bry_pkg::NakRange;
  import bry_pkg::nak_mode_e;

  localparam int unsigned HdrSeqW = bry_pkg::SeqW;
  localparam int unsigned RowW = SlotsPerRow * SlotW;
  localparam int unsigned Row1Slots = SlotsPerFlit - SlotsPerRow;
  localparam int unsigned RowSeqLsb = Row1Slots * SlotW;
  localparam int unsigned Bank1W = RowSeqLsb + SeqW;
  localparam int unsigned SlotAW = $clog2(ReorderDepth);
  localparam int unsigned OffW = SlotAW + 1;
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
  if (SeqW > SlotW) begin : g_slot_check
    $error("SlotW must hold the sequence number kept in slot position 7 of row 1");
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
  logic held_any;
  logic ram_out_q;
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
  assign held_any = |valid_q;

  // Pass a flit straight through only when nothing is held and no release read is in flight as
  // its row 0 arrives. Otherwise the last held flit and this one could reach the output together.
  assign cut = in_data && !in_dup && !in_beyond && (in_dist == '0) && !held_any && !ram_out_q;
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

  // Remember what row 1 of the arriving flit must do
  logic cut_row1_q;
  logic store_row1_q;
  seq_t row1_seq_q;
  logic [SlotAW-1:0] row1_slot;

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
  end

  assign row1_slot = row1_seq_q[SlotAW-1:0];

  // Read the flit at the release point once both of its rows are written. Row 1 of a flit is
  // written in the cycle after its row 0, so only that one slot is blocked in that cycle.
  logic [SlotAW-1:0] rel_slot;
  logic rel_row1_due;
  logic release_start;

  assign rel_slot = rel_q[SlotAW-1:0];
  assign rel_row1_due = store_row1_q && (row1_slot == rel_slot);
  assign release_start = valid_q[rel_slot] && !rel_row1_due && !link.clear;

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      rel_q   <= '0;
      known_q <= '0;
      valid_q <= '0;
    end else begin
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

  // Keep row 0 of every held flit in bank 0 and row 1 in bank 1. Bank 1 keeps only the low SeqW
  // bits of slot position 7, where the sequence number is stored.
  logic row1_in;
  logic bank0_wr_en;
  logic bank1_wr_en;
  logic [SlotAW-1:0] bank1_wr_addr;
  logic [Bank1W-1:0] bank1_wr_data;
  logic [RowW-1:0] bank0_rd_data;
  logic [Bank1W-1:0] bank1_rd_data;

  assign row1_in = rx.valid && rx.row;
  assign bank0_wr_en = store;
  assign bank1_wr_en = store_row1_q && row1_in;
  assign bank1_wr_addr = row1_slot;
  assign bank1_wr_data = {row1_seq_q, rx.slots[RowSeqLsb-1:0]};

  bry_ram_1r1w #(
      .Depth(ReorderDepth),
      .Width(RowW)
  ) u_bank0 (
      .clk    (clk),
      .wr_en  (bank0_wr_en),
      .wr_addr(in_slot),
      .wr_data(rx.slots),
      .rd_en  (release_start),
      .rd_addr(rel_slot),
      .rd_data(bank0_rd_data)
  );

  bry_ram_1r1w #(
      .Depth(ReorderDepth),
      .Width(Bank1W)
  ) u_bank1 (
      .clk    (clk),
      .wr_en  (bank1_wr_en),
      .wr_addr(bank1_wr_addr),
      .wr_data(bank1_wr_data),
      .rd_en  (release_start),
      .rd_addr(rel_slot),
      .rd_data(bank1_rd_data)
  );

  // Track the buffer read that lands in this cycle
  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      ram_out_q <= 1'b0;
    end else begin
      ram_out_q <= release_start;
    end
  end

  // Register the released flit from both banks or straight from the input. Row 0 of a flit that
  // passes straight through is loaded a cycle ahead of its row 1, which is safe because no buffer
  // read lands in either of those cycles.
  logic out_row0_load;
  logic out_row1_load;
  logic out_valid_q;
  seq_t out_seq_q;
  logic [RowW-1:0] out_row0_q;
  logic [RowSeqLsb-1:0] out_row1_q;

  assign out_row0_load = ram_out_q || cut;
  assign out_row1_load = ram_out_q || (cut_row1_q && row1_in);

  always_ff @(posedge clk) begin
    if (!rst_n || link.clear) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_row1_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_row0_load) begin
      out_row0_q <= ram_out_q ? bank0_rd_data : rx.slots;
    end
    if (out_row1_load) begin
      out_row1_q <= ram_out_q ? bank1_rd_data[RowSeqLsb-1:0] : rx.slots[RowSeqLsb-1:0];
      out_seq_q  <= ram_out_q ? bank1_rd_data[RowSeqLsb+:SeqW] : row1_seq_q;
    end
  end

  assign release_out.valid = out_valid_q;
  assign release_out.seq   = HdrSeqW'(out_seq_q);
  assign release_out.slots = {out_row1_q, out_row0_q};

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
  //
  // Every flit from the release point up to ReorderDepth ahead of it can be
  // held, so when all are held the lowest missing flit is the first one that
  // the drop rule refuses, and it is reported at once.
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
