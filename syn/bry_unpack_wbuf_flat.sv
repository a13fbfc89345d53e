// bry_unpack W beat buffer for layout on its own

module bry_unpack_wbuf_flat
  import bry_pkg::*;
#(
    localparam int unsigned Width  = 1 + StrbW + DataW,
    localparam int unsigned Depth  = WBufBeats,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              in0_valid,
    output logic              in0_ready,
    input  logic [ Width-1:0] in0_data,
    input  logic              in1_valid,
    output logic              in1_ready,
    input  logic [ Width-1:0] in1_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ Width-1:0] out_data,
    output logic [CountW-1:0] count
);

  bry_fifo_2w #(
      .Width(Width),
      .Depth(Depth)
  ) u_wbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in0_valid(in0_valid),
      .in0_ready(in0_ready),
      .in0_data (in0_data),
      .in1_valid(in1_valid),
      .in1_ready(in1_ready),
      .in1_data (in1_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
