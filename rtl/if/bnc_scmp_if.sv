// Completion to the socket for one of its requests

interface bnc_scmp_if;
  import bnc_pkg::*;

  logic valid;
  logic ready;
  sl_tag_t tag;
  pa_t addr;
  mesi_e state;
  logic error;
  // Data is read from the pool and freed by the link agent once sent
  logic has_data;
  lb_id_t buffer;
  lb_class_e buffer_class;
  // Set on every completion but the last that reads one buffer, so the
  // buffer is freed only after the last
  logic keep_buffer;

  // Pulses when the completion has left on the link
  logic sent;
  sl_tag_t sent_tag;

  // Set from a register while the link agent's data queue has room for one
  // more completion beyond those queued and offered. A completion that has
  // data or an error is loaded into the offer only while this is set, and
  // not in the cycle after such a load, which the flag does not yet count.
  logic data_room;

  modport src(output valid, input ready, output tag, output addr, output state, output error,
              output has_data, output buffer, output buffer_class, output keep_buffer, input sent,
              input sent_tag, input data_room);

  modport dst(input valid, output ready, input tag, input addr, input state, input error,
              input has_data, input buffer, input buffer_class, input keep_buffer, output sent,
              output sent_tag, output data_room);
endinterface
