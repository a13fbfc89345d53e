// Berehynia-LL top level

module bry_top #(
    parameter int unsigned SeqW = bry_pkg::SeqW,
    parameter int unsigned ReplayDepth = bry_pkg::ReplayDepth,
    parameter int unsigned ReorderDepth = bry_pkg::ReorderDepth,
    parameter int unsigned RBufBeats = bry_pkg::RBufBeats,
    parameter int unsigned WBufBeats = bry_pkg::WBufBeats,
    parameter int unsigned QueueDepth = bry_pkg::QueueDepth,
    parameter int unsigned MaxOutstanding = bry_pkg::MaxOutstanding
) (
    input logic clk,
    input logic rst_n,

    // AXI subordinate
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [bry_pkg::IdW-1:0] s_axi_awid,
    input logic [bry_pkg::AddrW-1:0] s_axi_awaddr,
    input logic [bry_pkg::LenW-1:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awlock,
    input logic [3:0] s_axi_awcache,
    input logic [2:0] s_axi_awprot,
    input logic [3:0] s_axi_awqos,
    input logic [3:0] s_axi_awregion,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    input logic [bry_pkg::DataW-1:0] s_axi_wdata,
    input logic [bry_pkg::StrbW-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    output logic [bry_pkg::IdW-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    input logic [bry_pkg::IdW-1:0] s_axi_arid,
    input logic [bry_pkg::AddrW-1:0] s_axi_araddr,
    input logic [bry_pkg::LenW-1:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arlock,
    input logic [3:0] s_axi_arcache,
    input logic [2:0] s_axi_arprot,
    input logic [3:0] s_axi_arqos,
    input logic [3:0] s_axi_arregion,
    output logic s_axi_rvalid,
    input logic s_axi_rready,
    output logic [bry_pkg::IdW-1:0] s_axi_rid,
    output logic [bry_pkg::DataW-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,

    // AXI manager
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [bry_pkg::IdW-1:0] m_axi_awid,
    output logic [bry_pkg::AddrW-1:0] m_axi_awaddr,
    output logic [bry_pkg::LenW-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic [3:0] m_axi_awregion,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [bry_pkg::DataW-1:0] m_axi_wdata,
    output logic [bry_pkg::StrbW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [bry_pkg::IdW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [bry_pkg::IdW-1:0] m_axi_arid,
    output logic [bry_pkg::AddrW-1:0] m_axi_araddr,
    output logic [bry_pkg::LenW-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic [3:0] m_axi_arregion,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [bry_pkg::IdW-1:0] m_axi_rid,
    input logic [bry_pkg::DataW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,

    // APB
    input logic [bry_pkg::ApbAddrW-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // PHY
    output logic phy_train_req,
    input logic phy_train_done,
    output logic [bry_pkg::Lanes*bry_pkg::LaneW-1:0] phy_tx_data,
    output logic phy_tx_valid,
    output logic phy_tx_sos,
    input logic [bry_pkg::Lanes*bry_pkg::LaneW-1:0] phy_rx_data,
    input logic phy_rx_valid,
    input logic phy_rx_sos
);

  // Unit connections
  bry_ax_if aw_stage ();
  bry_ax_if ar_stage ();
  bry_wstage_if w_stage ();
  bry_rstage_if r_stage ();
  bry_b_if b_stage ();
  bry_payload_if payload ();
  bry_flit_if tx_flit ();
  bry_wire_if tx_wire ();
  bry_wire_if rx_wire ();
  bry_flit_if rx_flit ();
  bry_peer_if peer ();
  bry_rxstate_if rxstate ();
  bry_release_if rx_release ();
  bry_r_if r_rx ();
  bry_b_if b_rx ();
  bry_ax_if aw_rx ();
  bry_ax_if ar_rx ();
  bry_w_if w_rx ();
  bry_credit_if credit ();
  bry_link_if link ();
  bry_event_if events ();

  // Local subordinate port
  bry_axi_sub #(
      .MaxOutstanding(MaxOutstanding)
  ) u_axi_sub (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awqos   (s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_arqos   (s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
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
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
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
      .tx     (tx_flit),
      .peer   (peer),
      .rxstate(rxstate),
      .credit (credit),
      .link   (link),
      .evt    (events)
  );

  // CRC and FEC
  bry_protect u_protect (
      .clk   (clk),
      .rst_n (rst_n),
      .tx_in (tx_flit),
      .tx_out(tx_wire),
      .rx_in (rx_wire),
      .rx_out(rx_flit),
      .evt   (events)
  );

  // Receive sequencing
  bry_reorder #(
      .SeqW        (SeqW),
      .ReorderDepth(ReorderDepth)
  ) u_reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx         (rx_flit),
      .peer       (peer),
      .rxstate    (rxstate),
      .release_out(rx_release),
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
      .release_in(rx_release),
      .r_out (r_rx),
      .b_out (b_rx),
      .aw_out(aw_rx),
      .ar_out(ar_rx),
      .w_out (w_rx),
      .credit(credit),
      .link  (link),
      .evt   (events)
  );

  // PHY, link state and registers
  bry_lsm u_lsm (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_paddr     (apb_paddr),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .phy_train_req (phy_train_req),
      .phy_train_done(phy_train_done),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_valid  (phy_tx_valid),
      .phy_tx_sos    (phy_tx_sos),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_sos    (phy_rx_sos),
      .tx_in         (tx_wire),
      .rx_out        (rx_wire),
      .peer          (peer),
      .evt           (events),
      .link          (link)
  );

endmodule
