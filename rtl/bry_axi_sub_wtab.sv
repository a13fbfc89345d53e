// Outstanding writes, W routing and B return

module bry_axi_sub_wtab
  import bry_pkg::*;
#(
    parameter int unsigned Entries = MaxOutstanding
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  alloc,
    input  logic        [IdW-1:0] alloc_id,
    input  logic                  alloc_local,
    output logic                  full,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic                  wlast,
    output logic                  stage_push,
    input  logic                  stage_ready,
           bry_b_if.dst           b_rx,
    output logic                  bvalid,
    input  logic                  bready,
    output logic        [IdW-1:0] bid,
    output logic        [    1:0] bresp
);

  localparam int unsigned IndexW = $clog2(Entries);

  logic   [           IndexW-1:0] free_index;
  logic   [          Entries-1:0] wlast_seen_q;
  logic   [          Entries-1:0] answer_sel;
  logic   [          Entries-1:0] valid;
  logic   [          Entries-1:0] local_mask;
  logic                           order_in_ready;
  logic                           order_valid;
  logic   [$clog2(Entries+1)-1:0] order_count;
  logic   [           IndexW-1:0] order_index;
  logic                           head_local;
  logic                           w_fire;
  logic                           rx_last;
  logic                           resp_valid;
  logic                           resp_ready;
  logic                           resp_local;
  logic   [              IdW-1:0] local_id;
  logic                           resp_last;
  axi_b_t                         resp;
  axi_b_t                         presented;
  logic                           presented_valid;
  logic                           order_count_unused;

  // Queue write entries in AW order for their W bursts
  bry_fifo #(
      .Width(IndexW),
      .Depth(Entries)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (alloc),
      .in_ready (order_in_ready),
      .in_data  (free_index),
      .out_valid(order_valid),
      .out_ready(w_fire && wlast),
      .out_data (order_index),
      .count    (order_count)
  );

  // Only the order matters, and every B retires its write
  assign order_count_unused = ^{order_count, rx_last, resp_last, answer_sel, valid, order_in_ready};

  // Stage beats of remote bursts and discard those of local ones
  assign head_local = local_mask[order_index];
  assign wready = rst_n && order_valid && (head_local || stage_ready);
  assign w_fire = wvalid && wready;
  assign stage_push = w_fire && !head_local;

  // Mark WLAST taken, B waits for it
  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (alloc && (free_index == IndexW'(i))) begin
        wlast_seen_q[i] <= 1'b0;
      end else if (w_fire && wlast && (order_index == IndexW'(i))) begin
        wlast_seen_q[i] <= 1'b1;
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
      .port_done   (bvalid && bready),
      .full        (full),
      .free_index  (free_index),
      .ready_mask  (wlast_seen_q),
      .last_mask   ({Entries{1'b1}}),
      .rx_valid    (b_rx.valid),
      .rx_id       (b_rx.b.id),
      .rx_ready    (b_rx.ready),
      .rx_last     (rx_last),
      .out_valid   (resp_valid),
      .out_ready   (resp_ready),
      .out_local   (resp_local),
      .out_local_id(local_id),
      .out_last    (resp_last),
      .answer_sel  (answer_sel),
      .valid       (valid),
      .local_mask  (local_mask)
  );

  // Form the response, SLVERR for a local completion
  assign resp = resp_local ? '{resp: RespSlverr, id: local_id} : b_rx.b;

  // Register the B outputs. A presented response is not part of the clear,
  // and a response queued behind it becomes SLVERR.
  localparam axi_b_t ScrubKeep = '{resp: 2'b00, id: '1};
  localparam axi_b_t ScrubSet = '{resp: RespSlverr, id: '0};

  bry_skid #(
      .Width    ($bits(axi_b_t)),
      .ScrubKeep(ScrubKeep),
      .ScrubSet (ScrubSet)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .scrub    (clear),
      .in_valid (resp_valid),
      .in_ready (resp_ready),
      .in_data  (resp),
      .out_valid(presented_valid),
      .out_ready(bready),
      .out_data (presented)
  );

  assign bvalid = rst_n && presented_valid;
  assign bid = presented.id;
  assign bresp = presented.resp;

endmodule
