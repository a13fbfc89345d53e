// Body marks in formal staging data

module bry_fv_mark
  import bry_pkg::*;
#(
    localparam int unsigned Body = SlotW - 1,
    localparam int unsigned IsR = SlotW - 2,
    localparam int unsigned ChunkLsb = SlotW - 5,
    localparam int unsigned Strobe = SlotW - 6
) (
    input  logic [DataW-1:0] r_in,
    input  logic [DataW-1:0] w_in,
    input  logic [StrbW-1:0] strb_in,
    output logic [DataW-1:0] r_out,
    output logic [DataW-1:0] w_out,
    output logic [StrbW-1:0] strb_out
);

  localparam int unsigned ChunkW = $clog2(BeatSlots);

  always_comb begin
    r_out = r_in;
    w_out = w_in;
    strb_out = strb_in;
    for (int m = 0; m < BeatSlots; m++) begin
      r_out[m*SlotW+Body] = 1'b1;
      r_out[m*SlotW+IsR] = 1'b1;
      r_out[m*SlotW+ChunkLsb+:ChunkW] = ChunkW'(m);
      r_out[m*SlotW+Strobe] = 1'b0;
      w_out[m*SlotW+Body] = 1'b1;
      w_out[m*SlotW+IsR] = 1'b0;
      w_out[m*SlotW+ChunkLsb+:ChunkW] = ChunkW'(m);
      w_out[m*SlotW+Strobe] = 1'b0;
    end
    strb_out[Body] = 1'b1;
    strb_out[IsR] = 1'b0;
    strb_out[Strobe] = 1'b1;
  end

endmodule
