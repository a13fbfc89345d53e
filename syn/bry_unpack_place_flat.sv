// bry_unpack beat assembly for layout on its own

module bry_unpack_place_flat
  import bry_pkg::*;
#(
    localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1),
    localparam int unsigned SpanW = $clog2(SlotsPerFlit + MaxMsgSlots),
    localparam int unsigned RWordW = RSideW + DataW,
    localparam int unsigned WWordW = 1 + StrbW + DataW,
    localparam int unsigned BW = $bits(axi_b_t)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          in_valid,
    input  logic [SlotsPerFlit*SlotW-1:0] in_slots,
    input  logic [      SlotsPerFlit-1:0] in_hdr,
    input  logic [             SpanW-1:0] in_skip_in,
    input  logic [             SpanW-1:0] in_skip_out,
    output logic [                   1:0] r_push,
    output logic [          2*RWordW-1:0] r_word,
    output logic [                   1:0] w_push,
    output logic [          2*WWordW-1:0] w_word,
    output logic [                   1:0] aw_push,
    output logic [             2*AxW-1:0] aw_req,
    output logic [                   1:0] ar_push,
    output logic [             2*AxW-1:0] ar_req,
    output logic [                   1:0] b_push,
    output logic [              2*BW-1:0] b_resp,
    output logic                          proto_err
);

  bry_unpack_place u_place (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (in_valid),
      .in_slots   (in_slots),
      .in_hdr     (in_hdr),
      .in_skip_in (in_skip_in),
      .in_skip_out(in_skip_out),
      .r_push     (r_push),
      .r_word     (r_word),
      .w_push     (w_push),
      .w_word     (w_word),
      .aw_push    (aw_push),
      .aw_req     (aw_req),
      .ar_push    (ar_push),
      .ar_req     (ar_req),
      .b_push     (b_push),
      .b_resp     (b_resp),
      .proto_err  (proto_err)
  );

endmodule
