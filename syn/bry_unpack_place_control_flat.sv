// bry_unpack_place lanes and queue entries for layout on their own

module bry_unpack_place_control_flat
  import bry_pkg::*;
#(
    localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1),
    localparam int unsigned SpanW = $clog2(SlotsPerFlit + MaxMsgSlots),
    localparam int unsigned FieldW = TagW + AxW,
    localparam int unsigned PosW = $clog2(SlotsPerFlit + 1),
    localparam int unsigned BW = $bits(axi_b_t)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           in_valid,
    input  logic [SlotsPerFlit*FieldW-1:0] in_fields,
    input  logic [       SlotsPerFlit-1:0] in_hdr,
    input  logic [              SpanW-1:0] in_skip_in,
    input  logic [              SpanW-1:0] in_skip_out,
    output logic                           e_valid,
    output logic [               PosW-1:0] lane0_pos,
    output logic                           lane0_strobe,
    output logic [               PosW-2:0] lane1_end,
    output logic                           lane1_strobe,
    output logic                           lane0_r,
    output logic                           lane0_w,
    output logic [                    1:0] r_push,
    output logic [           2*RSideW-1:0] r_side,
    output logic [                    1:0] w_push,
    output logic [                    1:0] w_last,
    output logic [                    1:0] aw_push,
    output logic [              2*AxW-1:0] aw_req,
    output logic [                    1:0] ar_push,
    output logic [              2*AxW-1:0] ar_req,
    output logic [                    1:0] b_push,
    output logic [               2*BW-1:0] b_resp,
    output logic                           proto_err
);

  bry_unpack_place_control u_control (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (in_valid),
      .in_fields   (in_fields),
      .in_hdr      (in_hdr),
      .in_skip_in  (in_skip_in),
      .in_skip_out (in_skip_out),
      .e_valid     (e_valid),
      .lane0_pos   (lane0_pos),
      .lane0_strobe(lane0_strobe),
      .lane1_end   (lane1_end),
      .lane1_strobe(lane1_strobe),
      .lane0_r     (lane0_r),
      .lane0_w     (lane0_w),
      .r_push      (r_push),
      .r_side      (r_side),
      .w_push      (w_push),
      .w_last      (w_last),
      .aw_push     (aw_push),
      .aw_req      (aw_req),
      .ar_push     (ar_push),
      .ar_req      (ar_req),
      .b_push      (b_push),
      .b_resp      (b_resp),
      .proto_err   (proto_err)
  );

endmodule
