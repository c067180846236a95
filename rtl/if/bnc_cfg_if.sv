// Configuration and status between the CSRs and the units

interface bnc_cfg_if;
  import bnc_pkg::*;

  // Configuration
  logic enable;
  node_t node_id;
  logic [NODE_COUNT_W-1:0] node_count;
  route_e [MAX_NODES-1:0] route;
  logic [LINK_TIMEOUT_W-1:0] replay_timeout;
  logic [LINK_LIMIT_W-1:0] replay_limit;
  logic inject_exd;
  logic inject_rld;
  logic inject_double;
  logic [UC_TIMEOUT_W-1:0] uc_timeout;

  // Status
  logic exd_sweep_done;
  logic rld_sweep_done;
  logic [FAB_PORTS-1:0] link_up;
  logic [FAB_PORTS-1:0] link_failed;
  logic exd_injected;
  logic rld_injected;

  // Ready for traffic once enabled and every sweep is done
  logic running;

  modport csr(output enable, output node_id, output node_count, output route,
              output replay_timeout, output replay_limit, output inject_exd, output inject_rld,
              output inject_double, input exd_sweep_done, input rld_sweep_done, input link_up, input link_failed,
              input exd_injected, input rld_injected, output running, output uc_timeout);

  modport unit(input enable, input node_id, input node_count, input route,
               input replay_timeout, input replay_limit, input running, input uc_timeout);

  modport exd(input node_id, input node_count, input inject_exd, input inject_double,
              output exd_sweep_done, output exd_injected);

  modport rld(input inject_rld, input inject_double, output rld_sweep_done,
              output rld_injected);

  modport fpl(input enable, input node_id, input route, input replay_timeout,
              input replay_limit, input running, output link_up, output link_failed);
endinterface
