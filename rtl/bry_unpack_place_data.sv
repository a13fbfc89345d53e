// Bit slice of beat assembly

module bry_unpack_place_data
  import bry_pkg::*;
#(
    parameter  int unsigned SliceW = SlotW,
    localparam int unsigned PosW   = $clog2(SlotsPerFlit + 1)
) (
    input  logic                                clk,
    input  logic                                in_valid,
    input  logic [SlotsPerFlit-1:0][SliceW-1:0] in_slots,
    input  logic                                e_valid,
    input  logic [        PosW-1:0]             lane0_pos,
    input  logic                                lane0_strobe,
    input  logic [        PosW-2:0]             lane1_end,
    input  logic                                lane1_strobe,
    input  logic                                lane0_r,
    input  logic                                lane0_w,
    output logic [   BeatSlots-1:0][SliceW-1:0] r_data0,
    output logic [   BeatSlots-1:0][SliceW-1:0] w_data0,
    output logic [   BeatSlots-1:0][SliceW-1:0] data1,
    output logic [      SliceW-1:0]             w_strb0,
    output logic [      SliceW-1:0]             strb1
);

  localparam int unsigned TailSlots = BeatSlots;
  localparam int unsigned WindowSlots = TailSlots + SlotsPerFlit;
  localparam int unsigned WinW = $clog2(WindowSlots);

  // Register the flit
  logic [SlotsPerFlit-1:0][SliceW-1:0] e_slots;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      e_slots <= in_slots;
    end
  end

  // Keep the end of the previous flit for beats that started there
  logic [  TailSlots-1:0][SliceW-1:0] held_q;
  logic [WindowSlots-1:0][SliceW-1:0] window;

  always_ff @(posedge clk) begin
    if (e_valid) begin
      held_q <= e_slots[SlotsPerFlit-1-:TailSlots];
    end
  end

  assign window = {e_slots, held_q};

  // Gather the data and strobe bits of each beat
  //
  // The last data slot of a beat sits at its position, so its first data slot
  // is window entry pos + 1 and its strobe slot, when present, entry pos.
  logic [BeatSlots-1:0][SliceW-1:0] data0;
  logic [SliceW-1:0] strb0;

  always_comb begin
    for (int m = 0; m < BeatSlots; m++) begin
      data0[m] = window[WinW'(lane0_pos)+WinW'(m)+1'b1];
      data1[m] = e_slots[PosW'(lane1_end)+PosW'(m)+1'b1];
    end
    strb0 = lane0_strobe ? window[lane0_pos] : '1;
    strb1 = lane1_strobe ? e_slots[lane1_end] : '1;
  end

  // Fill write port 0 of each buffer
  assign r_data0 = lane0_r ? data0 : data1;
  assign w_data0 = lane0_w ? data0 : data1;
  assign w_strb0 = lane0_w ? strb0 : strb1;

endmodule
