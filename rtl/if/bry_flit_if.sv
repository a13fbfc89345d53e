// Slot-aligned flit rows with header, one row a cycle, no backpressure

interface bry_flit_if #(
    parameter int unsigned SlotW = bry_pkg::SlotW
);
  import bry_pkg::SlotsPerRow;
  import bry_pkg::flit_hdr_t;

  localparam int unsigned RowW = SlotsPerRow * SlotW;

  logic                 valid;
  logic                 row;
  flit_hdr_t            hdr;
  logic      [RowW-1:0] slots;

  modport src(output valid, output row, output hdr, output slots);
  modport dst(input valid, input row, input hdr, input slots);
endinterface
