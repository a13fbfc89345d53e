// Two-instance testbench

module bry_tb_top #(
    parameter int unsigned LinkDepth = 256,
    parameter int unsigned LinkReorderDepth = LinkDepth
);
  import bry_regs_pkg::*;
  import bry_tb_pkg::*;

  // Memory content salts, the model's SALT table
  localparam int SALT_A = 10;
  localparam int SALT_B = 11;

  logic clk = 1'b0;
  logic rst_n_a = 1'b0;
  logic rst_n_b = 1'b0;

  // One cycle is two time units; everything is counted in cycles
  always #1 clk = !clk;

  // Instance A wiring
  logic a_s_awvalid;
  logic a_s_awready;
  logic [7:0] a_s_awid;
  logic [47:0] a_s_awaddr;
  logic [7:0] a_s_awlen;
  logic [2:0] a_s_awsize;
  logic [1:0] a_s_awburst;
  logic a_s_awlock;
  logic [3:0] a_s_awcache;
  logic [2:0] a_s_awprot;
  logic [3:0] a_s_awqos;
  logic [3:0] a_s_awregion;
  logic a_s_wvalid;
  logic a_s_wready;
  logic [1023:0] a_s_wdata;
  logic [127:0] a_s_wstrb;
  logic a_s_wlast;
  logic a_s_bvalid;
  logic a_s_bready;
  logic [7:0] a_s_bid;
  logic [1:0] a_s_bresp;
  logic a_s_arvalid;
  logic a_s_arready;
  logic [7:0] a_s_arid;
  logic [47:0] a_s_araddr;
  logic [7:0] a_s_arlen;
  logic [2:0] a_s_arsize;
  logic [1:0] a_s_arburst;
  logic a_s_arlock;
  logic [3:0] a_s_arcache;
  logic [2:0] a_s_arprot;
  logic [3:0] a_s_arqos;
  logic [3:0] a_s_arregion;
  logic a_s_rvalid;
  logic a_s_rready;
  logic [7:0] a_s_rid;
  logic [1023:0] a_s_rdata;
  logic [1:0] a_s_rresp;
  logic a_s_rlast;
  logic a_m_awvalid;
  logic a_m_awready;
  logic [7:0] a_m_awid;
  logic [47:0] a_m_awaddr;
  logic [7:0] a_m_awlen;
  logic [2:0] a_m_awsize;
  logic [1:0] a_m_awburst;
  logic a_m_awlock;
  logic [3:0] a_m_awcache;
  logic [2:0] a_m_awprot;
  logic [3:0] a_m_awqos;
  logic [3:0] a_m_awregion;
  logic a_m_wvalid;
  logic a_m_wready;
  logic [1023:0] a_m_wdata;
  logic [127:0] a_m_wstrb;
  logic a_m_wlast;
  logic a_m_bvalid;
  logic a_m_bready;
  logic [7:0] a_m_bid;
  logic [1:0] a_m_bresp;
  logic a_m_arvalid;
  logic a_m_arready;
  logic [7:0] a_m_arid;
  logic [47:0] a_m_araddr;
  logic [7:0] a_m_arlen;
  logic [2:0] a_m_arsize;
  logic [1:0] a_m_arburst;
  logic a_m_arlock;
  logic [3:0] a_m_arcache;
  logic [2:0] a_m_arprot;
  logic [3:0] a_m_arqos;
  logic [3:0] a_m_arregion;
  logic a_m_rvalid;
  logic a_m_rready;
  logic [7:0] a_m_rid;
  logic [1023:0] a_m_rdata;
  logic [1:0] a_m_rresp;
  logic a_m_rlast;
  logic [11:0] a_apb_paddr;
  logic a_apb_psel;
  logic a_apb_penable;
  logic a_apb_pwrite;
  logic [31:0] a_apb_pwdata;
  logic [3:0] a_apb_pstrb;
  logic [2:0] a_apb_pprot;
  logic [31:0] a_apb_prdata;
  logic a_apb_pready;
  logic a_apb_pslverr;
  logic a_phy_train_req;
  logic a_phy_train_done;
  logic [1023:0] a_phy_tx_data;
  logic a_phy_tx_valid;
  logic a_phy_tx_sos;
  logic [1023:0] a_phy_rx_data;
  logic a_phy_rx_valid;
  logic a_phy_rx_sos;

  // Instance B wiring
  logic b_s_awvalid;
  logic b_s_awready;
  logic [7:0] b_s_awid;
  logic [47:0] b_s_awaddr;
  logic [7:0] b_s_awlen;
  logic [2:0] b_s_awsize;
  logic [1:0] b_s_awburst;
  logic b_s_awlock;
  logic [3:0] b_s_awcache;
  logic [2:0] b_s_awprot;
  logic [3:0] b_s_awqos;
  logic [3:0] b_s_awregion;
  logic b_s_wvalid;
  logic b_s_wready;
  logic [1023:0] b_s_wdata;
  logic [127:0] b_s_wstrb;
  logic b_s_wlast;
  logic b_s_bvalid;
  logic b_s_bready;
  logic [7:0] b_s_bid;
  logic [1:0] b_s_bresp;
  logic b_s_arvalid;
  logic b_s_arready;
  logic [7:0] b_s_arid;
  logic [47:0] b_s_araddr;
  logic [7:0] b_s_arlen;
  logic [2:0] b_s_arsize;
  logic [1:0] b_s_arburst;
  logic b_s_arlock;
  logic [3:0] b_s_arcache;
  logic [2:0] b_s_arprot;
  logic [3:0] b_s_arqos;
  logic [3:0] b_s_arregion;
  logic b_s_rvalid;
  logic b_s_rready;
  logic [7:0] b_s_rid;
  logic [1023:0] b_s_rdata;
  logic [1:0] b_s_rresp;
  logic b_s_rlast;
  logic b_m_awvalid;
  logic b_m_awready;
  logic [7:0] b_m_awid;
  logic [47:0] b_m_awaddr;
  logic [7:0] b_m_awlen;
  logic [2:0] b_m_awsize;
  logic [1:0] b_m_awburst;
  logic b_m_awlock;
  logic [3:0] b_m_awcache;
  logic [2:0] b_m_awprot;
  logic [3:0] b_m_awqos;
  logic [3:0] b_m_awregion;
  logic b_m_wvalid;
  logic b_m_wready;
  logic [1023:0] b_m_wdata;
  logic [127:0] b_m_wstrb;
  logic b_m_wlast;
  logic b_m_bvalid;
  logic b_m_bready;
  logic [7:0] b_m_bid;
  logic [1:0] b_m_bresp;
  logic b_m_arvalid;
  logic b_m_arready;
  logic [7:0] b_m_arid;
  logic [47:0] b_m_araddr;
  logic [7:0] b_m_arlen;
  logic [2:0] b_m_arsize;
  logic [1:0] b_m_arburst;
  logic b_m_arlock;
  logic [3:0] b_m_arcache;
  logic [2:0] b_m_arprot;
  logic [3:0] b_m_arqos;
  logic [3:0] b_m_arregion;
  logic b_m_rvalid;
  logic b_m_rready;
  logic [7:0] b_m_rid;
  logic [1023:0] b_m_rdata;
  logic [1:0] b_m_rresp;
  logic b_m_rlast;
  logic [11:0] b_apb_paddr;
  logic b_apb_psel;
  logic b_apb_penable;
  logic b_apb_pwrite;
  logic [31:0] b_apb_pwdata;
  logic [3:0] b_apb_pstrb;
  logic [2:0] b_apb_pprot;
  logic [31:0] b_apb_prdata;
  logic b_apb_pready;
  logic b_apb_pslverr;
  logic b_phy_train_req;
  logic b_phy_train_done;
  logic [1023:0] b_phy_tx_data;
  logic b_phy_tx_valid;
  logic b_phy_tx_sos;
  logic [1023:0] b_phy_rx_data;
  logic b_phy_rx_valid;
  logic b_phy_rx_sos;

  // Headers delivered by each channel
  logic ab_hdr_valid;
  logic [47:0] ab_hdr;
  logic ba_hdr_valid;
  logic [47:0] ba_hdr;

  // Instance A
  bry_top #(
      .ReplayDepth (LinkDepth),
      .ReorderDepth(LinkReorderDepth)
  ) u_a (
      .clk           (clk),
      .rst_n         (rst_n_a),
      .s_axi_awvalid (a_s_awvalid),
      .s_axi_awready (a_s_awready),
      .s_axi_awid    (a_s_awid),
      .s_axi_awaddr  (a_s_awaddr),
      .s_axi_awlen   (a_s_awlen),
      .s_axi_awsize  (a_s_awsize),
      .s_axi_awburst (a_s_awburst),
      .s_axi_awlock  (a_s_awlock),
      .s_axi_awcache (a_s_awcache),
      .s_axi_awprot  (a_s_awprot),
      .s_axi_awqos   (a_s_awqos),
      .s_axi_awregion(a_s_awregion),
      .s_axi_wvalid  (a_s_wvalid),
      .s_axi_wready  (a_s_wready),
      .s_axi_wdata   (a_s_wdata),
      .s_axi_wstrb   (a_s_wstrb),
      .s_axi_wlast   (a_s_wlast),
      .s_axi_bvalid  (a_s_bvalid),
      .s_axi_bready  (a_s_bready),
      .s_axi_bid     (a_s_bid),
      .s_axi_bresp   (a_s_bresp),
      .s_axi_arvalid (a_s_arvalid),
      .s_axi_arready (a_s_arready),
      .s_axi_arid    (a_s_arid),
      .s_axi_araddr  (a_s_araddr),
      .s_axi_arlen   (a_s_arlen),
      .s_axi_arsize  (a_s_arsize),
      .s_axi_arburst (a_s_arburst),
      .s_axi_arlock  (a_s_arlock),
      .s_axi_arcache (a_s_arcache),
      .s_axi_arprot  (a_s_arprot),
      .s_axi_arqos   (a_s_arqos),
      .s_axi_arregion(a_s_arregion),
      .s_axi_rvalid  (a_s_rvalid),
      .s_axi_rready  (a_s_rready),
      .s_axi_rid     (a_s_rid),
      .s_axi_rdata   (a_s_rdata),
      .s_axi_rresp   (a_s_rresp),
      .s_axi_rlast   (a_s_rlast),
      .m_axi_awvalid (a_m_awvalid),
      .m_axi_awready (a_m_awready),
      .m_axi_awid    (a_m_awid),
      .m_axi_awaddr  (a_m_awaddr),
      .m_axi_awlen   (a_m_awlen),
      .m_axi_awsize  (a_m_awsize),
      .m_axi_awburst (a_m_awburst),
      .m_axi_awlock  (a_m_awlock),
      .m_axi_awcache (a_m_awcache),
      .m_axi_awprot  (a_m_awprot),
      .m_axi_awqos   (a_m_awqos),
      .m_axi_awregion(a_m_awregion),
      .m_axi_wvalid  (a_m_wvalid),
      .m_axi_wready  (a_m_wready),
      .m_axi_wdata   (a_m_wdata),
      .m_axi_wstrb   (a_m_wstrb),
      .m_axi_wlast   (a_m_wlast),
      .m_axi_bvalid  (a_m_bvalid),
      .m_axi_bready  (a_m_bready),
      .m_axi_bid     (a_m_bid),
      .m_axi_bresp   (a_m_bresp),
      .m_axi_arvalid (a_m_arvalid),
      .m_axi_arready (a_m_arready),
      .m_axi_arid    (a_m_arid),
      .m_axi_araddr  (a_m_araddr),
      .m_axi_arlen   (a_m_arlen),
      .m_axi_arsize  (a_m_arsize),
      .m_axi_arburst (a_m_arburst),
      .m_axi_arlock  (a_m_arlock),
      .m_axi_arcache (a_m_arcache),
      .m_axi_arprot  (a_m_arprot),
      .m_axi_arqos   (a_m_arqos),
      .m_axi_arregion(a_m_arregion),
      .m_axi_rvalid  (a_m_rvalid),
      .m_axi_rready  (a_m_rready),
      .m_axi_rid     (a_m_rid),
      .m_axi_rdata   (a_m_rdata),
      .m_axi_rresp   (a_m_rresp),
      .m_axi_rlast   (a_m_rlast),
      .apb_paddr     (a_apb_paddr),
      .apb_psel      (a_apb_psel),
      .apb_penable   (a_apb_penable),
      .apb_pwrite    (a_apb_pwrite),
      .apb_pwdata    (a_apb_pwdata),
      .apb_pstrb     (a_apb_pstrb),
      .apb_pprot     (a_apb_pprot),
      .apb_prdata    (a_apb_prdata),
      .apb_pready    (a_apb_pready),
      .apb_pslverr   (a_apb_pslverr),
      .phy_train_req (a_phy_train_req),
      .phy_train_done(a_phy_train_done),
      .phy_tx_data   (a_phy_tx_data),
      .phy_tx_valid  (a_phy_tx_valid),
      .phy_tx_sos    (a_phy_tx_sos),
      .phy_rx_data   (a_phy_rx_data),
      .phy_rx_valid  (a_phy_rx_valid),
      .phy_rx_sos    (a_phy_rx_sos)
  );

  bry_axi_mgr_bfm #(
      .Name("a.s_axi")
  ) u_a_mgr (
      .clk     (clk),
      .rst_n   (rst_n_a),
      .awvalid (a_s_awvalid),
      .awready (a_s_awready),
      .awid    (a_s_awid),
      .awaddr  (a_s_awaddr),
      .awlen   (a_s_awlen),
      .awsize  (a_s_awsize),
      .awburst (a_s_awburst),
      .awlock  (a_s_awlock),
      .awcache (a_s_awcache),
      .awprot  (a_s_awprot),
      .awqos   (a_s_awqos),
      .awregion(a_s_awregion),
      .wvalid  (a_s_wvalid),
      .wready  (a_s_wready),
      .wdata   (a_s_wdata),
      .wstrb   (a_s_wstrb),
      .wlast   (a_s_wlast),
      .bvalid  (a_s_bvalid),
      .bready  (a_s_bready),
      .bid     (a_s_bid),
      .bresp   (a_s_bresp),
      .arvalid (a_s_arvalid),
      .arready (a_s_arready),
      .arid    (a_s_arid),
      .araddr  (a_s_araddr),
      .arlen   (a_s_arlen),
      .arsize  (a_s_arsize),
      .arburst (a_s_arburst),
      .arlock  (a_s_arlock),
      .arcache (a_s_arcache),
      .arprot  (a_s_arprot),
      .arqos   (a_s_arqos),
      .arregion(a_s_arregion),
      .rvalid  (a_s_rvalid),
      .rready  (a_s_rready),
      .rid     (a_s_rid),
      .rdata   (a_s_rdata),
      .rresp   (a_s_rresp),
      .rlast   (a_s_rlast)
  );

  bry_axi_mem_bfm #(
      .Name("a.m_axi"),
      .Salt(SALT_A)
  ) u_a_mem (
      .clk       (clk),
      .rst_n     (rst_n_a),
      .awvalid   (a_m_awvalid),
      .awready   (a_m_awready),
      .awid      (a_m_awid),
      .awaddr    (a_m_awaddr),
      .awlen     (a_m_awlen),
      .awsize    (a_m_awsize),
      .awburst   (a_m_awburst),
      .awlock    (a_m_awlock),
      .awcache   (a_m_awcache),
      .awprot    (a_m_awprot),
      .awqos     (a_m_awqos),
      .awregion  (a_m_awregion),
      .wvalid    (a_m_wvalid),
      .wready    (a_m_wready),
      .wdata     (a_m_wdata),
      .wstrb     (a_m_wstrb),
      .wlast     (a_m_wlast),
      .bvalid    (a_m_bvalid),
      .bready    (a_m_bready),
      .bid       (a_m_bid),
      .bresp     (a_m_bresp),
      .arvalid   (a_m_arvalid),
      .arready   (a_m_arready),
      .arid      (a_m_arid),
      .araddr    (a_m_araddr),
      .arlen     (a_m_arlen),
      .arsize    (a_m_arsize),
      .arburst   (a_m_arburst),
      .arlock    (a_m_arlock),
      .arcache   (a_m_arcache),
      .arprot    (a_m_arprot),
      .arqos     (a_m_arqos),
      .arregion  (a_m_arregion),
      .rvalid    (a_m_rvalid),
      .rready    (a_m_rready),
      .rid       (a_m_rid),
      .rdata     (a_m_rdata),
      .rresp     (a_m_rresp),
      .rlast     (a_m_rlast),
      .link_clear(u_a.link.clear)
  );

  bry_apb_bfm #(
      .Name("a.apb")
  ) u_a_apb (
      .clk    (clk),
      .rst_n  (rst_n_a),
      .paddr  (a_apb_paddr),
      .psel   (a_apb_psel),
      .penable(a_apb_penable),
      .pwrite (a_apb_pwrite),
      .pwdata (a_apb_pwdata),
      .pstrb  (a_apb_pstrb),
      .pprot  (a_apb_pprot),
      .prdata (a_apb_prdata),
      .pready (a_apb_pready),
      .pslverr(a_apb_pslverr)
  );

  // Instance B
  bry_top #(
      .ReplayDepth (LinkDepth),
      .ReorderDepth(LinkReorderDepth)
  ) u_b (
      .clk           (clk),
      .rst_n         (rst_n_b),
      .s_axi_awvalid (b_s_awvalid),
      .s_axi_awready (b_s_awready),
      .s_axi_awid    (b_s_awid),
      .s_axi_awaddr  (b_s_awaddr),
      .s_axi_awlen   (b_s_awlen),
      .s_axi_awsize  (b_s_awsize),
      .s_axi_awburst (b_s_awburst),
      .s_axi_awlock  (b_s_awlock),
      .s_axi_awcache (b_s_awcache),
      .s_axi_awprot  (b_s_awprot),
      .s_axi_awqos   (b_s_awqos),
      .s_axi_awregion(b_s_awregion),
      .s_axi_wvalid  (b_s_wvalid),
      .s_axi_wready  (b_s_wready),
      .s_axi_wdata   (b_s_wdata),
      .s_axi_wstrb   (b_s_wstrb),
      .s_axi_wlast   (b_s_wlast),
      .s_axi_bvalid  (b_s_bvalid),
      .s_axi_bready  (b_s_bready),
      .s_axi_bid     (b_s_bid),
      .s_axi_bresp   (b_s_bresp),
      .s_axi_arvalid (b_s_arvalid),
      .s_axi_arready (b_s_arready),
      .s_axi_arid    (b_s_arid),
      .s_axi_araddr  (b_s_araddr),
      .s_axi_arlen   (b_s_arlen),
      .s_axi_arsize  (b_s_arsize),
      .s_axi_arburst (b_s_arburst),
      .s_axi_arlock  (b_s_arlock),
      .s_axi_arcache (b_s_arcache),
      .s_axi_arprot  (b_s_arprot),
      .s_axi_arqos   (b_s_arqos),
      .s_axi_arregion(b_s_arregion),
      .s_axi_rvalid  (b_s_rvalid),
      .s_axi_rready  (b_s_rready),
      .s_axi_rid     (b_s_rid),
      .s_axi_rdata   (b_s_rdata),
      .s_axi_rresp   (b_s_rresp),
      .s_axi_rlast   (b_s_rlast),
      .m_axi_awvalid (b_m_awvalid),
      .m_axi_awready (b_m_awready),
      .m_axi_awid    (b_m_awid),
      .m_axi_awaddr  (b_m_awaddr),
      .m_axi_awlen   (b_m_awlen),
      .m_axi_awsize  (b_m_awsize),
      .m_axi_awburst (b_m_awburst),
      .m_axi_awlock  (b_m_awlock),
      .m_axi_awcache (b_m_awcache),
      .m_axi_awprot  (b_m_awprot),
      .m_axi_awqos   (b_m_awqos),
      .m_axi_awregion(b_m_awregion),
      .m_axi_wvalid  (b_m_wvalid),
      .m_axi_wready  (b_m_wready),
      .m_axi_wdata   (b_m_wdata),
      .m_axi_wstrb   (b_m_wstrb),
      .m_axi_wlast   (b_m_wlast),
      .m_axi_bvalid  (b_m_bvalid),
      .m_axi_bready  (b_m_bready),
      .m_axi_bid     (b_m_bid),
      .m_axi_bresp   (b_m_bresp),
      .m_axi_arvalid (b_m_arvalid),
      .m_axi_arready (b_m_arready),
      .m_axi_arid    (b_m_arid),
      .m_axi_araddr  (b_m_araddr),
      .m_axi_arlen   (b_m_arlen),
      .m_axi_arsize  (b_m_arsize),
      .m_axi_arburst (b_m_arburst),
      .m_axi_arlock  (b_m_arlock),
      .m_axi_arcache (b_m_arcache),
      .m_axi_arprot  (b_m_arprot),
      .m_axi_arqos   (b_m_arqos),
      .m_axi_arregion(b_m_arregion),
      .m_axi_rvalid  (b_m_rvalid),
      .m_axi_rready  (b_m_rready),
      .m_axi_rid     (b_m_rid),
      .m_axi_rdata   (b_m_rdata),
      .m_axi_rresp   (b_m_rresp),
      .m_axi_rlast   (b_m_rlast),
      .apb_paddr     (b_apb_paddr),
      .apb_psel      (b_apb_psel),
      .apb_penable   (b_apb_penable),
      .apb_pwrite    (b_apb_pwrite),
      .apb_pwdata    (b_apb_pwdata),
      .apb_pstrb     (b_apb_pstrb),
      .apb_pprot     (b_apb_pprot),
      .apb_prdata    (b_apb_prdata),
      .apb_pready    (b_apb_pready),
      .apb_pslverr   (b_apb_pslverr),
      .phy_train_req (b_phy_train_req),
      .phy_train_done(b_phy_train_done),
      .phy_tx_data   (b_phy_tx_data),
      .phy_tx_valid  (b_phy_tx_valid),
      .phy_tx_sos    (b_phy_tx_sos),
      .phy_rx_data   (b_phy_rx_data),
      .phy_rx_valid  (b_phy_rx_valid),
      .phy_rx_sos    (b_phy_rx_sos)
  );

  bry_axi_mgr_bfm #(
      .Name("b.s_axi")
  ) u_b_mgr (
      .clk     (clk),
      .rst_n   (rst_n_b),
      .awvalid (b_s_awvalid),
      .awready (b_s_awready),
      .awid    (b_s_awid),
      .awaddr  (b_s_awaddr),
      .awlen   (b_s_awlen),
      .awsize  (b_s_awsize),
      .awburst (b_s_awburst),
      .awlock  (b_s_awlock),
      .awcache (b_s_awcache),
      .awprot  (b_s_awprot),
      .awqos   (b_s_awqos),
      .awregion(b_s_awregion),
      .wvalid  (b_s_wvalid),
      .wready  (b_s_wready),
      .wdata   (b_s_wdata),
      .wstrb   (b_s_wstrb),
      .wlast   (b_s_wlast),
      .bvalid  (b_s_bvalid),
      .bready  (b_s_bready),
      .bid     (b_s_bid),
      .bresp   (b_s_bresp),
      .arvalid (b_s_arvalid),
      .arready (b_s_arready),
      .arid    (b_s_arid),
      .araddr  (b_s_araddr),
      .arlen   (b_s_arlen),
      .arsize  (b_s_arsize),
      .arburst (b_s_arburst),
      .arlock  (b_s_arlock),
      .arcache (b_s_arcache),
      .arprot  (b_s_arprot),
      .arqos   (b_s_arqos),
      .arregion(b_s_arregion),
      .rvalid  (b_s_rvalid),
      .rready  (b_s_rready),
      .rid     (b_s_rid),
      .rdata   (b_s_rdata),
      .rresp   (b_s_rresp),
      .rlast   (b_s_rlast)
  );

  bry_axi_mem_bfm #(
      .Name("b.m_axi"),
      .Salt(SALT_B)
  ) u_b_mem (
      .clk       (clk),
      .rst_n     (rst_n_b),
      .awvalid   (b_m_awvalid),
      .awready   (b_m_awready),
      .awid      (b_m_awid),
      .awaddr    (b_m_awaddr),
      .awlen     (b_m_awlen),
      .awsize    (b_m_awsize),
      .awburst   (b_m_awburst),
      .awlock    (b_m_awlock),
      .awcache   (b_m_awcache),
      .awprot    (b_m_awprot),
      .awqos     (b_m_awqos),
      .awregion  (b_m_awregion),
      .wvalid    (b_m_wvalid),
      .wready    (b_m_wready),
      .wdata     (b_m_wdata),
      .wstrb     (b_m_wstrb),
      .wlast     (b_m_wlast),
      .bvalid    (b_m_bvalid),
      .bready    (b_m_bready),
      .bid       (b_m_bid),
      .bresp     (b_m_bresp),
      .arvalid   (b_m_arvalid),
      .arready   (b_m_arready),
      .arid      (b_m_arid),
      .araddr    (b_m_araddr),
      .arlen     (b_m_arlen),
      .arsize    (b_m_arsize),
      .arburst   (b_m_arburst),
      .arlock    (b_m_arlock),
      .arcache   (b_m_arcache),
      .arprot    (b_m_arprot),
      .arqos     (b_m_arqos),
      .arregion  (b_m_arregion),
      .rvalid    (b_m_rvalid),
      .rready    (b_m_rready),
      .rid       (b_m_rid),
      .rdata     (b_m_rdata),
      .rresp     (b_m_rresp),
      .rlast     (b_m_rlast),
      .link_clear(u_b.link.clear)
  );

  bry_apb_bfm #(
      .Name("b.apb")
  ) u_b_apb (
      .clk    (clk),
      .rst_n  (rst_n_b),
      .paddr  (b_apb_paddr),
      .psel   (b_apb_psel),
      .penable(b_apb_penable),
      .pwrite (b_apb_pwrite),
      .pwdata (b_apb_pwdata),
      .pstrb  (b_apb_pstrb),
      .pprot  (b_apb_pprot),
      .prdata (b_apb_prdata),
      .pready (b_apb_pready),
      .pslverr(b_apb_pslverr)
  );

  bry_phy_channel #(
      .Name("A->B")
  ) u_ab (
      .clk          (clk),
      .train_req    (a_phy_train_req),
      .train_done   (a_phy_train_done),
      .tx_valid     (a_phy_tx_valid),
      .tx_sos       (a_phy_tx_sos),
      .tx_data      (a_phy_tx_data),
      .rx_valid     (b_phy_rx_valid),
      .rx_sos       (b_phy_rx_sos),
      .rx_data      (b_phy_rx_data),
      .rx_rst_n     (rst_n_b),
      .rx_train_req (b_phy_train_req),
      .rx_tx_valid  (b_phy_tx_valid),
      .hdr_valid    (ab_hdr_valid),
      .hdr          (ab_hdr),
      .rev_hdr_valid(ba_hdr_valid),
      .rev_hdr      (ba_hdr),
      .rev_sos      (a_phy_rx_sos)
  );

  bry_phy_channel #(
      .Name("B->A")
  ) u_ba (
      .clk          (clk),
      .train_req    (b_phy_train_req),
      .train_done   (b_phy_train_done),
      .tx_valid     (b_phy_tx_valid),
      .tx_sos       (b_phy_tx_sos),
      .tx_data      (b_phy_tx_data),
      .rx_valid     (a_phy_rx_valid),
      .rx_sos       (a_phy_rx_sos),
      .rx_data      (a_phy_rx_data),
      .rx_rst_n     (rst_n_a),
      .rx_train_req (a_phy_train_req),
      .rx_tx_valid  (a_phy_tx_valid),
      .hdr_valid    (ba_hdr_valid),
      .hdr          (ba_hdr),
      .rev_hdr_valid(ab_hdr_valid),
      .rev_hdr      (ab_hdr),
      .rev_sos      (b_phy_rx_sos)
  );

  // Test library and cases
  `include "bry_test_lib.svh"
  `include "bry_tests_link.svh"
  `include "bry_tests_loss.svh"
  `include "bry_tests_cov.svh"
  `include "bry_tests_rxcov.svh"
  `include "bry_tests_resend.svh"
  `include "bry_tests_proto.svh"
  `include "bry_tests_model.svh"
  `include "bry_tests_audit.svh"
  `include "bry_tests_settings.svh"
  `include "bry_tests.svh"

endmodule
