// Single-byte error locator for one codeword

module bry_rs_locate
  import bry_fec_pkg::*;
#(
    parameter int unsigned Length = 86
) (
    input  logic [GfW-1:0] s0,
    input  logic [GfW-1:0] s1,
    output logic           fix,
    output logic           fail,
    output logic [GfW-1:0] position,
    output logic [GfW-1:0] value
);

  logic [GfW-1:0] log0;
  logic [GfW-1:0] log1;
  logic [  GfW:0] difference;
  logic           in_range;

  // Take the error position as log S1 - log S0 modulo 255
  assign log0 = GfLog[s0];
  assign log1 = GfLog[s1];
  assign difference = {1'b0, log1} - {1'b0, log0};
  assign position = difference[GfW] ? difference[GfW-1:0] - GfW'(1) : difference[GfW-1:0];
  assign in_range = position < GfW'(Length);

  // Correct one byte when both syndromes agree on a position inside the codeword
  assign fix = (s0 != '0) && (s1 != '0) && in_range;
  assign fail = ((s0 != '0) || (s1 != '0)) && !fix;
  assign value = s0;

endmodule
