// Outstanding reads and R return

module bry_axi_sub_rtab
  import bry_pkg::*;
#(
    parameter int unsigned Entries = MaxOutstanding
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    alloc,
    input  logic        [  IdW-1:0] alloc_id,
    input  logic        [ LenW-1:0] alloc_len,
    input  logic                    alloc_local,
    output logic                    full,
           bry_r_if.dst             r_rx,
    output logic                    rvalid,
    input  logic                    rready,
    output logic        [  IdW-1:0] rid,
    output logic        [DataW-1:0] rdata,
    output logic        [      1:0] rresp,
    output logic                    rlast
);

  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned BeatW = RSideW + DataW;

  typedef struct packed {
    r_side_t          side;
    logic [DataW-1:0] data;
  } r_beat_t;

  logic    [ IndexW-1:0] free_index;
  logic    [Entries-1:0] last_mask;
  logic    [Entries-1:0] answer_sel;
  logic    [Entries-1:0] valid;
  logic    [Entries-1:0] local_mask;
  logic    [   LenW-1:0] remain_q           [Entries];
  logic                  rx_last;
  logic                  beat_valid;
  logic                  beat_ready;
  logic                  beat_local;
  logic    [    IdW-1:0] local_id;
  logic                  beat_last;
  r_beat_t               beat;
  r_beat_t               presented;
  logic                  presented_valid;
  logic                  table_state_unused;

  // Count remaining beats per read
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      last_mask[i] = (remain_q[i] == '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (alloc && (free_index == IndexW'(i))) begin
        remain_q[i] <= alloc_len;
      end else if (answer_sel[i]) begin
        remain_q[i] <= remain_q[i] - 1'b1;
      end
    end
  end

  bry_axi_sub_order #(
      .Entries(Entries)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .alloc       (alloc),
      .alloc_id    (alloc_id),
      .alloc_local (alloc_local),
      .port_done   (rvalid && rready && rlast),
      .full        (full),
      .free_index  (free_index),
      .ready_mask  ({Entries{1'b1}}),
      .last_mask   (last_mask),
      .rx_valid    (r_rx.valid),
      .rx_id       (r_rx.side.id),
      .rx_ready    (r_rx.ready),
      .rx_last     (rx_last),
      .out_valid   (beat_valid),
      .out_ready   (beat_ready),
      .out_local   (beat_local),
      .out_local_id(local_id),
      .out_last    (beat_last),
      .answer_sel  (answer_sel),
      .valid       (valid),
      .local_mask  (local_mask)
  );

  assign table_state_unused = ^{valid, local_mask, rx_last};

  // Form the beat, zero data with SLVERR for a local completion
  always_comb begin
    if (beat_local) begin
      beat.side = '{last: beat_last, resp: RespSlverr, id: local_id};
      beat.data = '0;
    end else begin
      beat.side = r_rx.side;
      beat.data = r_rx.data;
    end
  end

  // Register the R outputs. A presented beat is not part of the clear, and a
  // beat queued behind it becomes SLVERR with zero data.
  localparam r_beat_t ScrubKeep = '{side: '{last: 1'b1, resp: 2'b00, id: '1}, data: '0};
  localparam r_beat_t ScrubSet = '{side: '{last: 1'b0, resp: RespSlverr, id: '0}, data: '0};
  localparam r_beat_t ResetMask = '{side: '1, data: '0};

  bry_skid #(
      .Width    (BeatW),
      .ScrubKeep(ScrubKeep),
      .ScrubSet (ScrubSet),
      .ResetMask(ResetMask)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .scrub    (clear),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat),
      .out_valid(presented_valid),
      .out_ready(rready),
      .out_data (presented)
  );

  assign rvalid = rst_n && presented_valid;
  assign rid = presented.side.id;
  assign rdata = presented.data;
  assign rresp = presented.side.resp;
  assign rlast = presented.side.last;

endmodule
