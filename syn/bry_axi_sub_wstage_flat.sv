// bry_axi_sub W staging for layout on its own

module bry_axi_sub_wstage_flat
  import bry_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    // W beats from the port
    input  logic                   push,
    output logic                   push_ready,
    input  logic [      DataW-1:0] push_data,
    input  logic [      StrbW-1:0] push_strb,
    input  logic                   push_last,
    // Lookahead to bry_pack
    output logic [MaxMsgBeats-1:0] w_stage_valid,
    output logic [MaxMsgBeats-1:0] w_stage_last,
    output logic [MaxMsgBeats-1:0] w_stage_full,
    output logic [      DataW-1:0] w_stage_data,
    output logic [      StrbW-1:0] w_stage_strb,
    input  logic                   w_stage_pop
);

  bry_wstage_if w_stage ();

  // Inputs to the interface
  assign w_stage.pop   = w_stage_pop;

  // Outputs from the interface
  assign w_stage_valid = w_stage.valid;
  assign w_stage_last  = w_stage.last;
  assign w_stage_full  = w_stage.full;
  assign w_stage_data  = w_stage.data;
  assign w_stage_strb  = w_stage.strb;

  bry_axi_sub_wstage u_wstage (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (push),
      .push_ready(push_ready),
      .push_data (push_data),
      .push_strb (push_strb),
      .push_last (push_last),
      .w_stage   (w_stage)
  );

endmodule
