// Entries that a released flit adds to each receive buffer

module bry_fv_count
  import bry_pkg::*;
#(
    localparam int unsigned Body = SlotW - 1,
    localparam int unsigned IsR = SlotW - 2,
    localparam int unsigned ChunkLsb = SlotW - 5,
    localparam int unsigned Strobe = SlotW - 6
) (
    input  logic [SlotsPerFlit-1:0][SlotW-1:0] slots,
    output logic [    Channels-1:0][      1:0] count
);

  localparam int unsigned ChunkW = $clog2(BeatSlots);

  // Count beat ends from the marks that the formal staging puts in every data and strobe slot,
  // and requests and B responses from the tags of the other slots
  always_comb begin
    logic [ChunkW-1:0] chunk;
    logic [  TagW-1:0] tag;
    count = '0;
    for (int p = 0; p < SlotsPerFlit; p++) begin
      chunk = slots[p][ChunkLsb+:ChunkW];
      tag   = slots[p][TagW-1:0];
      if (slots[p][Body]) begin
        if (!slots[p][Strobe] && (chunk == ChunkW'(BeatSlots - 1))) begin
          if (slots[p][IsR]) count[ChR] = count[ChR] + 1'b1;
          else count[ChW] = count[ChW] + 1'b1;
        end
      end else begin
        if (tag == MsgAw) count[ChAw] = count[ChAw] + 1'b1;
        if (tag == MsgAr) count[ChAr] = count[ChAr] + 1'b1;
        if (tag == MsgB) count[ChB] = count[ChB] + 1'b1;
      end
    end
  end

endmodule
