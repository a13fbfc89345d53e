// Flit payload from the packer, two slot-aligned rows per flit

interface bry_payload_if #(
    parameter int unsigned SlotW = bry_pkg::SlotW
);
  import bry_pkg::SlotsPerRow;

  localparam int unsigned RowW = SlotsPerRow * SlotW;

  logic            valid;
  logic            ready;
  logic            row;
  logic [RowW-1:0] slots;

  modport src(output valid, output row, output slots, input ready);
  modport dst(input valid, input row, input slots, output ready);
endinterface
