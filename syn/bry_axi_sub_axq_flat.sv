// bry_axi_sub AW or AR staging for layout on its own

module bry_axi_sub_axq_flat
  import bry_pkg::*;
#(
    // Keep this equal to ReqStageDepth in bry_axi_sub, which is local to that
    // module and cannot be read from here
    localparam int unsigned Depth  = 4,
    localparam int unsigned Width  = AxW,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ Width-1:0] in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ Width-1:0] out_data,
    output logic [CountW-1:0] count
);

  bry_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_axq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
