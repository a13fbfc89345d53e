// Link control from bry_lsm to the link-layer units

interface bry_link_if;
  import bry_pkg::*;

  logic               clear;
  logic               open;
  logic               data_ok;
  logic               full_resend;
  link_state_e        state;
  logic        [ 3:0] resp_weight;
  logic        [11:0] nak_holdoff;
  logic        [15:0] replay_timeout;

  modport src(
      output clear,
      output open,
      output data_ok,
      output full_resend,
      output state,
      output resp_weight,
      output nak_holdoff,
      output replay_timeout
  );
  modport dst(
      input clear,
      input open,
      input data_ok,
      input full_resend,
      input state,
      input resp_weight,
      input nak_holdoff,
      input replay_timeout
  );
endinterface
