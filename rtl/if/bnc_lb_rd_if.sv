// Line buffer pool read port

// Read data returns in request order with its own valid.
interface bnc_lb_rd_if;
  import bnc_pkg::*;

  logic req_valid;
  logic req_ready;
  lb_id_t req_id;
  logic [BEAT_IDX_W-1:0] req_beat;

  logic rsp_valid;
  logic rsp_ready;
  beat_t rsp_data;
  logic rsp_poison;

  modport reader(output req_valid, input req_ready, output req_id, output req_beat,
                 input rsp_valid, output rsp_ready, input rsp_data, input rsp_poison);
  modport pool(input req_valid, output req_ready, input req_id, input req_beat,
               output rsp_valid, input rsp_ready, output rsp_data, output rsp_poison);
endinterface
