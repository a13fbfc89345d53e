// B response stream

interface bry_b_if;
  import bry_pkg::*;

  logic   valid;
  logic   ready;
  axi_b_t b;

  modport src(output valid, output b, input ready);
  modport dst(input valid, input b, output ready);
endinterface
