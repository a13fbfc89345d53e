// bry_unpack_place data slice for layout on its own

module bry_unpack_place_data_flat
  import bry_pkg::*;
#(
    localparam int unsigned SliceW = SlotW / 2,
    localparam int unsigned PosW   = $clog2(SlotsPerFlit + 1)
) (
    input  logic                           clk,
    input  logic                           in_valid,
    input  logic [SlotsPerFlit*SliceW-1:0] in_slots,
    input  logic                           e_valid,
    input  logic [               PosW-1:0] lane0_pos,
    input  logic                           lane0_strobe,
    input  logic [               PosW-2:0] lane1_end,
    input  logic                           lane1_strobe,
    input  logic                           lane0_r,
    input  logic                           lane0_w,
    output logic [   BeatSlots*SliceW-1:0] r_data0,
    output logic [   BeatSlots*SliceW-1:0] w_data0,
    output logic [   BeatSlots*SliceW-1:0] data1,
    output logic [             SliceW-1:0] w_strb0,
    output logic [             SliceW-1:0] strb1
);

  bry_unpack_place_data #(
      .SliceW(SliceW)
  ) u_data (
      .clk         (clk),
      .in_valid    (in_valid),
      .in_slots    (in_slots),
      .e_valid     (e_valid),
      .lane0_pos   (lane0_pos),
      .lane0_strobe(lane0_strobe),
      .lane1_end   (lane1_end),
      .lane1_strobe(lane1_strobe),
      .lane0_r     (lane0_r),
      .lane0_w     (lane0_w),
      .r_data0     (r_data0),
      .w_data0     (w_data0),
      .data1       (data1),
      .w_strb0     (w_strb0),
      .strb1       (strb1)
  );

endmodule
