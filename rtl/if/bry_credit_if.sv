// Cumulative freed-entry counts of the receive buffers, indexed by credit_ch_e

interface bry_credit_if;
  import bry_pkg::*;

  logic [Channels-1:0][CreditW-1:0] freed;

  modport src(output freed);
  modport dst(input freed);
endinterface
