// CompAck table query

interface bnc_cat_if;
  import bnc_pkg::*;

  // Query answered in the next cycle: busy while a completion for the line
  // waits for the socket's CompAck
  logic query_valid;
  line_addr_t query_line;
  logic result_valid;
  logic result_busy;

  modport client(output query_valid, output query_line, input result_valid, input result_busy);
  modport table_port(input query_valid, input query_line, output result_valid, output result_busy);
endinterface
