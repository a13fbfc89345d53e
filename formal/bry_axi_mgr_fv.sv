// Formal harness of bry_axi_mgr

module bry_axi_mgr_fv
  import bry_pkg::*;
#(
    parameter int unsigned MaxOutstanding = 2,
    parameter int unsigned LenBits = 2,
    parameter int unsigned DataCutW = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awready,
    input logic                wready,
    input logic                arready,
    input logic                bvalid,
    input logic    [  IdW-1:0] bid,
    input logic    [      1:0] bresp,
    input logic                rvalid,
    input logic    [  IdW-1:0] rid,
    input logic    [      1:0] rresp,
    input logic                rlast,
    input logic                aw_rx_valid,
    input axi_ax_t             aw_rx_ax,
    input logic                ar_rx_valid,
    input axi_ax_t             ar_rx_ax,
    input logic                w_rx_valid,
    input logic    [DataW-1:0] w_rx_data,
    input logic    [StrbW-1:0] w_rx_strb,
    input logic                w_rx_last,
    input logic                r_stage_pop,
    input logic                b_stage_ready,
    input logic                link_clear
);

  localparam int unsigned ListDepth = MaxOutstanding + 4;
  localparam int unsigned ListCountW = $clog2(ListDepth + 1);
  localparam int unsigned OpenW = $clog2(4 * MaxOutstanding + 1);

  // Unit ports
  logic                m_awvalid;
  logic                m_wvalid;
  logic                m_arvalid;
  logic                m_bready;
  logic                m_rready;
  logic                m_wlast;
  axi_ax_t             m_aw;
  axi_ax_t             m_ar;
  logic    [DataW-1:0] m_wdata;
  logic    [StrbW-1:0] m_wstrb;

  bry_ax_if aw_rx ();
  bry_ax_if ar_rx ();
  bry_w_if w_rx ();
  bry_rstage_if r_stage ();
  bry_b_if b_stage ();
  bry_link_if link ();

  assign aw_rx.valid = aw_rx_valid;
  assign aw_rx.ax = aw_rx_ax;
  assign ar_rx.valid = ar_rx_valid;
  assign ar_rx.ax = ar_rx_ax;
  assign w_rx.valid = w_rx_valid;
  assign w_rx.data = w_rx_data;
  assign w_rx.strb = w_rx_strb;
  assign w_rx.last = w_rx_last;
  assign r_stage.pop = r_stage_pop;
  assign b_stage.ready = b_stage_ready;
  assign link.clear = link_clear;
  assign link.open = 1'b1;
  assign link.data_ok = 1'b1;
  assign link.full_resend = 1'b0;
  assign link.state = LinkRun;
  assign link.resp_weight = 4'd1;
  assign link.nak_holdoff = 12'd4;
  assign link.replay_timeout = 16'd8;

  bry_axi_mgr #(
      .MaxOutstanding(MaxOutstanding)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awvalid (m_awvalid),
      .m_axi_awready (awready),
      .m_axi_awid    (m_aw.id),
      .m_axi_awaddr  (m_aw.addr),
      .m_axi_awlen   (m_aw.len),
      .m_axi_awsize  (m_aw.size),
      .m_axi_awburst (m_aw.burst),
      .m_axi_awlock  (m_aw.lock),
      .m_axi_awcache (m_aw.cache),
      .m_axi_awprot  (m_aw.prot),
      .m_axi_awqos   (m_aw.qos),
      .m_axi_awregion(m_aw.region),
      .m_axi_wvalid  (m_wvalid),
      .m_axi_wready  (wready),
      .m_axi_wdata   (m_wdata),
      .m_axi_wstrb   (m_wstrb),
      .m_axi_wlast   (m_wlast),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (m_bready),
      .m_axi_bid     (bid),
      .m_axi_bresp   (bresp),
      .m_axi_arvalid (m_arvalid),
      .m_axi_arready (arready),
      .m_axi_arid    (m_ar.id),
      .m_axi_araddr  (m_ar.addr),
      .m_axi_arlen   (m_ar.len),
      .m_axi_arsize  (m_ar.size),
      .m_axi_arburst (m_ar.burst),
      .m_axi_arlock  (m_ar.lock),
      .m_axi_arcache (m_ar.cache),
      .m_axi_arprot  (m_ar.prot),
      .m_axi_arqos   (m_ar.qos),
      .m_axi_arregion(m_ar.region),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (m_rready),
      .m_axi_rid     (rid),
      .m_axi_rdata   ('0),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .aw_rx         (aw_rx),
      .ar_rx         (ar_rx),
      .w_rx          (w_rx),
      .r_stage       (r_stage),
      .b_stage       (b_stage),
      .link          (link)
  );

  // Observed payloads, data and strobes cut to a few bits
  logic [AxW-1:0] aw_payload;
  logic [AxW-1:0] ar_payload;
  logic [2*DataCutW:0] w_payload;

  assign aw_payload = m_aw;
  assign ar_payload = m_ar;
  assign w_payload  = {m_wlast, m_wstrb[DataCutW-1:0], m_wdata[DataCutW-1:0]};

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_end;

  assign aw_fire = m_awvalid && awready;
  assign w_fire  = m_wvalid && wready;
  assign ar_fire = m_arvalid && arready;
  assign b_fire  = bvalid && m_bready;
  assign r_end   = rvalid && m_rready && rlast;

  // Register one cycle of history
  logic started_q = 1'b0;
  logic rst_n_q;
  logic awvalid_q;
  logic awready_q;
  logic [AxW-1:0] aw_payload_q;
  logic wvalid_q;
  logic wready_q;
  logic [2*DataCutW:0] w_payload_q;
  logic arvalid_q;
  logic arready_q;
  logic [AxW-1:0] ar_payload_q;
  logic bvalid_q;
  logic bready_q;
  logic [IdW+1:0] b_payload_q;
  logic rvalid_q;
  logic rready_q;
  logic [IdW+2:0] r_payload_q;
  logic aw_rx_hold_q;
  axi_ax_t aw_rx_ax_q;
  logic ar_rx_hold_q;
  axi_ax_t ar_rx_ax_q;
  logic w_rx_hold_q;
  logic [DataW+StrbW:0] w_rx_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q <= rst_n;
    awvalid_q <= m_awvalid;
    awready_q <= awready;
    aw_payload_q <= aw_payload;
    wvalid_q <= m_wvalid;
    wready_q <= wready;
    w_payload_q <= w_payload;
    arvalid_q <= m_arvalid;
    arready_q <= arready;
    ar_payload_q <= ar_payload;
    bvalid_q <= bvalid;
    bready_q <= m_bready;
    b_payload_q <= {bid, bresp};
    rvalid_q <= rvalid;
    rready_q <= m_rready;
    r_payload_q <= {rid, rresp, rlast};
    aw_rx_hold_q <= rst_n && aw_rx_valid && !aw_rx.ready && !link_clear;
    aw_rx_ax_q <= aw_rx_ax;
    ar_rx_hold_q <= rst_n && ar_rx_valid && !ar_rx.ready && !link_clear;
    ar_rx_ax_q <= ar_rx_ax;
    w_rx_hold_q <= rst_n && w_rx_valid && !w_rx.ready && !link_clear;
    w_rx_q <= {w_rx_last, w_rx_strb, w_rx_data};
  end

  // Presented AW lengths whose W burst is not complete
  logic aw_new_q;
  logic aw_present;
  logic [LenW-1:0] len_front;
  logic [ListCountW-1:0] len_count;
  logic [LenW-1:0] w_beat_q;

  assign aw_present = m_awvalid && aw_new_q;

  bry_fv_queue #(
      .Width(LenW),
      .Depth(ListDepth)
  ) u_lens (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (aw_present),
      .push_data(m_aw.len),
      .pop      (w_fire && m_wlast),
      .front    (len_front),
      .count    (len_count)
  );

  // Count W beats, open reads and writes owed a B
  logic [OpenW-1:0] reads_open_q;
  logic [OpenW-1:0] writes_done_q;
  logic [OpenW-1:0] aw_alone_q;
  logic [OpenW-1:0] wlast_alone_q;
  logic [OpenW-1:0] aw_alone;
  logic [OpenW-1:0] wlast_alone;
  logic [OpenW-1:0] pairs;
  logic aw_waited_q;
  logic cleared_q;

  // Pair each AW handshake with the WLAST of its burst, whichever comes first
  always_comb begin
    aw_alone = aw_alone_q + OpenW'(aw_fire);
    wlast_alone = wlast_alone_q + OpenW'(w_fire && m_wlast);
    pairs = (aw_alone < wlast_alone) ? aw_alone : wlast_alone;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_new_q <= 1'b1;
      w_beat_q <= '0;
      reads_open_q <= '0;
      writes_done_q <= '0;
      aw_alone_q <= '0;
      wlast_alone_q <= '0;
      aw_waited_q <= 1'b0;
      cleared_q <= 1'b0;
    end else begin
      aw_new_q <= !m_awvalid || awready;
      if (w_fire) begin
        w_beat_q <= m_wlast ? '0 : w_beat_q + 1'b1;
      end
      reads_open_q <= reads_open_q + OpenW'(ar_fire) - OpenW'(r_end);

      // A write is owed a B once both its AW and its WLAST have been taken
      aw_alone_q <= aw_alone - pairs;
      wlast_alone_q <= wlast_alone - pairs;
      writes_done_q <= writes_done_q + pairs - OpenW'(b_fire);

      // Track an AW that has waited since it was presented
      aw_waited_q <= m_awvalid && !awready && (aw_present || aw_waited_q);
      cleared_q <= cleared_q || link_clear;
    end
  end

  // Reset in the first cycle
  m_reset_first :
  assume property (@(posedge clk) started_q || !rst_n);

  // Subordinate on m_axi follows AXI
  logic hold_check;

  assign hold_check = rst_n && rst_n_q;

  m_quiet_in_reset :
  assume property (@(posedge clk) rst_n || !(bvalid || rvalid));
  m_b_hold :
  assume property (@(posedge clk) !(hold_check && bvalid_q && !bready_q) || (bvalid &&
      {bid, bresp} == b_payload_q));
  m_r_hold :
  assume property (@(posedge clk) !(hold_check && rvalid_q && !rready_q) || (rvalid &&
      {rid, rresp, rlast} == r_payload_q));
  m_b_issued :
  assume property (@(posedge clk) !bvalid || writes_done_q != '0);
  m_r_issued :
  assume property (@(posedge clk) !rvalid || reads_open_q != '0);

  // Receive queues hold their heads until taken or cleared
  m_aw_rx_hold :
  assume property (@(posedge clk) !aw_rx_hold_q || (aw_rx_valid && aw_rx_ax == aw_rx_ax_q));
  m_ar_rx_hold :
  assume property (@(posedge clk) !ar_rx_hold_q || (ar_rx_valid && ar_rx_ax == ar_rx_ax_q));
  m_w_rx_hold :
  assume property (@(posedge clk) !w_rx_hold_q || (w_rx_valid &&
      {w_rx_last, w_rx_strb, w_rx_data} == w_rx_q));
  m_len_small :
  assume property (@(posedge clk) aw_rx_ax.len < LenW'(2 ** LenBits));

  // Packer pops only what is staged
  m_r_pop :
  assume property (@(posedge clk) !r_stage_pop || r_stage.valid[0]);

  // AW, W and AR hold VALID and payload until READY
  a_aw_hold :
  assert property (@(posedge clk) !(hold_check && awvalid_q && !awready_q) || (m_awvalid &&
      aw_payload == aw_payload_q));
  a_ar_hold :
  assert property (@(posedge clk) !(hold_check && arvalid_q && !arready_q) || (m_arvalid &&
      ar_payload == ar_payload_q));
  a_w_hold :
  assert property (@(posedge clk) !(hold_check && wvalid_q && !wready_q) || (m_wvalid &&
      w_payload == w_payload_q));

  // W only after its AW is presented, WLAST exactly on beat len+1
  a_w_after_aw :
  assert property (@(posedge clk) !(rst_n && m_wvalid) || len_count != '0);
  a_wlast :
  assert property (@(posedge clk) !(rst_n && m_wvalid) || (m_wlast == (w_beat_q == len_front)));
  a_len_room :
  assert property (@(posedge clk) !(rst_n && aw_present) || len_count != ListCountW'(ListDepth)
      || (w_fire && m_wlast));

  // Reach every antecedent, and a whole burst while AWREADY stays low
  c_aw_stall :
  cover property (@(posedge clk) hold_check && m_awvalid && !awready);
  c_ar_stall :
  cover property (@(posedge clk) hold_check && m_arvalid && !arready);
  c_w_stall :
  cover property (@(posedge clk) hold_check && m_wvalid && !wready && !m_wlast);
  c_w_before_awready :
  cover property (@(posedge clk) rst_n && w_fire && m_wlast && w_beat_q != '0 && aw_waited_q &&
      len_count == ListCountW'(1));
  c_drain_beat :
  cover property (@(posedge clk) rst_n && w_fire && m_wlast && w_beat_q != '0 && cleared_q && reads_open_q != '0);

endmodule
