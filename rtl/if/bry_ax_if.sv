// AW or AR request stream

interface bry_ax_if;
  import bry_pkg::*;

  logic    valid;
  logic    ready;
  axi_ax_t ax;

  modport src(output valid, output ax, input ready);
  modport dst(input valid, input ax, output ready);
endinterface
