// Line buffer pool write port

interface bnc_lb_wr_if;
  import bnc_pkg::*;

  logic valid;
  logic ready;
  lb_id_t id;
  logic [BEAT_IDX_W-1:0] beat;
  beat_t data;
  logic poison;

  modport writer(output valid, input ready, output id, output beat, output data, output poison);
  modport pool(input valid, output ready, input id, input beat, input data, input poison);
endinterface
