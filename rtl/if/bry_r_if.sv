// R beat stream out of the receive buffer

interface bry_r_if;
  import bry_pkg::*;

  logic                valid;
  logic                ready;
  logic    [DataW-1:0] data;
  r_side_t             side;

  modport src(output valid, output data, output side, input ready);
  modport dst(input valid, input data, input side, output ready);
endinterface
