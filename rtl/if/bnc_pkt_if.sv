// Fabric packet between a unit and the packet layer

interface bnc_pkt_if;
  import bnc_pkg::*;

  logic valid;
  logic ready;
  pkt_t pkt;

  modport src(output valid, input ready, output pkt);
  modport dst(input valid, output ready, input pkt);
endinterface
