// Early directory lookup of socket requests

interface bnc_rrt_look_if;
  import bnc_pkg::*;

  // Read, RdOwn or Upgrade leaving the link agent's request queue
  logic look_valid;
  sl_tag_t look_tag;
  pa_t look_addr;

  // Such a request refused by the address map, which never reaches the tracker
  logic drop_valid;
  sl_tag_t drop_tag;

  modport agent(
      output look_valid,
      output look_tag,
      output look_addr,
      output drop_valid,
      output drop_tag
  );

  modport tracker(
      input look_valid,
      input look_tag,
      input look_addr,
      input drop_valid,
      input drop_tag
  );
endinterface
