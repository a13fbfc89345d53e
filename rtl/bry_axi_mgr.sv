// Remote AXI manager port

module bry_axi_mgr #(
    parameter int unsigned MaxOutstanding = bry_pkg::MaxOutstanding,
    parameter int unsigned RStageDepth = bry_pkg::StageBeats
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    output logic                                  m_axi_awvalid,
    input  logic                                  m_axi_awready,
    output logic             [  bry_pkg::IdW-1:0] m_axi_awid,
    output logic             [bry_pkg::AddrW-1:0] m_axi_awaddr,
    output logic             [ bry_pkg::LenW-1:0] m_axi_awlen,
    output logic             [               2:0] m_axi_awsize,
    output logic             [               1:0] m_axi_awburst,
    output logic                                  m_axi_awlock,
    output logic             [               3:0] m_axi_awcache,
    output logic             [               2:0] m_axi_awprot,
    output logic             [               3:0] m_axi_awqos,
    output logic             [               3:0] m_axi_awregion,
    output logic                                  m_axi_wvalid,
    input  logic                                  m_axi_wready,
    output logic             [bry_pkg::DataW-1:0] m_axi_wdata,
    output logic             [bry_pkg::StrbW-1:0] m_axi_wstrb,
    output logic                                  m_axi_wlast,
    input  logic                                  m_axi_bvalid,
    output logic                                  m_axi_bready,
    input  logic             [  bry_pkg::IdW-1:0] m_axi_bid,
    input  logic             [               1:0] m_axi_bresp,
    output logic                                  m_axi_arvalid,
    input  logic                                  m_axi_arready,
    output logic             [  bry_pkg::IdW-1:0] m_axi_arid,
    output logic             [bry_pkg::AddrW-1:0] m_axi_araddr,
    output logic             [ bry_pkg::LenW-1:0] m_axi_arlen,
    output logic             [               2:0] m_axi_arsize,
    output logic             [               1:0] m_axi_arburst,
    output logic                                  m_axi_arlock,
    output logic             [               3:0] m_axi_arcache,
    output logic             [               2:0] m_axi_arprot,
    output logic             [               3:0] m_axi_arqos,
    output logic             [               3:0] m_axi_arregion,
    input  logic                                  m_axi_rvalid,
    output logic                                  m_axi_rready,
    input  logic             [  bry_pkg::IdW-1:0] m_axi_rid,
    input  logic             [bry_pkg::DataW-1:0] m_axi_rdata,
    input  logic             [               1:0] m_axi_rresp,
    input  logic                                  m_axi_rlast,
           bry_ax_if.dst                          aw_rx,
           bry_ax_if.dst                          ar_rx,
           bry_w_if.dst                           w_rx,
           bry_rstage_if.src                      r_stage,
           bry_b_if.src                           b_stage,
           bry_link_if.dst                        link
);

  import bry_pkg::*;

  // Staging and list sizes
  localparam int unsigned BStageDepth = 4;
  localparam int unsigned LenDepth = MaxOutstanding + 2;
  localparam int unsigned LenCountW = $clog2(LenDepth + 1);
  localparam int unsigned OwedW = $clog2(2 * MaxOutstanding + 1);
  localparam int unsigned WWordW = 1 + StrbW + DataW;
  localparam int unsigned BW = $bits(axi_b_t);
  localparam logic [WWordW-1:0] ScrubStrb = {1'b1, {StrbW{1'b0}}, {DataW{1'b1}}};

  // Drain after a clear
  logic draining_q;
  logic drain_done;
  logic accept;

  assign accept = rst_n && !draining_q && !link.clear;

  // Issue AW in arrival order
  logic aw_in_valid;
  logic aw_in_ready;
  logic aw_out_valid;
  logic aw_fresh;
  axi_ax_t aw_q;
  logic len_room;

  assign aw_in_valid = aw_rx.valid && accept && len_room;
  assign aw_rx.ready = aw_in_ready && accept && len_room;

  bry_axi_mgr_hold #(
      .Width(AxW)
  ) u_aw_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (link.clear),
      .scrub     (1'b0),
      .scrub_mask('0),
      .in_valid  (aw_in_valid),
      .in_ready  (aw_in_ready),
      .in_data   (aw_rx.ax),
      .out_valid (aw_out_valid),
      .out_ready (m_axi_awready),
      .out_data  (aw_q)
  );

  assign m_axi_awvalid  = rst_n && aw_out_valid;
  assign m_axi_awid     = aw_q.id;
  assign m_axi_awaddr   = aw_q.addr;
  assign m_axi_awlen    = aw_q.len;
  assign m_axi_awsize   = aw_q.size;
  assign m_axi_awburst  = aw_q.burst;
  assign m_axi_awlock   = aw_q.lock;
  assign m_axi_awcache  = aw_q.cache;
  assign m_axi_awprot   = aw_q.prot;
  assign m_axi_awqos    = aw_q.qos;
  assign m_axi_awregion = aw_q.region;

  // Issue AR in arrival order
  logic ar_in_valid;
  logic ar_in_ready;
  logic ar_out_valid;
  axi_ax_t ar_q;

  assign ar_in_valid = ar_rx.valid && accept;
  assign ar_rx.ready = ar_in_ready && accept;

  bry_axi_mgr_hold #(
      .Width(AxW)
  ) u_ar_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (link.clear),
      .scrub     (1'b0),
      .scrub_mask('0),
      .in_valid  (ar_in_valid),
      .in_ready  (ar_in_ready),
      .in_data   (ar_rx.ax),
      .out_valid (ar_out_valid),
      .out_ready (m_axi_arready),
      .out_data  (ar_q)
  );

  assign m_axi_arvalid  = rst_n && ar_out_valid;
  assign m_axi_arid     = ar_q.id;
  assign m_axi_araddr   = ar_q.addr;
  assign m_axi_arlen    = ar_q.len;
  assign m_axi_arsize   = ar_q.size;
  assign m_axi_arburst  = ar_q.burst;
  assign m_axi_arlock   = ar_q.lock;
  assign m_axi_arcache  = ar_q.cache;
  assign m_axi_arprot   = ar_q.prot;
  assign m_axi_arqos    = ar_q.qos;
  assign m_axi_arregion = ar_q.region;

  // Record the length of every presented AW
  //
  // A burst's W beats may enter the W register only once its length is here,
  // that is once its AW is visible at the port. The list is not part of the
  // clear because bursts already presented still need their beats.
  logic len_push;
  logic len_valid;
  logic len_pop;
  logic [LenW-1:0] len_head;
  logic [LenCountW-1:0] len_count;
  logic len_in_ready;

  assign len_push = m_axi_awvalid && aw_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_fresh <= 1'b1;
    end else begin
      aw_fresh <= !m_axi_awvalid || m_axi_awready;
    end
  end
  assign len_room = (len_count < LenCountW'(MaxOutstanding));

  bry_fifo #(
      .Width(LenW),
      .Depth(LenDepth)
  ) u_len (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (len_push),
      .in_ready (len_in_ready),
      .in_data  (m_axi_awlen),
      .out_valid(len_valid),
      .out_ready(len_pop),
      .out_data (len_head),
      .count    (len_count)
  );

  // Feed W beats in AW order, or zero-strobe beats while draining
  logic [LenW-1:0] beat_q;
  logic beat_last;
  logic w_in_valid;
  logic w_in_ready;
  logic w_take;
  logic [WWordW-1:0] w_in_word;
  logic [WWordW-1:0] w_out_word;
  logic w_out_valid;

  assign beat_last = (beat_q == len_head);
  assign w_in_valid = len_valid && !link.clear && (draining_q || w_rx.valid);
  assign w_rx.ready = len_valid && accept && w_in_ready;
  assign w_take = w_in_valid && w_in_ready;
  assign len_pop = w_take && beat_last;
  assign w_in_word = draining_q ? {beat_last, {StrbW{1'b0}}, {DataW{1'b0}}} :
      {beat_last, w_rx.strb, w_rx.data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_take) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  bry_axi_mgr_hold #(
      .Width    (WWordW),
      .ResetMask({1'b1, {StrbW{1'b1}}, {DataW{1'b0}}})
  ) u_w_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (1'b0),
      .scrub     (link.clear),
      .scrub_mask(ScrubStrb),
      .in_valid  (w_in_valid),
      .in_ready  (w_in_ready),
      .in_data   (w_in_word),
      .out_valid (w_out_valid),
      .out_ready (m_axi_wready),
      .out_data  (w_out_word)
  );

  assign m_axi_wvalid = rst_n && w_out_valid;
  assign m_axi_wdata  = w_out_word[DataW-1:0];
  assign m_axi_wstrb  = w_out_word[DataW+:StrbW];
  assign m_axi_wlast  = w_out_word[WWordW-1];

  // Count responses owed by the subordinate
  logic [OwedW-1:0] reads_owed_q;
  logic [OwedW-1:0] writes_owed_q;
  logic ar_done;
  logic aw_done;
  logic r_end;
  logic b_done;

  assign ar_done = m_axi_arvalid && m_axi_arready;
  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign b_done  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_owed_q  <= '0;
      writes_owed_q <= '0;
    end else begin
      reads_owed_q  <= reads_owed_q + OwedW'(ar_done) - OwedW'(r_end);
      writes_owed_q <= writes_owed_q + OwedW'(aw_done) - OwedW'(b_done);
    end
  end

  // Stage R beats
  logic r_full;
  logic r_push;
  logic [$clog2(RStageDepth+1)-1:0] r_count;
  r_side_t r_side;

  assign m_axi_rready = rst_n && (draining_q || !r_full);
  assign r_push = m_axi_rvalid && m_axi_rready && !draining_q && !link.clear;
  assign r_side.last = m_axi_rlast;
  assign r_side.resp = m_axi_rresp;
  assign r_side.id = m_axi_rid;

  bry_axi_mgr_rstage #(
      .Depth(RStageDepth)
  ) u_rstage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .push     (r_push),
      .push_side(r_side),
      .push_data(m_axi_rdata),
      .full     (r_full),
      .count    (r_count),
      .stage    (r_stage)
  );

  // Stage B responses
  logic b_in_ready;
  logic b_push;
  logic [$clog2(BStageDepth+1)-1:0] b_count;

  assign m_axi_bready = draining_q ? rst_n : b_in_ready;
  assign b_push = m_axi_bvalid && b_in_ready && !draining_q && !link.clear;

  bry_fifo #(
      .Width(BW),
      .Depth(BStageDepth)
  ) u_bstage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (link.clear),
      .in_valid (b_push),
      .in_ready (b_in_ready),
      .in_data  ({m_axi_bresp, m_axi_bid}),
      .out_valid(b_stage.valid),
      .out_ready(b_stage.ready),
      .out_data (b_stage.b),
      .count    (b_count)
  );

  // Leave the drain once everything issued before the clear has completed
  assign drain_done = !aw_out_valid && !ar_out_valid && !w_out_valid && (len_count == '0) &&
      (reads_owed_q == '0) && (writes_owed_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
    end else if (link.clear) begin
      draining_q <= 1'b1;
    end else if (drain_done) begin
      draining_q <= 1'b0;
    end
  end

endmodule
