// Packet layer ports to its error and event logic

interface bnc_fpl_status_if;
  import bnc_pkg::*;

  logic [FAB_PORTS-1:0] link_error;
  logic [FAB_PORTS-1:0] link_fail_pulse;
  logic [FAB_PORTS-1:0] poison_error;
  pa_t  [FAB_PORTS-1:0] poison_error_addr;
  logic [FAB_PORTS-1:0] replay_start;

  modport ports(
      output link_error,
      output link_fail_pulse,
      output poison_error,
      output poison_error_addr,
      output replay_start
  );

  modport status(
      input link_error,
      input link_fail_pulse,
      input poison_error,
      input poison_error_addr,
      input replay_start
  );
endinterface
