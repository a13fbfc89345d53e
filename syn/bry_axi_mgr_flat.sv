// bry_axi_mgr with flat ports for layout

module bry_axi_mgr_flat
  import bry_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // AXI manager
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic [                IdW-1:0] m_axi_awid,
    output logic [              AddrW-1:0] m_axi_awaddr,
    output logic [               LenW-1:0] m_axi_awlen,
    output logic [                    2:0] m_axi_awsize,
    output logic [                    1:0] m_axi_awburst,
    output logic                           m_axi_awlock,
    output logic [                    3:0] m_axi_awcache,
    output logic [                    2:0] m_axi_awprot,
    output logic [                    3:0] m_axi_awqos,
    output logic [                    3:0] m_axi_awregion,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output logic [              DataW-1:0] m_axi_wdata,
    output logic [              StrbW-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic [                IdW-1:0] m_axi_bid,
    input  logic [                    1:0] m_axi_bresp,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    output logic [                IdW-1:0] m_axi_arid,
    output logic [              AddrW-1:0] m_axi_araddr,
    output logic [               LenW-1:0] m_axi_arlen,
    output logic [                    2:0] m_axi_arsize,
    output logic [                    1:0] m_axi_arburst,
    output logic                           m_axi_arlock,
    output logic [                    3:0] m_axi_arcache,
    output logic [                    2:0] m_axi_arprot,
    output logic [                    3:0] m_axi_arqos,
    output logic [                    3:0] m_axi_arregion,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    input  logic [                IdW-1:0] m_axi_rid,
    input  logic [              DataW-1:0] m_axi_rdata,
    input  logic [                    1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    // Requests from bry_unpack
    input  logic                           aw_rx_valid,
    output logic                           aw_rx_ready,
    input  logic [                AxW-1:0] aw_rx_ax,
    input  logic                           ar_rx_valid,
    output logic                           ar_rx_ready,
    input  logic [                AxW-1:0] ar_rx_ax,
    input  logic                           w_rx_valid,
    output logic                           w_rx_ready,
    input  logic [              DataW-1:0] w_rx_data,
    input  logic [              StrbW-1:0] w_rx_strb,
    input  logic                           w_rx_last,
    // Responses to bry_pack
    output logic [        MaxMsgBeats-1:0] r_stage_valid,
    output logic [ MaxMsgBeats*RSideW-1:0] r_stage_side,
    output logic [              DataW-1:0] r_stage_data,
    input  logic                           r_stage_pop,
    output logic                           b_stage_valid,
    input  logic                           b_stage_ready,
    output logic [     $bits(axi_b_t)-1:0] b_stage_b,
    // Link control
    input  logic                           link_clear,
    input  logic                           link_open,
    input  logic                           link_data_ok,
    input  logic                           link_full_resend,
    input  logic [$bits(link_state_e)-1:0] link_state,
    input  logic [                    3:0] link_resp_weight,
    input  logic [                   11:0] link_nak_holdoff,
    input  logic [                   15:0] link_replay_timeout
);

  bry_ax_if aw_rx ();
  bry_ax_if ar_rx ();
  bry_w_if w_rx ();
  bry_rstage_if r_stage ();
  bry_b_if b_stage ();
  bry_link_if link ();

  // Inputs to the interfaces
  assign aw_rx.valid = aw_rx_valid;
  assign aw_rx.ax = axi_ax_t'(aw_rx_ax);
  assign ar_rx.valid = ar_rx_valid;
  assign ar_rx.ax = axi_ax_t'(ar_rx_ax);
  assign w_rx.valid = w_rx_valid;
  assign w_rx.data = w_rx_data;
  assign w_rx.strb = w_rx_strb;
  assign w_rx.last = w_rx_last;
  assign r_stage.pop = r_stage_pop;
  assign b_stage.ready = b_stage_ready;
  assign link.clear = link_clear;
  assign link.open = link_open;
  assign link.data_ok = link_data_ok;
  assign link.full_resend = link_full_resend;
  assign link.state = link_state_e'(link_state);
  assign link.resp_weight = link_resp_weight;
  assign link.nak_holdoff = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  // Outputs from the interfaces
  assign aw_rx_ready = aw_rx.ready;
  assign ar_rx_ready = ar_rx.ready;
  assign w_rx_ready = w_rx.ready;
  assign r_stage_valid = r_stage.valid;
  assign r_stage_side = r_stage.side;
  assign r_stage_data = r_stage.data;
  assign b_stage_valid = b_stage.valid;
  assign b_stage_b = b_stage.b;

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

endmodule
