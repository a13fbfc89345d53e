// Receive state reported in every transmitted header

interface bry_rxstate_if;
  import bry_pkg::*;

  logic      [SeqW-1:0] ack;
  logic                 nak_valid;
  nak_mode_e            nak_mode;
  logic      [SeqW-1:0] nak_seq;

  modport src(output ack, output nak_valid, output nak_mode, output nak_seq);
  modport dst(input ack, input nak_valid, input nak_mode, input nak_seq);
endinterface
