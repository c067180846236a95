// Directory bank checker

module bnc_dir_chk
  import bnc_pkg::*;
#(
    parameter int unsigned ROWS = 2048,
    parameter int unsigned SET_W = 13,
    parameter int unsigned PORTS = 1,
    parameter int unsigned STATE_W = 2,
    parameter bit MARKS_IN_RAM = 1'b1,
    parameter int unsigned MARK_ENTRIES = 64,
    localparam int unsigned TagW = LINE_ADDR_W - SET_W,
    localparam int unsigned RowW = $clog2(ROWS),
    localparam int unsigned WayW = 1 + TagW + STATE_W + PORTS,
    localparam int unsigned MarkCountW = $clog2(MARK_ENTRIES + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            enable,
    input logic [     PORTS-1:0]           grant,
    input logic                            sweep_active_q,
    input logic                            sweep_done_q,
    input logic                            rd_valid_q,
    input logic                            ro_valid_q,
    input logic                            ecc_valid_q,
    input logic                            cmp_valid_q,
    input logic                            mod_valid_q,
    input logic [      RowW-1:0]           rd_row,
    input logic [      RowW-1:0]           ro_row,
    input logic [      RowW-1:0]           ecc_row,
    input logic [      RowW-1:0]           cmp_row,
    input logic [      RowW-1:0]           mod_row_q,
    input logic                            ram_write,
    input logic [  DIR_WAYS-1:0][WayW-1:0] mod_ways_q,
    input logic [  DIR_WAYS-1:0]           live,
    input logic [  DIR_WAYS-1:0]           marked,
    input logic [  DIR_WAYS-1:0]           free_vector,
    input logic                            victim_used,
    input logic                            allocated,
    input logic                            blocked,
    input logic [ DIR_WAY_W-1:0]           victim_way,
    input logic [ DIR_WAY_W-1:0]           free_way,
    input logic                            err_push,
    input logic                            err_in_ready,
    input logic                            wr_valid_q,
    // Read only with the mark table
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            wr_insert_q,
    input logic [MarkCountW-1:0]           mark_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [4:0][RowW-1:0] row;
  logic [4:0]           valid;
  logic                 rows_distinct;
  logic                 tags_distinct;

  assign row   = {mod_row_q, cmp_row, ecc_row, ro_row, rd_row};
  assign valid = {mod_valid_q, cmp_valid_q, ecc_valid_q, ro_valid_q, rd_valid_q};

  // Every row in flight between read and write is a different row
  always_comb begin
    rows_distinct = 1'b1;
    for (int first = 0; first < 5; first++) begin
      for (int second = first + 1; second < 5; second++) begin
        if (valid[first] && valid[second] && row[first] == row[second]) rows_distinct = 1'b0;
      end
    end
  end

  // No two live ways of a written row hold the same tag
  always_comb begin
    tags_distinct = 1'b1;
    for (int first = 0; first < DIR_WAYS; first++) begin
      for (int second = first + 1; second < DIR_WAYS; second++) begin
        if (mod_ways_q[first][WayW-1] && mod_ways_q[second][WayW-1] &&
            mod_ways_q[first][WayW-2-:TagW] == mod_ways_q[second][WayW-2-:TagW]) begin
          tags_distinct = 1'b0;
        end
      end
    end
  end

  row_hazard_a :
  assert property (@(posedge clk) disable iff (!rst_n) rows_distinct);
  unique_tags_a :
  assert property (@(posedge clk) disable iff (!rst_n) mod_valid_q |-> tags_distinct);

  // One RAM access per cycle, and none beside the sweep
  ram_port_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid_q && ram_write));
  sweep_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active_q |-> !rd_valid_q && !wr_valid_q);
  grant_after_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> enable && sweep_done_q);
  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  // A victim is a live unmarked way, a new line takes a free way first
  victim_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid_q && victim_used && !blocked |-> live[victim_way] && !marked[victim_way] && free_vector == '0);
  free_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid_q && allocated && !victim_used && !blocked |-> free_vector[free_way]);

  // Error reports and busy marks are never dropped
  err_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_in_ready);
  if (!MARKS_IN_RAM) begin : g_table
    mark_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid_q && wr_insert_q |-> mark_count < MarkCountW'(MARK_ENTRIES));
  end

endmodule

bind bnc_dir_bank bnc_dir_chk #(
    .ROWS        (ROWS),
    .SET_W       (SET_W),
    .PORTS       (PORTS),
    .STATE_W     (STATE_W),
    .MARKS_IN_RAM(MARKS_IN_RAM),
    .MARK_ENTRIES(MARK_ENTRIES)
) u_bnc_dir_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .grant         (grant),
    .sweep_active_q(sweep_active_q),
    .sweep_done_q  (sweep_done_q),
    .rd_valid_q    (rd_valid_q),
    .ro_valid_q    (ro_valid_q),
    .ecc_valid_q   (ecc_valid_q),
    .cmp_valid_q   (cmp_valid_q),
    .mod_valid_q   (mod_valid_q),
    .rd_row        (rd_q.row),
    .ro_row        (ro_q.row),
    .ecc_row       (ecc_q.row),
    .cmp_row       (cmp_q.row),
    .mod_row_q     (mod_row_q),
    .ram_write     (ram_write),
    .mod_ways_q    (mod_ways_q),
    .live          (live),
    .marked        (marked),
    .free_vector   (free_vector),
    .victim_used   (victim_used),
    .allocated     (allocated),
    .blocked       (blocked),
    .victim_way    (victim_way),
    .free_way      (free_way),
    .err_push      (cmp_valid_q && (|cmp_ce_q || |cmp_ue_q)),
    .err_in_ready  (err_in_ready),
    .wr_valid_q    (wr_valid_q),
    .wr_insert_q   (wr_insert_q),
    .mark_count    (mark_count)
);
