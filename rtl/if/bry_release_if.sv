// In-order flits from bry_reorder to bry_unpack, one whole flit a cycle, no backpressure

interface bry_release_if #(
    parameter int unsigned SlotW = bry_pkg::SlotW
);
  import bry_pkg::SeqW;
  import bry_pkg::SlotsPerFlit;

  logic                               valid;
  logic [        SeqW-1:0]            seq;
  logic [SlotsPerFlit-1:0][SlotW-1:0] slots;

  modport src(output valid, output seq, output slots);
  modport dst(input valid, input seq, input slots);
endinterface
