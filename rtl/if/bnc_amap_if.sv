// Address map lookup port

interface bnc_amap_if;
  import bnc_pkg::*;

  // Lookup, one per cycle, answered two cycles later in order
  logic lookup_valid;
  pa_t lookup_addr;
  node_t lookup_src;

  logic result_valid;
  amap_status_e result_status;
  node_t result_home;
  logic result_uncached;

  modport client(output lookup_valid, output lookup_addr, output lookup_src,
                 input result_valid, input result_status, input result_home,
                 input result_uncached);

  modport map(input lookup_valid, input lookup_addr, input lookup_src,
              output result_valid, output result_status, output result_home,
              output result_uncached);
endinterface
