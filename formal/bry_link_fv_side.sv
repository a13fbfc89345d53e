// Link layer without bry_protect and bry_lsm

module bry_link_fv_side #(
    parameter int unsigned SeqW = 4,
    parameter int unsigned ReplayDepth = 4,
    parameter int unsigned ReorderDepth = 4,
    parameter int unsigned RBufBeats = 4,
    parameter int unsigned WBufBeats = 4,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned MaxOutstanding = 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  s_awvalid,
    output logic                                  s_awready,
    input  bry_pkg::axi_ax_t                      s_aw,
    input  logic                                  s_wvalid,
    output logic                                  s_wready,
    input  logic             [bry_pkg::DataW-1:0] s_wdata,
    input  logic             [bry_pkg::StrbW-1:0] s_wstrb,
    input  logic                                  s_wlast,
    output logic                                  s_bvalid,
    input  logic                                  s_bready,
    output bry_pkg::axi_b_t                       s_b,
    input  logic                                  s_arvalid,
    output logic                                  s_arready,
    input  bry_pkg::axi_ax_t                      s_ar,
    output logic                                  s_rvalid,
    input  logic                                  s_rready,
    output logic             [  bry_pkg::IdW-1:0] s_rid,
    output logic             [bry_pkg::DataW-1:0] s_rdata,
    output logic             [               1:0] s_rresp,
    output logic                                  s_rlast,
    output logic                                  m_awvalid,
    input  logic                                  m_awready,
    output bry_pkg::axi_ax_t                      m_aw,
    output logic                                  m_wvalid,
    input  logic                                  m_wready,
    output logic             [bry_pkg::DataW-1:0] m_wdata,
    output logic             [bry_pkg::StrbW-1:0] m_wstrb,
    output logic                                  m_wlast,
    input  logic                                  m_bvalid,
    output logic                                  m_bready,
    input  bry_pkg::axi_b_t                       m_b,
    output logic                                  m_arvalid,
    input  logic                                  m_arready,
    output bry_pkg::axi_ax_t                      m_ar,
    input  logic                                  m_rvalid,
    output logic                                  m_rready,
    input  logic             [  bry_pkg::IdW-1:0] m_rid,
    input  logic             [bry_pkg::DataW-1:0] m_rdata,
    input  logic             [               1:0] m_rresp,
    input  logic                                  m_rlast,
           bry_flit_if.src                        tx,
           bry_flit_if.dst                        rx,
           bry_link_if.dst                        link
);

  import bry_pkg::*;

  // Unit connections
  bry_ax_if aw_stage ();
  bry_ax_if ar_stage ();
  bry_wstage_if w_stage ();
  bry_rstage_if r_stage ();
  bry_b_if b_stage ();
  bry_payload_if payload ();
  bry_peer_if peer ();
  bry_rxstate_if rxstate ();
  bry_release_if released ();
  bry_r_if r_rx ();
  bry_b_if b_rx ();
  bry_ax_if aw_rx ();
  bry_ax_if ar_rx ();
  bry_w_if w_rx ();
  bry_credit_if credit ();
  bry_event_if events ();

  // Local subordinate port
  bry_axi_sub #(
      .MaxOutstanding(MaxOutstanding)
  ) u_axi_sub (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (s_awvalid),
      .s_axi_awready (s_awready),
      .s_axi_awid    (s_aw.id),
      .s_axi_awaddr  (s_aw.addr),
      .s_axi_awlen   (s_aw.len),
      .s_axi_awsize  (s_aw.size),
      .s_axi_awburst (s_aw.burst),
      .s_axi_awlock  (s_aw.lock),
      .s_axi_awcache (s_aw.cache),
      .s_axi_awprot  (s_aw.prot),
      .s_axi_awqos   (s_aw.qos),
      .s_axi_awregion(s_aw.region),
      .s_axi_wvalid  (s_wvalid),
      .s_axi_wready  (s_wready),
      .s_axi_wdata   (s_wdata),
      .s_axi_wstrb   (s_wstrb),
      .s_axi_wlast   (s_wlast),
      .s_axi_bvalid  (s_bvalid),
      .s_axi_bready  (s_bready),
      .s_axi_bid     (s_b.id),
      .s_axi_bresp   (s_b.resp),
      .s_axi_arvalid (s_arvalid),
      .s_axi_arready (s_arready),
      .s_axi_arid    (s_ar.id),
      .s_axi_araddr  (s_ar.addr),
      .s_axi_arlen   (s_ar.len),
      .s_axi_arsize  (s_ar.size),
      .s_axi_arburst (s_ar.burst),
      .s_axi_arlock  (s_ar.lock),
      .s_axi_arcache (s_ar.cache),
      .s_axi_arprot  (s_ar.prot),
      .s_axi_arqos   (s_ar.qos),
      .s_axi_arregion(s_ar.region),
      .s_axi_rvalid  (s_rvalid),
      .s_axi_rready  (s_rready),
      .s_axi_rid     (s_rid),
      .s_axi_rdata   (s_rdata),
      .s_axi_rresp   (s_rresp),
      .s_axi_rlast   (s_rlast),
      .aw_stage      (aw_stage),
      .ar_stage      (ar_stage),
      .w_stage       (w_stage),
      .r_rx          (r_rx),
      .b_rx          (b_rx),
      .link          (link),
      .evt           (events)
  );

  // Remote manager port
  bry_axi_mgr #(
      .MaxOutstanding(MaxOutstanding)
  ) u_axi_mgr (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awvalid (m_awvalid),
      .m_axi_awready (m_awready),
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
      .m_axi_wready  (m_wready),
      .m_axi_wdata   (m_wdata),
      .m_axi_wstrb   (m_wstrb),
      .m_axi_wlast   (m_wlast),
      .m_axi_bvalid  (m_bvalid),
      .m_axi_bready  (m_bready),
      .m_axi_bid     (m_b.id),
      .m_axi_bresp   (m_b.resp),
      .m_axi_arvalid (m_arvalid),
      .m_axi_arready (m_arready),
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
      .m_axi_rvalid  (m_rvalid),
      .m_axi_rready  (m_rready),
      .m_axi_rid     (m_rid),
      .m_axi_rdata   (m_rdata),
      .m_axi_rresp   (m_rresp),
      .m_axi_rlast   (m_rlast),
      .aw_rx         (aw_rx),
      .ar_rx         (ar_rx),
      .w_rx          (w_rx),
      .r_stage       (r_stage),
      .b_stage       (b_stage),
      .link          (link)
  );

  // Slot packer
  bry_pack #(
      .RBufBeats (RBufBeats),
      .WBufBeats (WBufBeats),
      .QueueDepth(QueueDepth)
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

  // Sequencing and replay
  bry_replay #(
      .SeqW       (SeqW),
      .ReplayDepth(ReplayDepth)
  ) u_replay (
      .clk    (clk),
      .rst_n  (rst_n),
      .payload(payload),
      .tx     (tx),
      .peer   (peer),
      .rxstate(rxstate),
      .credit (credit),
      .link   (link),
      .evt    (events)
  );

  // Receive sequencing
  bry_reorder #(
      .SeqW        (SeqW),
      .ReorderDepth(ReorderDepth)
  ) u_reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx         (rx),
      .peer       (peer),
      .rxstate    (rxstate),
      .release_out(released),
      .link       (link),
      .evt        (events)
  );

  // Receive buffers
  bry_unpack #(
      .RBufBeats (RBufBeats),
      .WBufBeats (WBufBeats),
      .QueueDepth(QueueDepth)
  ) u_unpack (
      .clk   (clk),
      .rst_n (rst_n),
      .release_in(released),
      .r_out (r_rx),
      .b_out (b_rx),
      .aw_out(aw_rx),
      .ar_out(ar_rx),
      .w_out (w_rx),
      .credit(credit),
      .link  (link),
      .evt   (events)
  );

endmodule
