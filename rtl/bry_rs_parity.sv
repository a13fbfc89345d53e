// Reed-Solomon parity contribution of part of a flit

module bry_rs_parity
  import bry_fec_pkg::*;
#(
    parameter int unsigned FirstBit = 0,
    parameter int unsigned Width = CheckedBits
) (
    input  logic [  Width-1:0] data,
    output logic [ParityW-1:0] parity
);

  // Fold each parity bit from its row of the linear map
  for (genvar j = 0; j < ParityW; j++) begin : g_bit
    assign parity[j] = ^(data & ParityRows[j][FirstBit+:Width]);
  end

endmodule
