// Replay checker

module bry_replay_sva #(
    parameter int unsigned SeqW = 10,
    parameter int unsigned ReplayDepth = 128,
    localparam int unsigned SpaceWindow = 1 << (SeqW - 2),
    localparam int unsigned Window = (2 * ReplayDepth < SpaceWindow) ? 2 * ReplayDepth : SpaceWindow,
    localparam int unsigned MapW = $clog2(Window),
    localparam int unsigned EntryW = $clog2(ReplayDepth)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                clear,
    input logic                                                data_ok,
    input logic                                                payload_valid,
    input logic                                                payload_ready,
    input logic                                                payload_row,
    input logic                                                tx_valid,
    input logic                                                tx_row,
    input bry_pkg::flit_type_e                                 tx_type,
    input logic                [bry_pkg::SeqW-1:0]             tx_seq,
    input logic                [bry_pkg::SeqW-1:0]             tx_ack,
    input logic                [bry_pkg::SeqW-1:0]             tx_nak_seq,
    input logic                [bry_pkg::RowW-1:0]             tx_slots,
    input logic                                                slot_resend,
    input logic                                                new_go,
    input logic                [         SeqW-1:0]             base,
    input logic                [         SeqW-1:0]             next_seq,
    input logic                [       Window-1:0]             map_valid,
    input logic                [         EntryW:0]             fresh,
    input logic                [         EntryW:0]             free_cnt,
    input logic                                                ram_rd_req,
    input logic                                                ram_wr_req,
    input logic                                                hold_valid,
    input logic                                                hold_load,
    input logic                                                take_resend,
    input logic                [         MapW-1:0]             cand_idx,
    input logic                [       EntryW-1:0]             cand_entry,
    input logic                [       Window-1:0][EntryW-1:0] map_entry,
    input logic                                                free_en,
    input logic                [         MapW-1:0]             free_idx
);

  import bry_pkg::*;

  localparam int unsigned HdrSeqW = bry_pkg::SeqW;

  // History kept in flops
  logic out_of_reset;
  logic row_q;
  logic data_ok_q;
  logic null_row0_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      row_q <= 1'b1;
      data_ok_q <= 1'b0;
      null_row0_q <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
      row_q <= tx_row;
      data_ok_q <= data_ok;
      null_row0_q <= !tx_row && (tx_type == FlitNull);
    end
  end

  // Count held entries
  function automatic int unsigned held_count(input logic [Window-1:0] valid);
    int unsigned count;
    count = 0;
    for (int i = 0; i < Window; i++) begin
      if (valid[i]) count++;
    end
    return count;
  endfunction

  // Every valid map entry lies in the held span
  function automatic logic map_in_span(input logic [Window-1:0] valid,
                                       input logic [MapW-1:0] oldest, input logic [SeqW-1:0] span);
    logic [MapW-1:0] offset;
    for (int i = 0; i < Window; i++) begin
      offset = MapW'(i) - oldest;
      if (valid[i] && ({{(SeqW - MapW) {1'b0}}, offset} >= span)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Transmit rows
  a_tx_valid :
  assert property (@(posedge clk) rst_n |-> tx_valid);

  a_tx_first_row0 :
  assert property (@(posedge clk) rst_n && !out_of_reset |-> !tx_row);

  a_tx_alternate :
  assert property (@(posedge clk) rst_n && out_of_reset |-> tx_row != row_q);

  a_null_row0_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_row && (tx_type == FlitNull) |-> tx_slots == '0);

  a_null_row1_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tx_row && null_row0_q |-> tx_slots == '0);

  a_row1_seq_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tx_row |-> tx_slots[RowW-1:RowSeqLsb] == '0);

  a_hdr_high_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_row |-> (HdrSeqW'(tx_seq[SeqW-1:0]) == tx_seq) &&
      (HdrSeqW'(tx_ack[SeqW-1:0]) == tx_ack) &&
      (HdrSeqW'(tx_nak_seq[SeqW-1:0]) == tx_nak_seq));

  // Check data_ok in the cycle each DATA flit is chosen, a resend one cycle before its row 0
  a_new_data_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_row && (tx_type == FlitData) && !slot_resend |-> data_ok);

  a_resend_data_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_row && (tx_type == FlitData) && slot_resend |-> data_ok_q);

  // Payload handshake
  a_payload_row1 :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      payload_valid && payload_ready && !payload_row |=> payload_valid && payload_row && payload_ready);

  // Window and tables
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, next_seq - base} <= (SeqW + 1)'(Window));

  a_map_in_span :
  assert property (@(posedge clk) disable iff (!rst_n) map_in_span(
      map_valid, base[MapW-1:0], next_seq - base
  ));

  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_count(
      map_valid
  ) + ReplayDepth - int'(fresh) + int'(free_cnt) == ReplayDepth);

  a_fresh_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fresh) <= ReplayDepth);

  // One-port SRAM and the write-holding register
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_rd_req && ram_wr_req));

  a_hold_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) hold_load |-> !hold_valid);

  a_hold_empty_for_new :
  assert property (@(posedge clk) disable iff (!rst_n) new_go |-> !hold_valid);

  // A resend reads only an entry that stays held through the cycle
  a_resend_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_resend |-> map_valid[cand_idx] &&
      !(free_en && (free_idx == cand_idx)) &&
      (map_entry[cand_idx] == cand_entry));

  c_hold_used :
  cover property (@(posedge clk) disable iff (!rst_n) hold_load);

endmodule

bind bry_replay bry_replay_sva #(
    .SeqW       (SeqW),
    .ReplayDepth(ReplayDepth)
) u_bry_replay_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (link.clear),
    .data_ok      (link.data_ok),
    .payload_valid(payload.valid),
    .payload_ready(payload.ready),
    .payload_row  (payload.row),
    .tx_valid     (tx.valid),
    .tx_row       (tx.row),
    .tx_type      (tx.hdr.flit_type),
    .tx_seq       (tx.hdr.seq),
    .tx_ack       (tx.hdr.ack),
    .tx_nak_seq   (tx.hdr.nak_seq),
    .tx_slots     (tx.slots),
    .slot_resend  (slot_resend),
    .new_go       (new_go),
    .base         (base),
    .next_seq     (next_seq),
    .map_valid    (map_valid),
    .fresh        (fresh),
    .free_cnt     (free_cnt),
    .ram_rd_req   (ram_rd_req),
    .ram_wr_req   (ram_wr_req),
    .hold_valid   (hold_valid),
    .hold_load    (hold_load),
    .take_resend  (take_resend),
    .cand_idx     (cand_seq[MapW-1:0]),
    .cand_entry   (cand_entry),
    .map_entry    (map_entry),
    .free_en      (free_en),
    .free_idx     (free_idx)
);
