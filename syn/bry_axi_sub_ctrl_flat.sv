// bry_axi_sub request control for layout on its own

module bry_axi_sub_ctrl_flat
  import bry_pkg::*;
#(
    localparam int unsigned PageBits = 12
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                link_open,
    // Request handshakes and burst fields from the port
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [PageBits-1:0] s_axi_awaddr,
    input  logic [    LenW-1:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    input  logic [PageBits-1:0] s_axi_araddr,
    input  logic [    LenW-1:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    // Room in the tables and staging
    input  logic                aw_table_full,
    input  logic                ar_table_full,
    input  logic                aw_stage_ready,
    input  logic                ar_stage_ready,
    // Allocation and staging
    output logic                aw_fire,
    output logic                ar_fire,
    output logic                aw_local,
    output logic                ar_local,
    output logic                aw_stage_push,
    output logic                ar_stage_push,
    // Illegal-burst event
    output logic                illegal_pulse_q
);

  // Leave open the owed pulse count, which only the checkers read
  bry_axi_sub_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .link_open      (link_open),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_araddr   (s_axi_araddr),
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
      .illegal_owed_q (),
      .illegal_pulse_q(illegal_pulse_q)
  );

endmodule
