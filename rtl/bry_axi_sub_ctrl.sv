// AXI subordinate request control

module bry_axi_sub_ctrl #(
    parameter  int unsigned MaxOutstanding = bry_pkg::MaxOutstanding,
    localparam int unsigned PageBits       = 12,
    localparam int unsigned OwedW          = $clog2(2 * MaxOutstanding + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     link_open,
    input  logic                     s_axi_awvalid,
    output logic                     s_axi_awready,
    input  logic [     PageBits-1:0] s_axi_awaddr,
    input  logic [bry_pkg::LenW-1:0] s_axi_awlen,
    input  logic [              2:0] s_axi_awsize,
    input  logic [              1:0] s_axi_awburst,
    input  logic                     s_axi_arvalid,
    output logic                     s_axi_arready,
    input  logic [     PageBits-1:0] s_axi_araddr,
    input  logic [bry_pkg::LenW-1:0] s_axi_arlen,
    input  logic [              2:0] s_axi_arsize,
    input  logic [              1:0] s_axi_arburst,
    input  logic                     aw_table_full,
    input  logic                     ar_table_full,
    input  logic                     aw_stage_ready,
    input  logic                     ar_stage_ready,
    output logic                     aw_fire,
    output logic                     ar_fire,
    output logic                     aw_local,
    output logic                     ar_local,
    output logic                     aw_stage_push,
    output logic                     ar_stage_push,
    output logic [        OwedW-1:0] illegal_owed_q,
    output logic                     illegal_pulse_q
);

  logic aw_illegal;
  logic ar_illegal;

  // Check burst legality
  bry_axi_sub_legal u_aw_legal (
      .page_offset(s_axi_awaddr),
      .len        (s_axi_awlen),
      .size       (s_axi_awsize),
      .burst      (s_axi_awburst),
      .illegal    (aw_illegal)
  );

  bry_axi_sub_legal u_ar_legal (
      .page_offset(s_axi_araddr),
      .len        (s_axi_arlen),
      .size       (s_axi_arsize),
      .burst      (s_axi_arburst),
      .illegal    (ar_illegal)
  );

  // Accept a request when its table and staging have room
  assign s_axi_awready = rst_n && !aw_table_full && aw_stage_ready;
  assign s_axi_arready = rst_n && !ar_table_full && ar_stage_ready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;

  // Complete locally when illegal, when the link is closed or in the clear cycle
  assign aw_local = aw_illegal || !link_open || clear;
  assign ar_local = ar_illegal || !link_open || clear;

  // Stage remote requests for the packer
  assign aw_stage_push = aw_fire && !aw_local;
  assign ar_stage_push = ar_fire && !ar_local;

  // Pulse once per illegal burst. An illegal AW and AR in one cycle owe a second pulse.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      illegal_owed_q  <= '0;
      illegal_pulse_q <= 1'b0;
    end else begin
      illegal_owed_q <= illegal_owed_q + OwedW'(aw_fire && aw_illegal)
          + OwedW'(ar_fire && ar_illegal) - OwedW'(illegal_owed_q != '0);
      illegal_pulse_q <= (illegal_owed_q != '0);
    end
  end

endmodule
