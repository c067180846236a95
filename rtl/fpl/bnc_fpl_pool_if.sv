// Packet layer ports to its pool client

interface bnc_fpl_pool_if #(
    parameter int SPARES = 8
);
  import bnc_pkg::*;

  localparam int Ports = FAB_PORTS;
  localparam int Sources = 6;
  localparam int SpareCountW = $clog2(SPARES + 1);

  // Data packets taken from the sources
  logic        [Sources-1:0]                  accept_data;
  lb_id_t      [Sources-1:0]                  accept_buffer;

  // Buffers held for each receiver
  logic        [  Ports-1:0][SpareCountW-1:0] spare_count;
  lb_id_t      [  Ports-1:0]                  spare_id;
  logic        [  Ports-1:0]                  spare_take;

  // Request credit release against the request-data stock
  fab_credit_t [  Ports-1:0]                  req_window;
  logic        [  Ports-1:0]                  req_release_want;
  logic        [  Ports-1:0]                  req_release;
  logic        [  Ports-1:0]                  req_data_head;
  lb_class_e   [  Ports-1:0]                  req_data_class;
  logic                                       putm_taken;

  // Data packets whose beats each transmitter has read
  logic        [  Ports-1:0]                  read_done;
  lb_id_t      [  Ports-1:0]                  read_id;
  logic        [  Ports-1:0]                  read_release;
  lb_class_e   [  Ports-1:0]                  read_class;
  logic        [  Ports-1:0]                  read_report;

  modport ports(
      output accept_data,
      output accept_buffer,
      input spare_count,
      input spare_id,
      output spare_take,
      output req_window,
      output req_release_want,
      input req_release,
      output req_data_head,
      output req_data_class,
      output putm_taken,
      output read_done,
      output read_id,
      output read_release,
      output read_class,
      output read_report
  );

  modport pool(
      input accept_data,
      input accept_buffer,
      output spare_count,
      output spare_id,
      input spare_take,
      input req_window,
      input req_release_want,
      output req_release,
      input req_data_head,
      input req_data_class,
      input putm_taken,
      input read_done,
      input read_id,
      input read_release,
      input read_class,
      input read_report
  );
endinterface
