// Beat assembly and queue entries of parsed flits

module bry_unpack_place
  import bry_pkg::*;
#(
    localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1),
    localparam int unsigned SpanW = $clog2(SlotsPerFlit + MaxMsgSlots),
    localparam int unsigned RWordW = RSideW + DataW,
    localparam int unsigned WWordW = 1 + StrbW + DataW,
    localparam int unsigned BW = $bits(axi_b_t)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                in_valid,
    input  logic [SlotsPerFlit-1:0][ SlotW-1:0] in_slots,
    input  logic [SlotsPerFlit-1:0]             in_hdr,
    input  logic [       SpanW-1:0]             in_skip_in,
    input  logic [       SpanW-1:0]             in_skip_out,
    output logic [             1:0]             r_push,
    output logic [             1:0][RWordW-1:0] r_word,
    output logic [             1:0]             w_push,
    output logic [             1:0][WWordW-1:0] w_word,
    output logic [             1:0]             aw_push,
    output logic [             1:0][   AxW-1:0] aw_req,
    output logic [             1:0]             ar_push,
    output logic [             1:0][   AxW-1:0] ar_req,
    output logic [             1:0]             b_push,
    output logic [             1:0][    BW-1:0] b_resp,
    output logic                                proto_err
);

  localparam int unsigned PosW = $clog2(SlotsPerFlit + 1);
  localparam int unsigned FieldW = TagW + AxW;
  localparam int unsigned Slices = 2;
  localparam int unsigned SliceW = SlotW / Slices;

  // Split the slots into the header fields and the data slices
  logic [SlotsPerFlit-1:0][FieldW-1:0] in_fields;
  logic [Slices-1:0][SlotsPerFlit-1:0][SliceW-1:0] slice_slots;

  always_comb begin
    for (int p = 0; p < SlotsPerFlit; p++) begin
      in_fields[p] = in_slots[p][FieldW-1:0];
      for (int s = 0; s < Slices; s++) begin
        slice_slots[s][p] = in_slots[p][s*SliceW+:SliceW];
      end
    end
  end

  // Find the beats and register the queue entries
  logic e_valid;
  logic [PosW-1:0] lane0_pos;
  logic lane0_strobe;
  logic [PosW-2:0] lane1_end;
  logic lane1_strobe;
  logic lane0_r;
  logic lane0_w;
  logic [1:0][RSideW-1:0] r_side;
  logic [1:0] w_last;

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

  // Assemble the beats slice by slice
  logic [Slices-1:0][BeatSlots-1:0][SliceW-1:0] r_data0;
  logic [Slices-1:0][BeatSlots-1:0][SliceW-1:0] w_data0;
  logic [Slices-1:0][BeatSlots-1:0][SliceW-1:0] data1;
  logic [Slices-1:0][SliceW-1:0] w_strb0;
  logic [Slices-1:0][SliceW-1:0] strb1;

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    bry_unpack_place_data #(
        .SliceW(SliceW)
    ) u_data (
        .clk         (clk),
        .in_valid    (in_valid),
        .in_slots    (slice_slots[s]),
        .e_valid     (e_valid),
        .lane0_pos   (lane0_pos),
        .lane0_strobe(lane0_strobe),
        .lane1_end   (lane1_end),
        .lane1_strobe(lane1_strobe),
        .lane0_r     (lane0_r),
        .lane0_w     (lane0_w),
        .r_data0     (r_data0[s]),
        .w_data0     (w_data0[s]),
        .data1       (data1[s]),
        .w_strb0     (w_strb0[s]),
        .strb1       (strb1[s])
    );
  end

  // Join the slices into the buffer words
  logic [1:0][BeatSlots-1:0][SlotW-1:0] r_data;
  logic [1:0][BeatSlots-1:0][SlotW-1:0] w_data;
  logic [1:0][StrbW-1:0] w_strb;

  always_comb begin
    for (int s = 0; s < Slices; s++) begin
      for (int m = 0; m < BeatSlots; m++) begin
        r_data[0][m][s*SliceW+:SliceW] = r_data0[s][m];
        r_data[1][m][s*SliceW+:SliceW] = data1[s][m];
        w_data[0][m][s*SliceW+:SliceW] = w_data0[s][m];
        w_data[1][m][s*SliceW+:SliceW] = data1[s][m];
      end
      w_strb[0][s*SliceW+:SliceW] = w_strb0[s];
      w_strb[1][s*SliceW+:SliceW] = strb1[s];
    end
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      r_word[l] = {r_side[l], r_data[l]};
      w_word[l] = {w_last[l], w_strb[l], w_data[l]};
    end
  end

endmodule
