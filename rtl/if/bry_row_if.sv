// Payload rows released in sequence order, no backpressure

interface bry_row_if;
  import bry_pkg::*;

  logic            valid;
  logic            row;
  logic [RowW-1:0] slots;

  modport src(output valid, output row, output slots);
  modport dst(input valid, input row, input slots);
endinterface
