// W beat stream out of the receive buffer

interface bry_w_if;
  import bry_pkg::*;

  logic             valid;
  logic             ready;
  logic [DataW-1:0] data;
  logic [StrbW-1:0] strb;
  logic             last;

  modport src(output valid, output data, output strb, output last, input ready);
  modport dst(input valid, input data, input strb, input last, output ready);
endinterface
