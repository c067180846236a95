// Directory busy-mark table

module bnc_dir_marks
  import bnc_pkg::*;
#(
    parameter int unsigned ROWS = 2048,
    parameter int unsigned ENTRIES = 64,
    localparam int unsigned RowW = $clog2(ROWS),
    localparam int unsigned CountW = $clog2(ENTRIES + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [     RowW-1:0] lookup_row,
    output logic [ DIR_WAYS-1:0] lookup_mask,
    input  logic                 update_valid,
    input  logic [     RowW-1:0] update_row,
    input  logic                 insert_valid,
    input  logic [DIR_WAY_W-1:0] insert_way,
    input  logic [ DIR_WAYS-1:0] remove_mask,
    output logic [   CountW-1:0] count
);

  localparam int unsigned EntryW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  logic [ENTRIES-1:0]                valid_q;
  logic [ENTRIES-1:0][     RowW-1:0] row_q;
  logic [ENTRIES-1:0][DIR_WAY_W-1:0] way_q;
  logic [ CountW-1:0]                count_q;
  logic [ENTRIES-1:0]                free;
  logic                              free_found;
  logic [ENTRIES-1:0]                free_onehot;
  logic [ EntryW-1:0]                free_index;
  logic [ CountW-1:0]                removed;
  logic [ENTRIES-1:0]                removed_entries;

  // Gather the marked ways of one row
  always_comb begin
    lookup_mask = '0;
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      if (valid_q[entry] && row_q[entry] == lookup_row) begin
        lookup_mask[way_q[entry]] = 1'b1;
      end
    end
  end

  // Pick a free entry for an insert
  assign free = ~valid_q;

  bnc_ffs #(
      .N(ENTRIES)
  ) u_free (
      .request(free),
      .found  (free_found),
      .onehot (free_onehot),
      .index  (free_index)
  );

  // Find the entries an update removes
  always_comb begin
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      removed_entries[entry] = valid_q[entry] && row_q[entry] == update_row && remove_mask[way_q[entry]];
    end
  end

  // Count the removed marks
  always_comb begin
    removed = '0;
    for (int way = 0; way < DIR_WAYS; way++) begin
      removed = removed + CountW'(remove_mask[way]);
    end
  end

  // Apply one row update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
    end else if (update_valid) begin
      if (insert_valid) begin
        valid_q <= (valid_q & ~removed_entries) | free_onehot;
      end else begin
        valid_q <= valid_q & ~removed_entries;
      end
      count_q <= count_q + CountW'(insert_valid && free_found) - removed;
    end
  end

  // Store the inserted position
  always_ff @(posedge clk) begin
    if (update_valid && insert_valid && free_found) begin
      row_q[free_index] <= update_row;
      way_q[free_index] <= insert_way;
    end
  end

  assign count = count_q;

endmodule
