// Uncached unit at the link agent

interface bnc_uc_sock_if;
  import bnc_pkg::*;

  logic req_valid;
  logic req_ready;
  sl_op_e req_opcode;
  sl_tag_t req_tag;
  pa_t req_addr;
  logic [SL_INFO_W-1:0] req_info;
  // Write data of a UcWr, or the buffer that receives the UcRd beat
  logic req_has_data;
  lb_id_t req_buffer;

  logic rsp_valid;
  logic rsp_ready;
  sl_tag_t rsp_tag;

  // Source entries freed in the cycle. Each gives back the socket REQ
  // credit that its operation kept.
  logic [1:0] source_freed;

  modport initiator(
      output req_valid,
      input req_ready,
      output req_opcode,
      output req_tag,
      output req_addr,
      output req_info,
      output req_has_data,
      output req_buffer,
      input rsp_valid,
      output rsp_ready,
      input rsp_tag,
      output source_freed
  );

  modport target(
      input req_valid,
      output req_ready,
      input req_opcode,
      input req_tag,
      input req_addr,
      input req_info,
      input req_has_data,
      input req_buffer,
      output rsp_valid,
      input rsp_ready,
      output rsp_tag,
      input source_freed
  );
endinterface
