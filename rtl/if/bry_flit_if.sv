// Slot-aligned flit rows with header, one row a cycle, no backpressure

interface bry_flit_if;
  import bry_pkg::*;

  logic            valid;
  logic            row;
  flit_hdr_t       hdr;
  logic [RowW-1:0] slots;

  modport src(output valid, output row, output hdr, output slots);
  modport dst(input valid, input row, input hdr, input slots);
endinterface
