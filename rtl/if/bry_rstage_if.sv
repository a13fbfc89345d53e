// R staging seen by the packer: four-entry lookahead, data of entry 0

interface bry_rstage_if;
  import bry_pkg::*;

  logic    [MaxMsgBeats-1:0] valid;
  r_side_t [MaxMsgBeats-1:0] side;
  logic    [      DataW-1:0] data;
  logic                      pop;

  modport src(output valid, output side, output data, input pop);
  modport dst(input valid, input side, input data, output pop);
endinterface
