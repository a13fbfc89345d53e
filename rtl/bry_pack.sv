// Slot packer

module bry_pack #(
    parameter int unsigned RBufBeats  = bry_pkg::RBufBeats,
    parameter int unsigned WBufBeats  = bry_pkg::WBufBeats,
    parameter int unsigned QueueDepth = bry_pkg::QueueDepth
) (
    input logic clk,
    input logic rst_n,
    bry_ax_if.dst aw,
    bry_ax_if.dst ar,
    bry_wstage_if.dst w,
    bry_rstage_if.dst r,
    bry_b_if.dst b,
    bry_payload_if.src payload,
    bry_peer_if.dst peer,
    bry_link_if.dst link
);

  import bry_pkg::*;
  import bry_pack_pkg::*;

  // Credit state
  logic [Channels-1:0][CreditW-1:0] consumed;
  logic [Channels-1:0][CreditW-1:0] returned;
  logic [Channels-1:0][CreditW-1:0] in_use;

  // Row decision
  logic issue;
  logic take_b;
  logic take_aw;
  logic take_ar;
  logic take_r;
  logic take_w;

  // Second stage and flit output
  logic sb_valid;
  logic sb_row;
  logic sb_buf;
  slot_sel_t [SlotsPerRow-1:0] sb_sel;
  logic [SlotsPerRow-1:0][HdrSlotW-1:0] hdr_slots;
  logic pop_r_late;
  logic pop_w_late;
  logic rd_buf;
  logic out_row1;

  // Choose the messages of each row
  bry_pack_select #(
      .RBufBeats (RBufBeats),
      .WBufBeats (WBufBeats),
      .QueueDepth(QueueDepth)
  ) u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .aw           (aw),
      .ar           (ar),
      .w            (w),
      .r            (r),
      .b            (b),
      .link         (link),
      .peer         (peer),
      .consumed     (consumed),
      .returned     (returned),
      .in_use       (in_use),
      .issue        (issue),
      .take_b       (take_b),
      .take_aw      (take_aw),
      .take_ar      (take_ar),
      .take_r       (take_r),
      .take_w       (take_w),
      .sb_valid     (sb_valid),
      .sb_row       (sb_row),
      .sb_buf       (sb_buf),
      .sb_sel       (sb_sel),
      .hdr_slots    (hdr_slots),
      .pop_r_late   (pop_r_late),
      .pop_w_late   (pop_w_late),
      .rd_buf       (rd_buf),
      .out_row1     (out_row1),
      .payload_ready(payload.ready),
      .payload_valid(payload.valid),
      .payload_row  (payload.row)
  );

  // Assemble and buffer each bit slice of the slots on its own
  logic [SlotsPerRow-1:0][SliceW-1:0] slice_slots[Slices];

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    localparam int unsigned Lsb = slice * SliceW;
    localparam int unsigned SliceHdrW = slice_hdr_w(Lsb);

    logic [SlotsPerRow-1:0][SliceHdrW-1:0] slice_hdr;
    logic [BeatSlots-1:0][SliceW-1:0] r_data;
    logic [BeatSlots-1:0][SliceW-1:0] w_data;

    // Pass a slice only the header bits that can be set in its range. Synthesis keeps the slice
    // boundary, so constant bits passed in would cost logic in the slice.
    for (genvar p = 0; p < SlotsPerRow; p++) begin : g_pos
      assign slice_hdr[p] = hdr_slots[p][Lsb+:SliceHdrW];
    end

    for (genvar s = 0; s < BeatSlots; s++) begin : g_beat
      assign r_data[s] = r.data[s*SlotW+Lsb+:SliceW];
      assign w_data[s] = w.data[s*SlotW+Lsb+:SliceW];
    end

    bry_pack_slice #(
        .Lsb(Lsb)
    ) u_slice (
        .clk       (clk),
        .sb_valid  (sb_valid),
        .sb_row    (sb_row),
        .sb_buf    (sb_buf),
        .sb_sel    (sb_sel),
        .hdr_slots (slice_hdr),
        .pop_r_late(pop_r_late),
        .pop_w_late(pop_w_late),
        .rd_buf    (rd_buf),
        .out_row1  (out_row1),
        .r_data    (r_data),
        .w_data    (w_data),
        .w_strb    (w.strb[Lsb+:SliceW]),
        .slots     (slice_slots[slice])
    );

    for (genvar p = 0; p < SlotsPerRow; p++) begin : g_out
      assign payload.slots[p*SlotW+Lsb+:SliceW] = slice_slots[slice][p];
    end
  end

endmodule
