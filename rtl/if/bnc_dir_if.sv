// Directory access port

// One request per cycle per port. The response returns in request order.
// Entry contents are carried as the unit's own state encoding.
interface bnc_dir_if #(
    parameter int unsigned STATE_W = 22
);
  import bnc_pkg::*;

  logic req_valid;
  logic req_ready;
  dir_op_e req_op;
  line_addr_t req_line;
  logic [STATE_W-1:0] req_state;
  logic [DIR_WAY_W-1:0] req_way;
  logic [TXN_W-1:0] req_id;

  logic rsp_valid;
  logic [TXN_W-1:0] rsp_id;
  logic rsp_hit;
  logic rsp_unknown;
  logic [DIR_WAY_W-1:0] rsp_way;
  logic [STATE_W-1:0] rsp_state;
  logic rsp_marked;
  // Allocation in a full set hands back the victim
  logic rsp_victim_valid;
  line_addr_t rsp_victim_line;
  logic [STATE_W-1:0] rsp_victim_state;
  logic rsp_full;

  modport client(output req_valid, input req_ready, output req_op, output req_line,
                 output req_state, output req_way, output req_id, input rsp_valid, input rsp_id,
                 input rsp_hit, input rsp_unknown, input rsp_way, input rsp_state,
                 input rsp_marked, input rsp_victim_valid, input rsp_victim_line,
                 input rsp_victim_state, input rsp_full);

  modport dir(input req_valid, output req_ready, input req_op, input req_line, input req_state,
              input req_way, input req_id, output rsp_valid, output rsp_id, output rsp_hit,
              output rsp_unknown, output rsp_way, output rsp_state, output rsp_marked,
              output rsp_victim_valid, output rsp_victim_line, output rsp_victim_state,
              output rsp_full);
endinterface
