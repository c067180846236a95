// Data packets read out of the pool by the packet layer

interface bnc_read_done_if;
  import bnc_pkg::*;

  // One report per port for a packet whose last beat has left the pool
  logic   [FAB_PORTS-1:0] valid;
  lb_id_t [FAB_PORTS-1:0] buffer;

  modport reporter(output valid, output buffer);
  modport listener(input valid, input buffer);
endinterface
