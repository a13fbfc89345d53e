// Slot packer datapath slice

module bry_pack_slice
  import bry_pkg::*;
  import bry_pack_pkg::*;
#(
    parameter int unsigned Lsb = 0,
    localparam int unsigned SliceHdrW = slice_hdr_w(Lsb)
) (
    input logic clk,
    input logic sb_valid,
    input logic sb_row,
    input logic sb_buf,
    input slot_sel_t [SlotsPerRow-1:0] sb_sel,
    input logic [SlotsPerRow-1:0][SliceHdrW-1:0] hdr_slots,
    input logic pop_r_late,
    input logic pop_w_late,
    input logic rd_buf,
    input logic out_row1,
    input logic [BeatSlots-1:0][SliceW-1:0] r_data,
    input logic [BeatSlots-1:0][SliceW-1:0] w_data,
    input logic [SliceW-1:0] w_strb,
    output logic [SlotsPerRow-1:0][SliceW-1:0] slots
);

  localparam int unsigned Row1Slots = SlotsPerFlit - SlotsPerRow;

  // Staging heads of the last cycle and the beat held for later rows
  logic [BeatSlots-1:0][SliceW-1:0] r_head;
  logic [BeatSlots-1:0][SliceW-1:0] w_head;
  logic [SliceW-1:0] w_head_strb;
  logic [BeatSlots-1:0][SliceW-1:0] beat_data;

  // Flit buffers
  logic [SlotsPerRow-1:0][SliceW-1:0] row_slots;
  logic [SlotsPerRow-1:0][SliceW-1:0] flit_row0[2];
  logic [Row1Slots-1:0][SliceW-1:0] flit_row1[2];

  // Capture staging heads every cycle
  always_ff @(posedge clk) begin
    r_head <= r_data;
    w_head <= w_data;
    w_head_strb <= w_strb;
  end

  // Hold a popped beat for the rows after its first. The first row reads the staging head
  // registered in the pop cycle, so the late pop decision never enables a wide register.
  always_ff @(posedge clk) begin
    if (pop_r_late) beat_data <= r_head;
    else if (pop_w_late) beat_data <= w_head;
  end

  // Assemble the row in the second stage
  always_comb begin
    logic [BeatSlots-1:0][SliceW-1:0] source_beat;

    for (int p = 0; p < SlotsPerRow; p++) begin
      if (!sb_sel[p].fresh) source_beat = beat_data;
      else if (pop_w_late) source_beat = w_head;
      else source_beat = r_head;
      unique case (sb_sel[p].src)
        SrcStrb: row_slots[p] = w_head_strb;
        SrcData: row_slots[p] = source_beat[sb_sel[p].slot];
        default: row_slots[p] = SliceW'(hdr_slots[p]);
      endcase
    end
  end

  // Write rows into the flit buffers
  always_ff @(posedge clk) begin
    if (sb_valid && !sb_row) flit_row0[sb_buf] <= row_slots;
    if (sb_valid && sb_row) flit_row1[sb_buf] <= row_slots[Row1Slots-1:0];
  end

  assign slots = out_row1 ? (SlotsPerRow * SliceW)'(flit_row1[rd_buf]) : flit_row0[rd_buf];

endmodule
