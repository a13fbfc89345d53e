// Reed-Solomon syndrome contribution of part of a flit

module bry_rs_syndrome
  import bry_fec_pkg::*;
#(
    parameter int unsigned FirstBit = 0,
    parameter int unsigned Width = FlitBits
) (
    input  logic [    Width-1:0] data,
    output logic [SyndromeW-1:0] syndrome
);

  // Fold each syndrome bit from its row of the linear map
  for (genvar j = 0; j < SyndromeW; j++) begin : g_bit
    assign syndrome[j] = ^(data & SyndromeRows[j][FirstBit+:Width]);
  end

endmodule
