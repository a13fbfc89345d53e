// bry_axi_sub with flat ports for layout

module bry_axi_sub_flat
  import bry_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // AXI subordinate
    input  logic                           s_axi_awvalid,
    output logic                           s_axi_awready,
    input  logic [                IdW-1:0] s_axi_awid,
    input  logic [              AddrW-1:0] s_axi_awaddr,
    input  logic [               LenW-1:0] s_axi_awlen,
    input  logic [                    2:0] s_axi_awsize,
    input  logic [                    1:0] s_axi_awburst,
    input  logic                           s_axi_awlock,
    input  logic [                    3:0] s_axi_awcache,
    input  logic [                    2:0] s_axi_awprot,
    input  logic [                    3:0] s_axi_awqos,
    input  logic [                    3:0] s_axi_awregion,
    input  logic                           s_axi_wvalid,
    output logic                           s_axi_wready,
    input  logic [              DataW-1:0] s_axi_wdata,
    input  logic [              StrbW-1:0] s_axi_wstrb,
    input  logic                           s_axi_wlast,
    output logic                           s_axi_bvalid,
    input  logic                           s_axi_bready,
    output logic [                IdW-1:0] s_axi_bid,
    output logic [                    1:0] s_axi_bresp,
    input  logic                           s_axi_arvalid,
    output logic                           s_axi_arready,
    input  logic [                IdW-1:0] s_axi_arid,
    input  logic [              AddrW-1:0] s_axi_araddr,
    input  logic [               LenW-1:0] s_axi_arlen,
    input  logic [                    2:0] s_axi_arsize,
    input  logic [                    1:0] s_axi_arburst,
    input  logic                           s_axi_arlock,
    input  logic [                    3:0] s_axi_arcache,
    input  logic [                    2:0] s_axi_arprot,
    input  logic [                    3:0] s_axi_arqos,
    input  logic [                    3:0] s_axi_arregion,
    output logic                           s_axi_rvalid,
    input  logic                           s_axi_rready,
    output logic [                IdW-1:0] s_axi_rid,
    output logic [              DataW-1:0] s_axi_rdata,
    output logic [                    1:0] s_axi_rresp,
    output logic                           s_axi_rlast,
    // Requests to bry_pack
    output logic                           aw_stage_valid,
    input  logic                           aw_stage_ready,
    output logic [                AxW-1:0] aw_stage_ax,
    output logic                           ar_stage_valid,
    input  logic                           ar_stage_ready,
    output logic [                AxW-1:0] ar_stage_ax,
    output logic [        MaxMsgBeats-1:0] w_stage_valid,
    output logic [        MaxMsgBeats-1:0] w_stage_last,
    output logic [        MaxMsgBeats-1:0] w_stage_full,
    output logic [              DataW-1:0] w_stage_data,
    output logic [              StrbW-1:0] w_stage_strb,
    input  logic                           w_stage_pop,
    // Responses from bry_unpack
    input  logic                           r_rx_valid,
    output logic                           r_rx_ready,
    input  logic [              DataW-1:0] r_rx_data,
    input  logic [             RSideW-1:0] r_rx_side,
    input  logic                           b_rx_valid,
    output logic                           b_rx_ready,
    input  logic [     $bits(axi_b_t)-1:0] b_rx_b,
    // Link control
    input  logic                           link_clear,
    input  logic                           link_open,
    input  logic                           link_data_ok,
    input  logic                           link_full_resend,
    input  logic [$bits(link_state_e)-1:0] link_state,
    input  logic [                    3:0] link_resp_weight,
    input  logic [                   11:0] link_nak_holdoff,
    input  logic [                   15:0] link_replay_timeout,
    // Event
    output logic                           evt_illegal_burst
);

  bry_ax_if aw_stage ();
  bry_ax_if ar_stage ();
  bry_wstage_if w_stage ();
  bry_r_if r_rx ();
  bry_b_if b_rx ();
  bry_link_if link ();
  bry_event_if evt ();

  // Inputs to the interfaces
  assign aw_stage.ready = aw_stage_ready;
  assign ar_stage.ready = ar_stage_ready;
  assign w_stage.pop = w_stage_pop;
  assign r_rx.valid = r_rx_valid;
  assign r_rx.data = r_rx_data;
  assign r_rx.side = r_side_t'(r_rx_side);
  assign b_rx.valid = b_rx_valid;
  assign b_rx.b = axi_b_t'(b_rx_b);
  assign link.clear = link_clear;
  assign link.open = link_open;
  assign link.data_ok = link_data_ok;
  assign link.full_resend = link_full_resend;
  assign link.state = link_state_e'(link_state);
  assign link.resp_weight = link_resp_weight;
  assign link.nak_holdoff = link_nak_holdoff;
  assign link.replay_timeout = link_replay_timeout;

  // Outputs from the interfaces
  assign aw_stage_valid = aw_stage.valid;
  assign aw_stage_ax = aw_stage.ax;
  assign ar_stage_valid = ar_stage.valid;
  assign ar_stage_ax = ar_stage.ax;
  assign w_stage_valid = w_stage.valid;
  assign w_stage_last = w_stage.last;
  assign w_stage_full = w_stage.full;
  assign w_stage_data = w_stage.data;
  assign w_stage_strb = w_stage.strb;
  assign r_rx_ready = r_rx.ready;
  assign b_rx_ready = b_rx.ready;
  assign evt_illegal_burst = evt.illegal_burst;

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
      .evt           (evt)
  );

endmodule
