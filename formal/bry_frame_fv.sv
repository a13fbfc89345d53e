// Formal harness of message framing from bry_pack to bry_unpack

module bry_frame_fv #(
    parameter int unsigned Depth = 4,
    parameter int unsigned RespWeight = 2,
    parameter int unsigned UnpackLatency = 5
) (
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input logic                                                                 aw_valid,
    input bry_pkg::axi_ax_t                                                     aw,
    input logic                                                                 ar_valid,
    input bry_pkg::axi_ax_t                                                     ar,
    input logic                [bry_pkg::MaxMsgBeats-1:0]                       w_valid,
    input logic                [bry_pkg::MaxMsgBeats-1:0]                       w_last,
    input logic                [bry_pkg::MaxMsgBeats-1:0]                       w_full,
    input logic                [      bry_pkg::DataW-1:0]                       w_data,
    input logic                [      bry_pkg::StrbW-1:0]                       w_strb,
    input logic                [bry_pkg::MaxMsgBeats-1:0]                       r_valid,
    input bry_pkg::r_side_t    [bry_pkg::MaxMsgBeats-1:0]                       r_side,
    input logic                [      bry_pkg::DataW-1:0]                       r_data,
    input logic                                                                 b_valid,
    input bry_pkg::axi_b_t                                                      b,
    input logic                                                                 take,
    input logic                                                                 release_now,
    input logic                [   bry_pkg::Channels-1:0]                       pop,
    input logic                                                                 back_valid,
    input bry_pkg::credit_ch_e                                                  back_ch,
    input logic                [   bry_pkg::Channels-1:0][bry_pkg::CreditW-1:0] back_cnt
);

  import bry_pkg::*;

  localparam int unsigned RowW = SlotsPerRow * SlotW;
  localparam int unsigned Row1W = (SlotsPerFlit - SlotsPerRow) * SlotW;
  localparam int unsigned FlitW = SlotsPerFlit * SlotW;
  localparam int unsigned Body = SlotW - 1;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started_q != !rst_n);

  bry_link_if link ();
  bry_ax_if aw_stage ();
  bry_ax_if ar_stage ();
  bry_wstage_if w_stage ();
  bry_rstage_if r_stage ();
  bry_b_if b_stage ();
  bry_payload_if payload ();
  bry_peer_if peer ();
  bry_release_if released ();
  bry_r_if r_rx ();
  bry_b_if b_rx ();
  bry_ax_if aw_rx ();
  bry_ax_if ar_rx ();
  bry_w_if w_rx ();
  bry_credit_if credit ();
  bry_event_if events ();

  assign link.clear = 1'b0;
  assign link.open = 1'b1;
  assign link.data_ok = 1'b1;
  assign link.full_resend = 1'b0;
  assign link.state = LinkRun;
  assign link.resp_weight = 4'(RespWeight);
  assign link.nak_holdoff = 12'd4;
  assign link.replay_timeout = 16'd16;

  // Stage any message in any cycle. Every data and strobe slot carries marks in its top bits,
  // which headers and PAD slots leave clear, so the stream shows its own message boundaries.
  assign aw_stage.valid = aw_valid;
  assign aw_stage.ax = aw;
  assign ar_stage.valid = ar_valid;
  assign ar_stage.ax = ar;
  assign w_stage.valid = w_valid;
  assign w_stage.last = w_last;
  assign w_stage.full = w_full;
  assign r_stage.valid = r_valid;
  assign r_stage.side = r_side;
  assign b_stage.valid = b_valid;
  assign b_stage.b = b;

  bry_fv_mark u_mark (
      .r_in    (r_data),
      .w_in    (w_data),
      .strb_in (w_strb),
      .r_out   (r_stage.data),
      .w_out   (w_stage.data),
      .strb_out(w_stage.strb)
  );

  bry_pack #(
      .RBufBeats (Depth),
      .WBufBeats (Depth),
      .QueueDepth(Depth)
  ) u_pack (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw     (aw_stage),
      .ar     (ar_stage),
      .w      (w_stage),
      .r      (r_stage),
      .b      (b_stage),
      .payload(payload),
      .peer   (peer),
      .link   (link)
  );

  // Take row 0 when allowed and row 1 right after it, as bry_replay does
  logic row1_due_q;
  logic [RowW-1:0] row0_q;
  logic flit_done;
  logic fifo_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row1_due_q <= 1'b0;
    end else begin
      row1_due_q <= payload.valid && payload.ready && !payload.row;
    end
  end

  always_ff @(posedge clk) begin
    if (payload.valid && payload.ready && !payload.row) begin
      row0_q <= payload.slots;
    end
  end

  assign payload.ready = row1_due_q || (take && !fifo_full);
  assign flit_done = row1_due_q && payload.valid && payload.row;

  a_row1_taken :
  assert property (@(posedge clk) !(rst_n && row1_due_q) || (payload.valid && payload.row));

  // Hold up to two flits and release them in order, at most one a cycle, at any time
  logic [1:0][FlitW-1:0] fifo_q;
  logic [1:0] fifo_count_q;
  logic fifo_out;
  logic [SeqW-1:0] rel_seq_q;

  assign fifo_full = (fifo_count_q == 2'd2);
  assign fifo_out  = release_now && (fifo_count_q != 2'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
      rel_seq_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + 2'(flit_done) - 2'(fifo_out);
      if (fifo_out) begin
        rel_seq_q <= rel_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_out) begin
      fifo_q[0] <= fifo_q[1];
    end
    if (flit_done) begin
      fifo_q[fifo_count_q-2'(fifo_out)] <= {payload.slots[Row1W-1:0], row0_q};
    end
  end

  assign released.valid = fifo_out;
  assign released.seq = rel_seq_q;
  assign released.slots = fifo_q[0];

  // Receive buffers drained in any cycle
  assign r_rx.ready = pop[ChR];
  assign w_rx.ready = pop[ChW];
  assign aw_rx.ready = pop[ChAw];
  assign ar_rx.ready = pop[ChAr];
  assign b_rx.ready = pop[ChB];

  bry_unpack #(
      .RBufBeats (Depth),
      .WBufBeats (Depth),
      .QueueDepth(Depth)
  ) u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .release_in(released),
      .r_out     (r_rx),
      .b_out     (b_rx),
      .aw_out    (aw_rx),
      .ar_out    (ar_rx),
      .w_out     (w_rx),
      .credit    (credit),
      .link      (link),
      .evt       (events)
  );

  // Return credit counts that the far side could have sent: in order and never past the count
  // freed so far
  logic [Channels-1:0][CreditW-1:0] returned;

  assign returned   = u_pack.returned;
  assign peer.valid = back_valid;

  always_comb begin
    peer.hdr = '0;
    peer.hdr.link_state = LinkRun;
    peer.hdr.credit_ch = back_ch;
    peer.hdr.credit_cnt = back_cnt[back_ch];
  end

  m_back_ch :
  assume property (@(posedge clk) back_ch <= ChB);

  for (genvar ch = 0; ch < Channels; ch++) begin : g_back
    m_back_cnt :
    assume property (@(posedge clk) CreditW'(back_cnt[ch] - returned[ch]) <=
        CreditW'(credit.freed[ch] - returned[ch]));
  end

  // Check that the parser finds exactly the header slots of the stream
  logic [SlotsPerFlit-1:0] body;

  always_comb begin
    for (int p = 0; p < SlotsPerFlit; p++) begin
      body[p] = u_unpack.u_parse.c_slots[p][Body];
    end
  end

  a_frame :
  assert property (@(posedge clk) !rst_n || !u_unpack.u_parse.c_valid ||
      (u_unpack.u_parse.c_hdr == ~body));

  // Count what the unpacker pushes against what the packer sent, and against the entries that
  // the marks of each released flit show, UnpackLatency cycles after its release
  logic [Channels-1:0][1:0] push;
  logic [Channels-1:0][CreditW-1:0] pushed_q;
  logic [Channels-1:0][1:0] flit_count;
  logic [UnpackLatency-1:0][Channels-1:0][1:0] expect_q;

  assign push[ChR]  = u_unpack.r_push;
  assign push[ChW]  = u_unpack.w_push;
  assign push[ChAw] = u_unpack.aw_push;
  assign push[ChAr] = u_unpack.ar_push;
  assign push[ChB]  = u_unpack.b_push;

  bry_fv_count u_count (
      .slots(released.slots),
      .count(flit_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      expect_q <= '0;
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        pushed_q[ch] <= pushed_q[ch] + CreditW'(push[ch][0]) + CreditW'(push[ch][1]);
      end
      expect_q <= {expect_q[UnpackLatency-2:0], released.valid ? flit_count : '0};
    end
  end

  for (genvar ch = 0; ch < Channels; ch++) begin : g_ch
    a_push_sent :
    assert property (@(posedge clk) !rst_n || pushed_q[ch] <= u_pack.consumed[ch]);
    a_push_count :
    assert property (@(posedge clk) !rst_n ||
        (2'(push[ch][0]) + 2'(push[ch][1])) == expect_q[UnpackLatency-1][ch]);
    c_push :
    cover property (@(posedge clk) rst_n && push[ch] != '0);
  end

  // Reach a message that runs into the next flit and two releases in a row
  logic released_q;

  always_ff @(posedge clk) begin
    released_q <= rst_n && released.valid;
  end

  c_carry :
  cover property (@(posedge clk) rst_n && u_unpack.u_parse.c_valid &&
      u_unpack.u_parse.skip_q != '0);
  c_back_to_back :
  cover property (@(posedge clk) rst_n && released.valid && released_q);

endmodule
