// Snoop engine probe of the remote request tracker

interface bnc_rrt_probe_if;
  import bnc_pkg::*;

  typedef enum logic [2:0] {
    PROBE_MISS       = 3'd0,
    PROBE_PARKED     = 3'd1,
    PROBE_WRITEBACK  = 3'd2,
    PROBE_INV_MARKED = 3'd3,
    PROBE_RETRY      = 3'd4
  } probe_result_e;

  // Forward or Inv that reached the snoop engine
  logic probe_valid;
  logic probe_ready;
  fab_hdr_t probe_hdr;

  // Writeback hit: the forward is served from the entry's buffer
  logic result_valid;
  probe_result_e result;
  lb_id_t result_buffer;
  logic result_dirty;

  // Parked forward released once its entry has sent its deferred response
  logic release_valid;
  logic release_ready;
  fab_hdr_t release_hdr;

  // Snoop engine finished a forward served from a writeback entry
  logic served_valid;
  line_addr_t served_line;

  // Recall snoop handed to the link agent, named by its recall tag
  logic recall_sent_valid;
  sl_tag_t recall_sent_tag;

  modport engine(output probe_valid, input probe_ready, output probe_hdr, input result_valid,
                 input result, input result_buffer, input result_dirty, input release_valid,
                 output release_ready, input release_hdr, output served_valid,
                 output served_line, output recall_sent_valid, output recall_sent_tag);

  modport tracker(input probe_valid, output probe_ready, input probe_hdr, output result_valid,
                  output result, output result_buffer, output result_dirty,
                  output release_valid, input release_ready, output release_hdr,
                  input served_valid, input served_line, input recall_sent_valid,
                  input recall_sent_tag);
endinterface
