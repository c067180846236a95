// Socket request to a tracker

interface bnc_sreq_if;
  import bnc_pkg::*;

  logic valid;
  logic ready;
  sl_op_e opcode;
  sl_tag_t tag;
  pa_t addr;
  node_t home;
  logic [SL_INFO_W-1:0] info;
  // Write data already in the pool (WbMtoI, UcWr)
  logic has_data;
  lb_id_t buffer;

  modport src(output valid, input ready, output opcode, output tag, output addr, output home,
              output info, output has_data, output buffer);

  modport dst(input valid, output ready, input opcode, input tag, input addr, input home,
              input info, input has_data, input buffer);
endinterface
