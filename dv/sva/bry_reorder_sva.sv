// bry_reorder sequencing checks

module bry_reorder_sva
  import bry_pkg::SlotW;
  import bry_pkg::nak_mode_e;
  import bry_pkg::NakSingle;
  import bry_pkg::NakRange;
#(
    parameter int unsigned SeqW = 10,
    parameter int unsigned ReorderDepth = 128,
    localparam int unsigned HdrSeqW = bry_pkg::SeqW,
    localparam int unsigned SlotAW = $clog2(ReorderDepth),
    localparam int unsigned RamAW = SlotAW + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         rx_valid,
    input logic                         rx_row,
    input logic                         peer_valid,
    input logic                         rows_valid,
    input logic                         rows_row,
    input logic      [       SlotW-1:0] rows_slot7,
    input logic                         out_valid_d,
    input logic                         cut,
    input logic                         cut_row1_q,
    input logic                         row1_in,
    input logic                         out_row_d,
    input logic                         ram_out_q,
    input logic      [        SeqW-1:0] ram_rd_seq,
    input logic      [        SeqW-1:0] row1_seq_q,
    input logic                         ram_wr_en,
    input logic      [       RamAW-1:0] ram_wr_addr,
    input logic                         ram_rd_en,
    input logic      [       RamAW-1:0] ram_rd_addr,
    input logic      [        SeqW-1:0] rel_q,
    input logic      [        SeqW-1:0] known_q,
    input logic      [ReorderDepth-1:0] valid_q,
    input logic      [     HdrSeqW-1:0] ack,
    input logic                         nak_valid,
    input nak_mode_e                    nak_mode,
    input logic      [     HdrSeqW-1:0] nak_seq,
    input logic                         nak_tx
);

  // Let the header state trail the released rows by two cycles. It passes four
  // stages after a flit is checked, and a flit that cuts through is out in two.
  localparam int unsigned StateLag = 2;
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

  // Keep the output history in flops
  logic row0_seen_q;
  logic [SeqW-1:0] flit_seq_q;
  logic [SeqW-1:0] released_q;
  logic [StateLag-1:0][SeqW-1:0] released_hist_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row0_seen_q <= 1'b0;
      released_q <= '0;
      released_hist_q <= '0;
    end else begin
      row0_seen_q <= rows_valid && !rows_row;
      if (rows_valid && rows_row) begin
        released_q <= released_q + 1'b1;
      end
      released_hist_q <= {released_hist_q[StateLag-2:0], released_q};
    end
  end

  // Capture the sequence of each row 1 entering the output register
  //
  // A buffered flit brings it in slot 7 of its stored row 1, which checks the
  // buffer contents, and a flit that cuts through brings it from its header.
  always_ff @(posedge clk) begin
    if (out_valid_d && out_row_d) begin
      flit_seq_q <= ram_out_q ? ram_rd_seq : row1_seq_q;
    end
  end

  // Track every buffer row from its write to its read
  logic [ReorderDepth-1:0] row0_held_q;
  logic [ReorderDepth-1:0] row1_held_q;
  logic [SlotAW-1:0] wr_slot;
  logic [SlotAW-1:0] rd_slot;
  logic wr_row1;
  logic rd_row1;

  assign wr_slot = ram_wr_addr[SlotAW-1:0];
  assign rd_slot = ram_rd_addr[SlotAW-1:0];
  assign wr_row1 = ram_wr_addr[SlotAW];
  assign rd_row1 = ram_rd_addr[SlotAW];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row0_held_q <= '0;
      row1_held_q <= '0;
    end else begin
      if (ram_rd_en && !rd_row1) row0_held_q[rd_slot] <= 1'b0;
      if (ram_rd_en && rd_row1) row1_held_q[rd_slot] <= 1'b0;
      if (ram_wr_en && !wr_row1) row0_held_q[wr_slot] <= 1'b1;
      if (ram_wr_en && wr_row1) row1_held_q[wr_slot] <= 1'b1;
    end
  end

  // Released rows come in pairs, one flit per two cycles
  a_row1_follows :
  assert property (rows_valid && !rows_row && !clear |=> rows_valid && rows_row);

  a_row1_after_row0 :
  assert property (rows_valid && rows_row |-> row0_seen_q);

  a_flit_spacing :
  assert property (rows_valid && !rows_row |-> !row0_seen_q);

  a_one_row_source :
  assert property (!(ram_out_q && (cut || (cut_row1_q && row1_in))));

  a_row1_position7_zero :
  assert property (rows_valid && rows_row |-> rows_slot7 == '0);

  a_quiet_after_clear :
  assert property (clear |=> !rows_valid);

  // Flits leave in consecutive sequence order
  a_release_in_order :
  assert property (rows_valid && rows_row |-> flit_seq_q == released_q);

  // A held row is never overwritten and never read twice
  a_row0_write_free :
  assert property (ram_wr_en && !wr_row1 |-> !row0_held_q[wr_slot]);

  a_row1_write_free :
  assert property (ram_wr_en && wr_row1 |-> !row1_held_q[wr_slot]);

  a_row0_read_held :
  assert property (ram_rd_en && !rd_row1 |-> row0_held_q[rd_slot]);

  a_row1_read_written :
  assert property (ram_rd_en && rd_row1 |-> row1_held_q[rd_slot]);

  a_no_read_of_write_address :
  assert property (ram_wr_en && ram_rd_en |-> ram_wr_addr != ram_rd_addr);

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
    assert property (ack <= SeqMax && nak_seq <= SeqMax);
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
  cover property (ram_wr_en && ram_rd_en);

  // The flit at the release point is missing or leaving whenever the others
  // fill the buffer, so ReorderDepth - 1 is the most that can be held.
  c_buffer_full :
  cover property ($countones(valid_q) == ReorderDepth - 1);

  c_range_nak :
  cover property (nak_valid && nak_mode == NakRange);

  // Outputs stay quiet through reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !rows_valid && !peer_valid && !nak_tx && !nak_valid);

endmodule

bind bry_reorder bry_reorder_sva #(
    .SeqW        (SeqW),
    .ReorderDepth(ReorderDepth)
) u_reorder_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (link.clear),
    .rx_valid   (rx.valid),
    .rx_row     (rx.row),
    .peer_valid (peer.valid),
    .rows_valid (rows.valid),
    .rows_row   (rows.row),
    .rows_slot7 (rows.slots[RowW-1-:SlotW]),
    .out_valid_d(out_valid_d),
    .cut        (cut),
    .cut_row1_q (cut_row1_q),
    .row1_in    (row1_in),
    .out_row_d  (out_row_d),
    .ram_out_q  (ram_out_q),
    .ram_rd_seq (ram_rd_data[RowSeqLsb+:SeqW]),
    .row1_seq_q (row1_seq_q),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .rel_q      (rel_q),
    .known_q    (known_q),
    .valid_q    (valid_q),
    .ack        (rxstate.ack),
    .nak_valid  (rxstate.nak_valid),
    .nak_mode   (rxstate.nak_mode),
    .nak_seq    (rxstate.nak_seq),
    .nak_tx     (evt.nak_tx)
);
