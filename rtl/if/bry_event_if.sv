// Counted events from the units to bry_lsm

interface bry_event_if;
  logic       fec_flit;
  logic       fec_bad;
  logic [1:0] fec_corrected;
  logic       nak_tx;
  logic       nak_rx;
  logic       resend;
  logic       full_resend;
  logic       replay_proto_err;
  logic       unpack_proto_err;
  logic       illegal_burst;

  modport protect(output fec_flit, output fec_bad, output fec_corrected);
  modport reorder(output nak_tx);
  modport replay(output nak_rx, output resend, output full_resend, output replay_proto_err);
  modport unpack(output unpack_proto_err);
  modport sub(output illegal_burst);
  modport lsm(
      input fec_flit,
      input fec_bad,
      input fec_corrected,
      input nak_tx,
      input nak_rx,
      input resend,
      input full_resend,
      input replay_proto_err,
      input unpack_proto_err,
      input illegal_burst
  );
endinterface
