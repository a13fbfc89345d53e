// bry_reorder sequencing checks

module bry_reorder_sva
  import bry_pkg::nak_mode_e;
  import bry_pkg::NakSingle;
  import bry_pkg::NakRange;
#(
    parameter int unsigned SeqW = 10,
    parameter int unsigned ReorderDepth = 128,
    localparam int unsigned HdrSeqW = bry_pkg::SeqW,
    localparam int unsigned SlotAW = $clog2(ReorderDepth)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         rx_valid,
    input logic                         rx_row,
    input logic                         peer_valid,
    input logic                         release_valid,
    input logic      [     HdrSeqW-1:0] release_seq,
    input logic                         in_data,
    input logic                         in_beyond,
    input logic      [        SeqW-1:0] in_dist,
    input logic                         cut,
    input logic                         cut_row1_q,
    input logic                         row1_in,
    input logic                         ram_out_q,
    input logic                         bank0_wr_en,
    input logic      [      SlotAW-1:0] bank0_wr_addr,
    input logic                         bank1_wr_en,
    input logic      [      SlotAW-1:0] bank1_wr_addr,
    input logic                         release_start,
    input logic      [      SlotAW-1:0] rd_addr,
    input logic      [        SeqW-1:0] rel_q,
    input logic      [        SeqW-1:0] known_q,
    input logic      [ReorderDepth-1:0] valid_q,
    input logic      [     HdrSeqW-1:0] ack,
    input logic                         nak_valid,
    input nak_mode_e                    nak_mode,
    input logic      [     HdrSeqW-1:0] nak_seq,
    input logic                         nak_tx
);

  // Let the header state trail the released flits by two cycles. It passes four
  // stages after a flit is checked, and a flit that passes straight through is
  // out in two.
  localparam int unsigned StateLag = 2;
  localparam int unsigned RunTarget = 8;
  localparam logic [SeqW-1:0] HalfSpace = SeqW'(1) << (SeqW - 1);
  localparam logic [HdrSeqW-1:0] SeqMax = HdrSeqW'((64'd1 << SeqW) - 1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [SeqW-1:0] distance(input logic [SeqW-1:0] from,
                                               input logic [SeqW-1:0] to);
    return to - from;
  endfunction

  // Every held flit lies between the release point and the known-sent end
  function automatic bit held_inside(input logic [ReorderDepth-1:0] held,
                                     input logic [SeqW-1:0] first, input logic [SeqW-1:0] last);
    logic [SlotAW-1:0] offset;
    for (int i = 0; i < int'(ReorderDepth); i++) begin
      offset = SlotAW'(i) - first[SlotAW-1:0];
      if (held[i] && (SeqW'(offset) >= distance(first, last))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Keep the release history in flops
  logic [SeqW-1:0] expect_seq_q;
  logic [SeqW-1:0] released_q;
  logic [StateLag-1:0][SeqW-1:0] released_hist_q;
  logic [$clog2(RunTarget):0] read_run_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      expect_seq_q <= '0;
      released_q <= '0;
      released_hist_q <= '0;
      read_run_q <= '0;
    end else begin
      if (release_valid) begin
        expect_seq_q <= expect_seq_q + 1'b1;
        released_q   <= released_q + 1'b1;
      end
      released_hist_q <= {released_hist_q[StateLag-2:0], released_q};
      if (!release_start) begin
        read_run_q <= '0;
      end else if (read_run_q != ($clog2(RunTarget) + 1)'(RunTarget)) begin
        read_run_q <= read_run_q + 1'b1;
      end
    end
  end

  // Track every bank row from its write to its read
  logic [ReorderDepth-1:0] row0_held_q;
  logic [ReorderDepth-1:0] row1_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row0_held_q <= '0;
      row1_held_q <= '0;
    end else begin
      if (release_start) begin
        row0_held_q[rd_addr] <= 1'b0;
        row1_held_q[rd_addr] <= 1'b0;
      end
      if (bank0_wr_en) row0_held_q[bank0_wr_addr] <= 1'b1;
      if (bank1_wr_en) row1_held_q[bank1_wr_addr] <= 1'b1;
    end
  end

  // Count the arrivals behind a release, with the last one's sequence number, for the directed
  // tests
  int behind_release = 0;
  int behind_release_seq = -1;

  always @(posedge clk) begin
    if (rst_n && in_data && (in_dist == '0) && (valid_q == '0) && ram_out_q) begin
      behind_release++;
      behind_release_seq = int'(rel_q);
    end
  end

  // One flit enters bry_unpack per cycle at most, in consecutive sequence order
  a_one_source :
  assert property (!(ram_out_q && (cut || cut_row1_q)));

  a_release_in_order :
  assert property (release_valid |-> release_seq == HdrSeqW'(expect_seq_q));

  a_quiet_after_clear :
  assert property (clear |=> !release_valid);

  a_straight_through_row1 :
  assert property (cut |=> row1_in || clear);

  // Bank 0 takes row 0 writes and bank 1 row 1 writes, each in its own row cycle
  a_bank0_row0_cycle :
  assert property (bank0_wr_en |-> rx_valid && !rx_row);

  a_bank1_row1_cycle :
  assert property (bank1_wr_en |-> rx_valid && rx_row);

  a_one_bank_write :
  assert property (!(bank0_wr_en && bank1_wr_en));

  // A held row is never overwritten, and a flit is read only with both rows written
  a_bank0_write_free :
  assert property (bank0_wr_en |-> !row0_held_q[bank0_wr_addr]);

  a_bank1_write_free :
  assert property (bank1_wr_en |-> !row1_held_q[bank1_wr_addr]);

  a_read_whole_flit :
  assert property (release_start |-> row0_held_q[rd_addr] && row1_held_q[rd_addr]);

  a_bank0_no_read_of_write :
  assert property (bank0_wr_en && release_start |-> bank0_wr_addr != rd_addr);

  a_bank1_no_read_of_write :
  assert property (bank1_wr_en && release_start |-> bank1_wr_addr != rd_addr);

  a_valid_matches_rows :
  assert property (valid_q == row0_held_q);

  // Held flits fit the buffer and lie below the known-sent end
  a_held_count :
  assert property ($countones(valid_q) <= ReorderDepth);

  a_held_below_known :
  assert property ($countones(valid_q) <= distance(rel_q, known_q));

  a_held_inside :
  assert property (held_inside(valid_q, rel_q, known_q));

  a_known_ahead :
  assert property (distance(rel_q, known_q) <= HalfSpace);

  // The header never names a released flit as missing
  a_nak_not_released :
  assert property (nak_valid |-> distance(
      released_hist_q[StateLag-1], nak_seq[SeqW-1:0]
  ) < HalfSpace);

  a_ack_covers_released :
  assert property (!nak_valid |-> distance(
      released_hist_q[StateLag-1], ack[SeqW-1:0] + 1'b1
  ) < HalfSpace);

  a_nak_fields_zero :
  assert property (!nak_valid |-> nak_seq == '0 && nak_mode == NakSingle);

  if (SeqW < HdrSeqW) begin : g_narrow
    a_seq_high_bits_zero :
    assert property (ack <= SeqMax && nak_seq <= SeqMax && release_seq <= SeqMax);
  end

  a_nak_tx_with_nak :
  assert property (nak_tx |-> nak_valid);

  // Input rows come in pairs
  a_rx_row1_follows :
  assert property (rx_valid && !rx_row |=> rx_valid && rx_row);

  // Cases the tests must reach
  c_cut_through :
  cover property (cut);

  c_store_while_releasing :
  cover property (bank0_wr_en && release_start);

  // The only held flit s-1 is read in the cycle that row 0 of s arrives
  c_fill_behind_release :
  cover property (release_start && ($countones(valid_q) == 1) && in_data && (in_dist == SeqW'(1)));

  c_drop_ahead :
  cover property (in_data && in_beyond);

  // The expected flit arrives with nothing held while the read of the last held flit lands, so
  // it is stored behind that flit instead of passing straight through
  c_arrive_behind_release :
  cover property (in_data && (in_dist == '0) && (valid_q == '0) && ram_out_q);

  c_range_nak :
  cover property (nak_tx && nak_mode == NakRange);

  c_single_nak :
  cover property (nak_tx && nak_mode == NakSingle);

  c_nak_at_wrap :
  cover property (nak_tx && nak_seq == SeqMax);

  c_range_nak_across_wrap :
  cover property (nak_valid && nak_mode == NakRange && ack < nak_seq);

  c_release_run :
  cover property (read_run_q == ($clog2(RunTarget) + 1)'(RunTarget));

  // The flit at the release point is missing or leaving whenever the others
  // fill the buffer, so ReorderDepth - 1 is the most that can be held.
  c_buffer_full :
  cover property ($countones(valid_q) == ReorderDepth - 1);

  // Outputs stay quiet through reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !release_valid && !peer_valid && !nak_tx && !nak_valid);

endmodule

bind bry_reorder bry_reorder_sva #(
    .SeqW        (SeqW),
    .ReorderDepth(ReorderDepth)
) u_reorder_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (link.clear),
    .rx_valid     (rx.valid),
    .rx_row       (rx.row),
    .peer_valid   (peer.valid),
    .release_valid(release_out.valid),
    .release_seq  (release_out.seq),
    .in_data      (in_data),
    .in_beyond    (in_beyond),
    .in_dist      (in_dist),
    .cut          (cut),
    .cut_row1_q   (cut_row1_q),
    .row1_in      (row1_in),
    .ram_out_q    (ram_out_q),
    .bank0_wr_en  (bank0_wr_en),
    .bank0_wr_addr(in_slot),
    .bank1_wr_en  (bank1_wr_en),
    .bank1_wr_addr(bank1_wr_addr),
    .release_start(release_start),
    .rd_addr      (rel_slot),
    .rel_q        (rel_q),
    .known_q      (known_q),
    .valid_q      (valid_q),
    .ack          (rxstate.ack),
    .nak_valid    (rxstate.nak_valid),
    .nak_mode     (rxstate.nak_mode),
    .nak_seq      (rxstate.nak_seq),
    .nak_tx       (evt.nak_tx)
);
