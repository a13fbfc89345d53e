// bry_pack datapath slice 0 for layout on its own

module bry_pack_slice0_flat
  import bry_pkg::*;
  import bry_pack_pkg::*;
#(
    localparam int unsigned Lsb = 0 * SliceW,
    localparam int unsigned SliceHdrW = slice_hdr_w(Lsb)
) (
    input  logic                                     clk,
    // Second stage from the row decision
    input  logic                                     sb_valid,
    input  logic                                     sb_row,
    input  logic                                     sb_buf,
    input  logic [SlotsPerRow*$bits(slot_sel_t)-1:0] sb_sel,
    input  logic [        SlotsPerRow*SliceHdrW-1:0] hdr_slots,
    input  logic                                     pop_r_late,
    input  logic                                     pop_w_late,
    input  logic                                     rd_buf,
    input  logic                                     out_row1,
    // Staging heads, bits of every slot of the beat
    input  logic [             BeatSlots*SliceW-1:0] r_data,
    input  logic [             BeatSlots*SliceW-1:0] w_data,
    input  logic [                       SliceW-1:0] w_strb,
    // Payload row bits of every slot to bry_replay
    output logic [           SlotsPerRow*SliceW-1:0] slots
);

  bry_pack_slice #(
      .Lsb(Lsb)
  ) u_slice (
      .clk       (clk),
      .sb_valid  (sb_valid),
      .sb_row    (sb_row),
      .sb_buf    (sb_buf),
      .sb_sel    (sb_sel),
      .hdr_slots (hdr_slots),
      .pop_r_late(pop_r_late),
      .pop_w_late(pop_w_late),
      .rd_buf    (rd_buf),
      .out_row1  (out_row1),
      .r_data    (r_data),
      .w_data    (w_data),
      .w_strb    (w_strb),
      .slots     (slots)
  );

endmodule
