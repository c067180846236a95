// Directory bank row path

interface bnc_dir_row_if #(
    parameter int unsigned TAG_W = 27,
    parameter int unsigned ROW_W = 11,
    parameter int unsigned STATE_W = 2,
    parameter int unsigned PORTS = 1,
    parameter int unsigned WAY_W = 1 + TAG_W + STATE_W + PORTS,
    parameter int unsigned ROW_DATA_W = 16,
    parameter int unsigned MARK_COUNT_W = 7,
    parameter int unsigned ERR_COUNT_W = 4
);
  import bnc_pkg::*;

  localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1;

  // Corrected row at CMP
  logic                                     cmp_valid;
  logic       [       PortW-1:0]            cmp_port;
  dir_op_e                                  cmp_op;
  logic       [       TAG_W-1:0]            cmp_tag;
  logic       [       ROW_W-1:0]            cmp_row;
  logic       [     STATE_W-1:0]            cmp_state;
  logic       [       TXN_W-1:0]            cmp_id;
  logic                                     cmp_cancel;
  exd_apply_e                               cmp_apply;
  logic       [    DIR_WAYS-1:0][WAY_W-1:0] cmp_ways;
  logic       [    DIR_WAYS-1:0]            cmp_ce;
  logic       [    DIR_WAYS-1:0]            cmp_ue;
  logic       [MARK_COUNT_W-1:0]            mark_count;

  // Stage state of MOD and WR
  logic                                     mod_valid;
  logic                                     mod_write;
  logic       [       ROW_W-1:0]            mod_row;
  logic       [  ROW_DATA_W-1:0]            wr_data;
  // The write stage is read by the busy table, where the marks are kept in
  // a table, and by the bank checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     wr_valid;
  logic                                     wr_write;
  logic       [       ROW_W-1:0]            wr_row;
  logic                                     wr_insert;
  logic       [       TXN_W-1:0]            wr_id;
  logic       [   DIR_WAY_W-1:0]            wr_insert_way;
  logic       [    DIR_WAYS-1:0]            wr_remove;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ ERR_COUNT_W-1:0]            err_count;

  modport read(
      output cmp_valid,
      output cmp_port,
      output cmp_op,
      output cmp_tag,
      output cmp_row,
      output cmp_state,
      output cmp_id,
      output cmp_cancel,
      output cmp_apply,
      output cmp_ways,
      output cmp_ce,
      output cmp_ue,
      output mark_count,
      input mod_valid,
      input mod_write,
      input mod_row,
      input wr_valid,
      input wr_write,
      input wr_row,
      input wr_data,
      input wr_insert,
      input wr_id,
      input wr_insert_way,
      input wr_remove,
      input err_count
  );

  modport update(
      input cmp_valid,
      input cmp_port,
      input cmp_op,
      input cmp_tag,
      input cmp_row,
      input cmp_state,
      input cmp_id,
      input cmp_cancel,
      input cmp_apply,
      input cmp_ways,
      input cmp_ce,
      input cmp_ue,
      input mark_count,
      output mod_valid,
      output mod_write,
      output mod_row,
      output wr_valid,
      output wr_write,
      output wr_row,
      output wr_data,
      output wr_insert,
      output wr_id,
      output wr_insert_way,
      output wr_remove,
      output err_count
  );
endinterface
