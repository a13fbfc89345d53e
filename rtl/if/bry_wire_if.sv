// Flit halves in wire byte order, one half a cycle, no backpressure

interface bry_wire_if;
  import bry_pkg::*;

  logic             valid;
  logic             half;
  logic [HalfW-1:0] bytes;

  modport src(output valid, output half, output bytes);
  modport dst(input valid, input half, input bytes);
endinterface
