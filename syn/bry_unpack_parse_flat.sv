// bry_unpack message parse for layout on its own

module bry_unpack_parse_flat
  import bry_pkg::*;
#(
    localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1),
    localparam int unsigned SpanW = $clog2(SlotsPerFlit + MaxMsgSlots)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          in_valid,
    input  logic [SlotsPerFlit*SlotW-1:0] in_slots,
    output logic                          out_valid,
    output logic [SlotsPerFlit*SlotW-1:0] out_slots,
    output logic [      SlotsPerFlit-1:0] out_hdr,
    output logic [             SpanW-1:0] out_skip_in,
    output logic [             SpanW-1:0] out_skip_out
);

  bry_unpack_parse u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (in_valid),
      .in_slots    (in_slots),
      .out_valid   (out_valid),
      .out_slots   (out_slots),
      .out_hdr     (out_hdr),
      .out_skip_in (out_skip_in),
      .out_skip_out(out_skip_out)
  );

endmodule
