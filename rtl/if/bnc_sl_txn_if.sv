// Transaction across the socket link made on behalf of a unit

// The initiator sends a request or snoop and receives its response. Instances:
// the home tracker's requests to the socket, the snoop engine's snoops to the
// socket, and the socket's snoops to the home tracker.
interface bnc_sl_txn_if;
  import bnc_pkg::*;

  logic req_valid;
  logic req_ready;
  sl_op_e req_opcode;
  sl_tag_t req_tag;
  pa_t req_addr;
  // Data carried with the request (writebacks), or the buffer that
  // receives the response data
  logic req_has_data;
  lb_id_t req_buffer;

  logic rsp_valid;
  logic rsp_ready;
  sl_op_e rsp_opcode;
  sl_tag_t rsp_tag;
  mesi_e rsp_state;
  logic rsp_has_data;
  logic rsp_poison;
  // Snoop answer whose directory lookup was unknown
  logic rsp_error;
  lb_id_t rsp_buffer;
  // Line of the request or snoop that is answered
  pa_t rsp_addr;

  modport initiator(output req_valid, input req_ready, output req_opcode, output req_tag,
                    output req_addr, output req_has_data, output req_buffer,
                    input rsp_valid, output rsp_ready, input rsp_opcode, input rsp_tag,
                    input rsp_state, input rsp_has_data, input rsp_poison, input rsp_error,
                    input rsp_buffer, input rsp_addr);

  modport target(input req_valid, output req_ready, input req_opcode, input req_tag,
                 input req_addr, input req_has_data, input req_buffer,
                 output rsp_valid, input rsp_ready, output rsp_opcode, output rsp_tag,
                 output rsp_state, output rsp_has_data, output rsp_poison, output rsp_error,
                 output rsp_buffer, output rsp_addr);
endinterface
