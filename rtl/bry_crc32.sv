// CRC-32 contribution of part of a flit

module bry_crc32
  import bry_fec_pkg::*;
#(
    parameter int unsigned FirstBit = 0,
    parameter int unsigned Width = MsgBits
) (
    input  logic [Width-1:0] data,
    output logic [ CrcW-1:0] crc
);

  // Fold each CRC bit from its row of the linear map
  for (genvar j = 0; j < CrcW; j++) begin : g_bit
    assign crc[j] = ^(data & CrcRows[j][FirstBit+:Width]);
  end

endmodule
