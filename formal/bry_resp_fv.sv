// Formal harness of the response bound across two linked sides

module bry_resp_fv #(
    parameter int unsigned SeqW = 4,
    parameter int unsigned Depth = 4,
    parameter int unsigned NakHoldoff = 4,
    parameter int unsigned ReplayTimeout = 16,
    parameter int unsigned RespWeight = 2,
    parameter int unsigned StageDepth = 4,
    parameter int unsigned UnpackLatency = 5,
    parameter int unsigned RespBound = 33,
    parameter int unsigned RespCover = 16,
    parameter int unsigned CreditReturn = 13
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    input logic                                                               m_r_valid,
    input bry_pkg::r_side_t                                                   m_r_side,
    input logic                                                               m_b_valid,
    input bry_pkg::axi_b_t                                                    m_b,
    input logic                                                               aw_valid,
    input logic                                                               ar_valid,
    input logic             [bry_pkg::MaxMsgBeats-1:0]                        w_valid,
    input logic             [bry_pkg::MaxMsgBeats-1:0]                        w_last,
    input logic             [bry_pkg::MaxMsgBeats-1:0]                        w_full,
    input logic             [                     1:0][bry_pkg::Channels-1:0] pop
);

  import bry_pkg::*;

  localparam int unsigned Near = 0;
  localparam int unsigned Far = 1;
  localparam int unsigned PendW = 8;
  localparam int unsigned AgeW = $clog2(RespBound + 2);
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned BW = $bits(axi_b_t);

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q != !rst_n);

  bry_link_if link[2] ();
  bry_flit_if tx[2] ();
  bry_flit_if rx[2] ();
  bry_credit_if credit[2] ();

  logic [1:0][Channels-1:0][CreditW-1:0] held;
  logic [1:0][Channels-1:0] popped;
  logic r_push;
  logic b_push;

  for (genvar side = 0; side < 2; side++) begin : g_side
    bry_ax_if aw_stage ();
    bry_ax_if ar_stage ();
    bry_wstage_if w_stage ();
    bry_rstage_if r_stage ();
    bry_b_if b_stage ();
    bry_release_if released ();

    // Hold the link in RUN with short timers
    assign link[side].clear = 1'b0;
    assign link[side].open = 1'b1;
    assign link[side].data_ok = 1'b1;
    assign link[side].full_resend = 1'b0;
    assign link[side].state = LinkRun;
    assign link[side].resp_weight = 4'(RespWeight);
    assign link[side].nak_holdoff = 12'(NakHoldoff);
    assign link[side].replay_timeout = 16'(ReplayTimeout);

    // Mark the data of every staged beat for bry_fv_count
    logic [DataW-1:0] r_marked;
    logic [DataW-1:0] w_marked;
    logic [StrbW-1:0] strb_marked;

    bry_fv_mark u_mark (
        .r_in    ('0),
        .w_in    ('0),
        .strb_in ('0),
        .r_out   (r_marked),
        .w_out   (w_marked),
        .strb_out(strb_marked)
    );

    if (side == Far) begin : g_far
      // Stage the responses of the far memory as bry_axi_mgr does, and any request beside them
      logic r_full;
      logic [StageCountW-1:0] r_count;
      logic b_ready;
      logic [StageCountW-1:0] b_count;

      assign r_push = m_r_valid && !r_full;
      assign b_push = m_b_valid && b_ready;

      // Present the marks as the data of every beat, so the data RAM of the staging stays out
      // of the model
      bry_rstage_if r_staged ();

      // Keep one ID bit, which is enough to split R runs between two bursts
      r_side_t r_side;

      assign r_side = '{last: m_r_side.last, resp: 2'b00, id: IdW'(m_r_side.id[0])};

      bry_axi_mgr_rstage #(
          .Depth(StageDepth)
      ) u_rstage (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .push     (r_push),
          .push_side(r_side),
          .push_data('0),
          .full     (r_full),
          .count    (r_count),
          .stage    (r_staged)
      );

      assign r_stage.valid = r_staged.valid;
      assign r_stage.side  = r_staged.side;
      assign r_stage.data  = r_marked;
      assign r_staged.pop  = r_stage.pop;

      bry_fifo #(
          .Width(BW),
          .Depth(StageDepth)
      ) u_bstage (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .in_valid (m_b_valid),
          .in_ready (b_ready),
          .in_data  ('0),
          .out_valid(b_stage.valid),
          .out_ready(b_stage.ready),
          .out_data (b_stage.b),
          .count    (b_count)
      );

      assign aw_stage.valid = aw_valid;
      assign ar_stage.valid = ar_valid;
      assign w_stage.valid  = w_valid;
    end else begin : g_near
      // Send only NULL flits, which carry the acks and credits of the responses
      assign r_stage.valid = '0;
      assign r_stage.side = '0;
      assign r_stage.data = '0;
      assign b_stage.valid = 1'b0;
      assign b_stage.b = '0;
      assign aw_stage.valid = 1'b0;
      assign ar_stage.valid = 1'b0;
      assign w_stage.valid = '0;
    end

    assign aw_stage.ax  = '0;
    assign ar_stage.ax  = '0;
    assign w_stage.last = w_last;
    assign w_stage.full = w_full;
    assign w_stage.data = w_marked;
    assign w_stage.strb = strb_marked;

    bry_link_fv_core #(
        .SeqW        (SeqW),
        .ReplayDepth (Depth),
        .ReorderDepth(Depth),
        .RBufBeats   (Depth),
        .WBufBeats   (Depth),
        .QueueDepth  (Depth)
    ) u_core (
        .clk     (clk),
        .rst_n   (rst_n),
        .aw_stage(aw_stage),
        .ar_stage(ar_stage),
        .w_stage (w_stage),
        .r_stage (r_stage),
        .b_stage (b_stage),
        .released(released),
        .credit  (credit[side]),
        .tx      (tx[side]),
        .rx      (rx[side]),
        .link    (link[side])
    );

    // Receive buffers in place of bry_unpack: each released flit adds its entries
    // UnpackLatency cycles later
    logic [Channels-1:0][1:0] flit_count;
    logic [UnpackLatency-1:0][Channels-1:0][1:0] due_q;
    logic [Channels-1:0][1:0] push;
    logic [Channels-1:0] drain;

    bry_fv_count u_count (
        .slots(released.slots),
        .count(flit_count)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        due_q <= '0;
      end else begin
        due_q <= {due_q[UnpackLatency-2:0], released.valid ? flit_count : '0};
      end
    end

    // Turn each count into one or two push strobes
    always_comb begin
      for (int ch = 0; ch < Channels; ch++) begin
        push[ch] = {due_q[UnpackLatency-1][ch] == 2'd2, due_q[UnpackLatency-1][ch] != 2'd0};
      end
    end

    // The near manager takes R and B at once, requests leave when the far port takes them
    always_comb begin
      drain = pop[side];
      if (side == Near) begin
        drain[ChR] = 1'b1;
        drain[ChB] = 1'b1;
      end
    end

    bry_fv_rxbuf u_rxbuf (
        .clk   (clk),
        .rst_n (rst_n),
        .push  (push),
        .pop   (drain),
        .held  (held[side]),
        .pushed(),
        .popped(popped[side]),
        .credit(credit[side])
    );
  end

  // Clean channel in both directions
  for (genvar side = 0; side < 2; side++) begin : g_channel
    logic data_lost;
    logic [bry_pkg::SeqW-1:0] lost_seq;

    bry_fv_channel #(
        .SlotW(SlotW)
    ) u_channel (
        .clk       (clk),
        .rst_n     (rst_n),
        .spoil     (1'b0),
        .junk_hdr  ('0),
        .junk_slots('0),
        .tx        (tx[side]),
        .rx        (rx[1-side]),
        .data_lost (data_lost),
        .lost_seq  (lost_seq)
    );
  end

  // Response bound: while responses wait between the far staging and the near buffers'
  // output, one of them leaves the near buffers at least every RespBound cycles
  logic [PendW-1:0] pending_q;
  logic [AgeW-1:0] age_q;
  logic deliver;

  assign deliver = popped[Near][ChR] || popped[Near][ChB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      age_q <= '0;
    end else begin
      pending_q <= pending_q + PendW'(r_push) + PendW'(b_push) - PendW'(popped[Near][ChR]) -
          PendW'(popped[Near][ChB]);
      if (pending_q == '0 || deliver) begin
        age_q <= '0;
      end else if (age_q != AgeW'(RespBound + 1)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  a_resp_bound :
  assert property (@(posedge clk) !rst_n || age_q <= AgeW'(RespBound));

  // Credit return: while the far packer's returned count lags the near freed count, it moves
  // at least every CreditReturn cycles
  localparam int unsigned LagW = $clog2(CreditReturn + 2);

  for (genvar ch = 0; ch < Channels; ch++) begin : g_return
    logic [CreditW-1:0] returned;
    logic [CreditW-1:0] returned_q;
    logic [LagW-1:0] lag_q;

    assign returned = g_side[Far].u_core.u_pack.returned[ch];

    always_ff @(posedge clk) begin
      returned_q <= returned;
      if (!rst_n || (returned == credit[Near].freed[ch]) || (returned != returned_q)) begin
        lag_q <= '0;
      end else if (lag_q != LagW'(CreditReturn + 1)) begin
        lag_q <= lag_q + 1'b1;
      end
    end

    a_credit_return :
    assert property (@(posedge clk) !rst_n || lag_q <= LagW'(CreditReturn));
  end

  // Reach a delivery with more responses behind it, a wait while the far packer has no R
  // credit, and a long wait
  c_resp_delivered :
  cover property (@(posedge clk) rst_n && popped[Near][ChR] && (pending_q > PendW'(1)));
  c_credit_wait :
  cover property (@(posedge clk) rst_n && age_q != '0 &&
      g_side[Far].u_core.u_pack.in_use[ChR] == CreditW'(Depth));
  c_resp_late :
  cover property (@(posedge clk) rst_n && age_q == AgeW'(RespCover));

endmodule
