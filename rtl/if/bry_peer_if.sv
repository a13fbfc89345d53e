// Header of every good received flit

interface bry_peer_if;
  import bry_pkg::*;

  logic      valid;
  flit_hdr_t hdr;

  modport src(output valid, output hdr);
  modport dst(input valid, input hdr);
endinterface
