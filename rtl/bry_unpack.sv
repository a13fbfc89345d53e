// Receive slot parser and buffers

module bry_unpack #(
    parameter int unsigned RBufBeats  = bry_pkg::RBufBeats,
    parameter int unsigned WBufBeats  = bry_pkg::WBufBeats,
    parameter int unsigned QueueDepth = bry_pkg::QueueDepth
) (
    input logic               clk,
    input logic               rst_n,
          bry_release_if.dst  release_in,
          bry_r_if.src        r_out,
          bry_b_if.src        b_out,
          bry_ax_if.src       aw_out,
          bry_ax_if.src       ar_out,
          bry_w_if.src        w_out,
          bry_credit_if.src   credit,
          bry_link_if.dst     link,
          bry_event_if.unpack evt
);

  import bry_pkg::*;

  localparam int unsigned MaxMsgSlots = 1 + MaxMsgBeats * (BeatSlots + 1);
  localparam int unsigned SpanW = $clog2(SlotsPerFlit + MaxMsgSlots);
  localparam int unsigned BW = $bits(axi_b_t);
  localparam int unsigned RWordW = RSideW + DataW;
  localparam int unsigned WWordW = 1 + StrbW + DataW;
  localparam int unsigned RCountW = $clog2(RBufBeats + 1);
  localparam int unsigned WCountW = $clog2(WBufBeats + 1);
  localparam int unsigned QCountW = $clog2(QueueDepth + 1);

  // Parse message boundaries
  logic parse_valid;
  logic [SlotsPerFlit-1:0][SlotW-1:0] parse_slots;
  logic [SlotsPerFlit-1:0] parse_hdr;
  logic [SpanW-1:0] parse_skip_in;
  logic [SpanW-1:0] parse_skip_out;

  bry_unpack_parse u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (link.clear),
      .in_valid    (release_in.valid),
      .in_slots    (release_in.slots),
      .out_valid   (parse_valid),
      .out_slots   (parse_slots),
      .out_hdr     (parse_hdr),
      .out_skip_in (parse_skip_in),
      .out_skip_out(parse_skip_out)
  );

  // Assemble beats and requests
  logic [1:0] r_push;
  logic [1:0][RWordW-1:0] r_word;
  logic [1:0] w_push;
  logic [1:0][WWordW-1:0] w_word;
  logic [1:0] aw_push;
  logic [1:0][AxW-1:0] aw_req;
  logic [1:0] ar_push;
  logic [1:0][AxW-1:0] ar_req;
  logic [1:0] b_push;
  logic [1:0][BW-1:0] b_resp;
  logic proto_err;

  bry_unpack_place u_place (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (link.clear),
      .in_valid   (parse_valid),
      .in_slots   (parse_slots),
      .in_hdr     (parse_hdr),
      .in_skip_in (parse_skip_in),
      .in_skip_out(parse_skip_out),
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

  // Buffer beats and requests, two writes a cycle each
  logic [1:0] r_room;
  logic [RWordW-1:0] r_head;
  logic [RCountW-1:0] r_count;
  logic [1:0] w_room;
  logic [WWordW-1:0] w_head;
  logic [WCountW-1:0] w_count;
  logic [1:0] aw_room;
  logic [QCountW-1:0] aw_count;
  logic [1:0] ar_room;
  logic [QCountW-1:0] ar_count;
  logic [1:0] b_room;
  logic [QCountW-1:0] b_count;

  bry_fifo_2w #(
      .Width(RWordW),
      .Depth(RBufBeats)
  ) u_r_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in0_valid(r_push[0]),
      .in0_ready(r_room[0]),
      .in0_data (r_word[0]),
      .in1_valid(r_push[1]),
      .in1_ready(r_room[1]),
      .in1_data (r_word[1]),
      .out_valid(r_out.valid),
      .out_ready(r_out.ready),
      .out_data (r_head),
      .count    (r_count)
  );

  assign r_out.data = r_head[DataW-1:0];
  assign r_out.side = r_side_t'(r_head[DataW+:RSideW]);

  bry_fifo_2w #(
      .Width(WWordW),
      .Depth(WBufBeats)
  ) u_w_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in0_valid(w_push[0]),
      .in0_ready(w_room[0]),
      .in0_data (w_word[0]),
      .in1_valid(w_push[1]),
      .in1_ready(w_room[1]),
      .in1_data (w_word[1]),
      .out_valid(w_out.valid),
      .out_ready(w_out.ready),
      .out_data (w_head),
      .count    (w_count)
  );

  assign w_out.data = w_head[DataW-1:0];
  assign w_out.strb = w_head[DataW+:StrbW];
  assign w_out.last = w_head[WWordW-1];

  bry_fifo_2w #(
      .Width(AxW),
      .Depth(QueueDepth)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in0_valid(aw_push[0]),
      .in0_ready(aw_room[0]),
      .in0_data (aw_req[0]),
      .in1_valid(aw_push[1]),
      .in1_ready(aw_room[1]),
      .in1_data (aw_req[1]),
      .out_valid(aw_out.valid),
      .out_ready(aw_out.ready),
      .out_data (aw_out.ax),
      .count    (aw_count)
  );

  bry_fifo_2w #(
      .Width(AxW),
      .Depth(QueueDepth)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in0_valid(ar_push[0]),
      .in0_ready(ar_room[0]),
      .in0_data (ar_req[0]),
      .in1_valid(ar_push[1]),
      .in1_ready(ar_room[1]),
      .in1_data (ar_req[1]),
      .out_valid(ar_out.valid),
      .out_ready(ar_out.ready),
      .out_data (ar_out.ax),
      .count    (ar_count)
  );

  bry_fifo_2w #(
      .Width(BW),
      .Depth(QueueDepth)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in0_valid(b_push[0]),
      .in0_ready(b_room[0]),
      .in0_data (b_resp[0]),
      .in1_valid(b_push[1]),
      .in1_ready(b_room[1]),
      .in1_data (b_resp[1]),
      .out_valid(b_out.valid),
      .out_ready(b_out.ready),
      .out_data (b_out.b),
      .count    (b_count)
  );

  // Count freed entries for the credit returns
  bry_unpack_credit u_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (link.clear),
      .r_out ({r_out.valid, r_out.ready}),
      .w_out ({w_out.valid, w_out.ready}),
      .aw_out({aw_out.valid, aw_out.ready}),
      .ar_out({ar_out.valid, ar_out.ready}),
      .b_out ({b_out.valid, b_out.ready}),
      .freed (credit.freed)
  );

  assign evt.unpack_proto_err = proto_err;

endmodule
