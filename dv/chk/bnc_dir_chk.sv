// Directory bank checker

module bnc_dir_chk
  import bnc_pkg::*;
#(
    parameter int unsigned ROWS = 2048,
    parameter int unsigned PORTS = 1,
    parameter bit MARKS_IN_RAM = 1'b1,
    parameter int unsigned MARK_ENTRIES = 64,
    parameter bit ONE_PASS = 1'b0,
    localparam int unsigned RowW = $clog2(ROWS),
    localparam int unsigned MarkIdW = (MARK_ENTRIES > 1) ? $clog2(MARK_ENTRIES) : 1,
    localparam int unsigned MarkCountW = $clog2(MARK_ENTRIES + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enable,
    input logic [       PORTS-1:0] grant,
    input logic                    sweep_active_q,
    input logic                    sweep_write_q,
    input logic                    sweep_done_q,
    input logic                    rd_valid_q,
    input logic                    ro_valid_q,
    input logic                    ecc_valid_q,
    input logic                    cmp_valid_q,
    input logic                    mod_valid,
    input logic [        RowW-1:0] rd_row,
    input logic [        RowW-1:0] ro_row,
    input logic [        RowW-1:0] ecc_row,
    input logic [        RowW-1:0] cmp_row,
    input logic [        RowW-1:0] mod_row,
    input logic                    ram_write,
    input logic                    ram_enable_next,
    input logic                    ram_write_next,
    input logic [        RowW-1:0] ram_addr_next,
    input logic [        RowW-1:0] ram_addr,
    input logic                    wr_valid,
    // Read only with a mark table or mark slots
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                    wr_insert,
    input logic [  MarkCountW-1:0] mark_count,
    input logic [       TXN_W-1:0] wr_id,
    input logic [MARK_ENTRIES-1:0] clear_mask
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [4:0][RowW-1:0] row;
  logic [4:0]           valid;
  logic                 rows_distinct;

  assign row   = {mod_row, cmp_row, ecc_row, ro_row, rd_row};
  assign valid = {mod_valid, cmp_valid_q, ecc_valid_q, ro_valid_q, rd_valid_q};

  // Every row in flight between read and write is a different row
  always_comb begin
    rows_distinct = 1'b1;
    for (int first = 0; first < 5; first++) begin
      for (int second = first + 1; second < 5; second++) begin
        if (valid[first] && valid[second] && row[first] == row[second]) rows_distinct = 1'b0;
      end
    end
  end

  row_hazard_a :
  assert property (@(posedge clk) disable iff (!rst_n) rows_distinct);

  // One RAM access per cycle, and none beside the sweep
  ram_port_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid_q && ram_write));
  sweep_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active_q || sweep_write_q |-> !rd_valid_q && !wr_valid);
  grant_after_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> enable && sweep_done_q);
  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  // The controls given a cycle ahead match the access
  ram_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ram_enable_next
  ) == (ram_write || rd_valid_q) && $past(
      ram_write_next
  ) == ram_write);
  ram_ahead_addr_a :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write || rd_valid_q |-> $past(
      ram_addr_next
  ) == ram_addr);

  // A slot is never written in the cycle its clear lands, and every slot
  // write comes from a tracker entry
  if (ONE_PASS) begin : g_slots
    slot_write_clear_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid && wr_insert |-> 32'(wr_id) < MARK_ENTRIES && !clear_mask[wr_id[MarkIdW-1:0]]);
  end

  // Busy marks are never dropped
  if (!MARKS_IN_RAM && !ONE_PASS) begin : g_table
    mark_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid && wr_insert |-> mark_count < MarkCountW'(MARK_ENTRIES));
  end

endmodule

bind bnc_dir_bank bnc_dir_chk #(
    .ROWS        (ROWS),
    .PORTS       (PORTS),
    .MARKS_IN_RAM(MARKS_IN_RAM),
    .MARK_ENTRIES(MARK_ENTRIES),
    .ONE_PASS    (ONE_PASS)
) u_bnc_dir_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .grant(grant),
    .sweep_active_q(sweep_active_q),
    .sweep_write_q(sweep_write_q),
    .sweep_done_q(sweep_done_q),
    .rd_valid_q(rd_valid_q),
    .ro_valid_q(ro_valid_q),
    .ecc_valid_q(ecc_valid_q),
    .cmp_valid_q(cmp_valid_q),
    .mod_valid(row.mod_valid),
    .rd_row(rd_q.row),
    .ro_row(ro_q.row),
    .ecc_row(ecc_q.row),
    .cmp_row(cmp_q.row),
    .mod_row(row.mod_row),
    .ram_write(sweep_write_q || (row.wr_valid && row.wr_write)),
    .ram_enable_next(ram_enable_next),
    .ram_write_next(ram_write_next),
    .ram_addr_next(ram_addr_next),
    .ram_addr(sweep_write_q ? sweep_row_q - 1'b1 : (row.wr_valid && row.wr_write) ? row.wr_row : rd_q.row),
    .wr_valid(row.wr_valid),
    .wr_insert(row.wr_insert),
    .mark_count(mark_count),
    .wr_id(row.wr_id),
    .clear_mask(clear_mask)
);
