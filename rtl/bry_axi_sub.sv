// AXI subordinate port

module bry_axi_sub #(
    parameter int unsigned MaxOutstanding = bry_pkg::MaxOutstanding
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  s_axi_awvalid,
    output logic                                  s_axi_awready,
    input  logic             [  bry_pkg::IdW-1:0] s_axi_awid,
    input  logic             [bry_pkg::AddrW-1:0] s_axi_awaddr,
    input  logic             [ bry_pkg::LenW-1:0] s_axi_awlen,
    input  logic             [               2:0] s_axi_awsize,
    input  logic             [               1:0] s_axi_awburst,
    input  logic                                  s_axi_awlock,
    input  logic             [               3:0] s_axi_awcache,
    input  logic             [               2:0] s_axi_awprot,
    input  logic             [               3:0] s_axi_awqos,
    input  logic             [               3:0] s_axi_awregion,
    input  logic                                  s_axi_wvalid,
    output logic                                  s_axi_wready,
    input  logic             [bry_pkg::DataW-1:0] s_axi_wdata,
    input  logic             [bry_pkg::StrbW-1:0] s_axi_wstrb,
    input  logic                                  s_axi_wlast,
    output logic                                  s_axi_bvalid,
    input  logic                                  s_axi_bready,
    output logic             [  bry_pkg::IdW-1:0] s_axi_bid,
    output logic             [               1:0] s_axi_bresp,
    input  logic                                  s_axi_arvalid,
    output logic                                  s_axi_arready,
    input  logic             [  bry_pkg::IdW-1:0] s_axi_arid,
    input  logic             [bry_pkg::AddrW-1:0] s_axi_araddr,
    input  logic             [ bry_pkg::LenW-1:0] s_axi_arlen,
    input  logic             [               2:0] s_axi_arsize,
    input  logic             [               1:0] s_axi_arburst,
    input  logic                                  s_axi_arlock,
    input  logic             [               3:0] s_axi_arcache,
    input  logic             [               2:0] s_axi_arprot,
    input  logic             [               3:0] s_axi_arqos,
    input  logic             [               3:0] s_axi_arregion,
    output logic                                  s_axi_rvalid,
    input  logic                                  s_axi_rready,
    output logic             [  bry_pkg::IdW-1:0] s_axi_rid,
    output logic             [bry_pkg::DataW-1:0] s_axi_rdata,
    output logic             [               1:0] s_axi_rresp,
    output logic                                  s_axi_rlast,
           bry_ax_if.src                          aw_stage,
           bry_ax_if.src                          ar_stage,
           bry_wstage_if.src                      w_stage,
           bry_r_if.dst                           r_rx,
           bry_b_if.dst                           b_rx,
           bry_link_if.dst                        link,
           bry_event_if.sub                       evt
);

  import bry_pkg::*;

  localparam int unsigned PageBits = 12;
  localparam int unsigned ReqStageDepth = 4;
  localparam int unsigned ReqStageCountW = $clog2(ReqStageDepth + 1);
  localparam int unsigned OwedW = $clog2(2 * MaxOutstanding + 1);

  logic                         clear;
  logic                         link_open;
  axi_ax_t                      aw_req;
  axi_ax_t                      ar_req;
  logic                         aw_fire;
  logic                         ar_fire;
  logic                         aw_local;
  logic                         ar_local;
  logic                         aw_table_full;
  logic                         ar_table_full;
  logic                         aw_stage_ready;
  logic                         ar_stage_ready;
  logic    [ReqStageCountW-1:0] aw_stage_count;
  logic    [ReqStageCountW-1:0] ar_stage_count;
  logic                         w_stage_push;
  logic                         w_stage_ready;
  logic                         aw_stage_push;
  logic                         ar_stage_push;
  logic    [         OwedW-1:0] illegal_owed_q;
  logic                         illegal_pulse_q;

  assign clear = link.clear;
  assign link_open = link.open;

  // Gather the request fields
  assign aw_req = '{
          region: s_axi_awregion,
          qos: s_axi_awqos,
          prot: s_axi_awprot,
          cache: s_axi_awcache,
          lock: s_axi_awlock,
          burst: s_axi_awburst,
          size: s_axi_awsize,
          len: s_axi_awlen,
          addr: s_axi_awaddr,
          id: s_axi_awid
      };

  assign ar_req = '{
          region: s_axi_arregion,
          qos: s_axi_arqos,
          prot: s_axi_arprot,
          cache: s_axi_arcache,
          lock: s_axi_arlock,
          burst: s_axi_arburst,
          size: s_axi_arsize,
          len: s_axi_arlen,
          addr: s_axi_araddr,
          id: s_axi_arid
      };

  // Check legality, accept requests and pulse on illegal bursts
  bry_axi_sub_ctrl #(
      .MaxOutstanding(MaxOutstanding)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .link_open      (link_open),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awaddr   (s_axi_awaddr[PageBits-1:0]),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_araddr   (s_axi_araddr[PageBits-1:0]),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .aw_table_full  (aw_table_full),
      .ar_table_full  (ar_table_full),
      .aw_stage_ready (aw_stage_ready),
      .ar_stage_ready (ar_stage_ready),
      .aw_fire        (aw_fire),
      .ar_fire        (ar_fire),
      .aw_local       (aw_local),
      .ar_local       (ar_local),
      .aw_stage_push  (aw_stage_push),
      .ar_stage_push  (ar_stage_push),
      .illegal_owed_q (illegal_owed_q),
      .illegal_pulse_q(illegal_pulse_q)
  );

  // Stage remote requests for the packer
  bry_fifo #(
      .Width(AxW),
      .Depth(ReqStageDepth)
  ) u_aw_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (aw_stage_push),
      .in_ready (aw_stage_ready),
      .in_data  (aw_req),
      .out_valid(aw_stage.valid),
      .out_ready(aw_stage.ready),
      .out_data (aw_stage.ax),
      .count    (aw_stage_count)
  );

  bry_fifo #(
      .Width(AxW),
      .Depth(ReqStageDepth)
  ) u_ar_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (ar_stage_push),
      .in_ready (ar_stage_ready),
      .in_data  (ar_req),
      .out_valid(ar_stage.valid),
      .out_ready(ar_stage.ready),
      .out_data (ar_stage.ax),
      .count    (ar_stage_count)
  );

  // Track outstanding writes and route W beats
  bry_axi_sub_wtab #(
      .Entries(MaxOutstanding)
  ) u_wtab (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .alloc      (aw_fire),
      .alloc_id   (s_axi_awid),
      .alloc_local(aw_local),
      .full       (aw_table_full),
      .wvalid     (s_axi_wvalid),
      .wready     (s_axi_wready),
      .wlast      (s_axi_wlast),
      .stage_push (w_stage_push),
      .stage_ready(w_stage_ready),
      .b_rx       (b_rx),
      .bvalid     (s_axi_bvalid),
      .bready     (s_axi_bready),
      .bid        (s_axi_bid),
      .bresp      (s_axi_bresp)
  );

  bry_axi_sub_wstage u_wstage (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (w_stage_push),
      .push_ready(w_stage_ready),
      .push_data (s_axi_wdata),
      .push_strb (s_axi_wstrb),
      .push_last (s_axi_wlast),
      .w_stage   (w_stage)
  );

  // Track outstanding reads and return R
  bry_axi_sub_rtab #(
      .Entries(MaxOutstanding)
  ) u_rtab (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .alloc      (ar_fire),
      .alloc_id   (s_axi_arid),
      .alloc_len  (s_axi_arlen),
      .alloc_local(ar_local),
      .full       (ar_table_full),
      .r_rx       (r_rx),
      .rvalid     (s_axi_rvalid),
      .rready     (s_axi_rready),
      .rid        (s_axi_rid),
      .rdata      (s_axi_rdata),
      .rresp      (s_axi_rresp),
      .rlast      (s_axi_rlast)
  );

  assign evt.illegal_burst = illegal_pulse_q;

endmodule
