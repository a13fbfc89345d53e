// Slot packer checker

module bry_pack_sva #(
    parameter int unsigned RBufBeats  = 512,
    parameter int unsigned WBufBeats  = 512,
    parameter int unsigned QueueDepth = 64
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  clear,
    input logic                                                  payload_valid,
    input logic                                                  payload_ready,
    input logic                                                  payload_row,
    input logic [       bry_pkg::RowW-1:0]                       payload_slots,
    input logic                                                  issue,
    input logic [bry_pkg::SlotsPerRow-1:0][   bry_pkg::TagW-1:0] hdr_src,
    input logic [   bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] in_use,
    input logic                                                  r_pop,
    input logic                                                  r_valid,
    input logic                                                  w_pop,
    input logic                                                  w_valid,
    input logic                                                  aw_ready,
    input logic                                                  aw_valid,
    input logic                                                  ar_ready,
    input logic                                                  ar_valid,
    input logic                                                  b_ready,
    input logic                                                  b_valid
);

  import bry_pkg::*;

  localparam int unsigned PoolW = CreditW + 1;
  localparam logic [Channels-1:0][PoolW-1:0] Pool = {
    PoolW'(QueueDepth), PoolW'(QueueDepth), PoolW'(QueueDepth), PoolW'(WBufBeats), PoolW'(RBufBeats)
  };

  // Count headers of one tag in the row being issued
  function automatic int unsigned tag_count(input logic [SlotsPerRow-1:0][TagW-1:0] src,
                                            input msg_tag_e tag);
    int unsigned count;
    count = 0;
    for (int p = 0; p < SlotsPerRow; p++) begin
      if (src[p] == tag) count++;
    end
    return count;
  endfunction

  // Payload handshake
  a_row1_follows :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      payload_valid && payload_ready && !payload_row |=> payload_valid && payload_row);

  a_row1_taken :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      payload_valid && payload_row |-> payload_ready);

  a_row0_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      payload_valid && !payload_ready && !payload_row |=>
      payload_valid && !payload_row && $stable(
      payload_slots
  ));

  a_row1_pad :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      payload_valid && payload_row |-> payload_slots[RowW-1-:SlotW] == '0);

  // One header per tag per row
  for (genvar t = 1; t <= 5; t++) begin : g_tag
    a_one_header :
    assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> tag_count(
        hdr_src, msg_tag_e'(t)
    ) <= 1);
  end

  // Credit never above its pool
  for (genvar ch = 0; ch < Channels; ch++) begin : g_credit
    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n) {1'b0, in_use[ch]} <= Pool[ch]);
  end

  // Pops only of staged entries
  a_r_pop :
  assert property (@(posedge clk) disable iff (!rst_n) r_pop |-> r_valid);

  a_w_pop :
  assert property (@(posedge clk) disable iff (!rst_n) w_pop |-> w_valid);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_pop && w_pop));

  a_aw_ready :
  assert property (@(posedge clk) disable iff (!rst_n) aw_ready |-> aw_valid);

  a_ar_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ar_ready |-> ar_valid);

  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) b_ready |-> b_valid);

endmodule

bind bry_pack bry_pack_sva #(
    .RBufBeats (RBufBeats),
    .WBufBeats (WBufBeats),
    .QueueDepth(QueueDepth)
) u_bry_pack_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (link.clear),
    .payload_valid(payload.valid),
    .payload_ready(payload.ready),
    .payload_row  (payload.row),
    .payload_slots(payload.slots),
    .issue        (issue),
    .hdr_src      (u_select.hdr_src),
    .in_use       (in_use),
    .r_pop        (r.pop),
    .r_valid      (r.valid[0]),
    .w_pop        (w.pop),
    .w_valid      (w.valid[0]),
    .aw_ready     (aw.ready),
    .aw_valid     (aw.valid),
    .ar_ready     (ar.ready),
    .ar_valid     (ar.valid),
    .b_ready      (b.ready),
    .b_valid      (b.valid)
);
