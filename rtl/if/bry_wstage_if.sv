// W staging seen by the packer: four-entry lookahead, data of entry 0

interface bry_wstage_if;
  import bry_pkg::*;

  logic [MaxMsgBeats-1:0] valid;
  logic [MaxMsgBeats-1:0] last;
  logic [MaxMsgBeats-1:0] full;
  logic [      DataW-1:0] data;
  logic [      StrbW-1:0] strb;
  logic                   pop;

  modport src(output valid, output last, output full, output data, output strb, input pop);
  modport dst(input valid, input last, input full, input data, input strb, output pop);
endinterface
