// CompAck table query

interface bnc_cat_if;
  import bnc_pkg::*;

  // Query answered in the next cycle: busy while a completion for the line
  // waits for the socket's CompAck
  logic query_valid;
  line_addr_t query_line;
  // The query is for an Inv. The line's completions that have not started on
  // the link become use-once grants and no longer make it busy.
  logic query_inv;
  logic result_valid;
  logic result_busy;

  modport client(
      output query_valid,
      output query_line,
      output query_inv,
      input result_valid,
      input result_busy
  );
  modport table_port(
      input query_valid,
      input query_line,
      input query_inv,
      output result_valid,
      output result_busy
  );
endinterface
