// Directory mark slots, one per client entry

module bnc_dir_slots
  import bnc_pkg::*;
#(
    parameter int unsigned ROWS = 2048,
    parameter int unsigned ENTRIES = 64,
    localparam int unsigned RowW = $clog2(ROWS),
    localparam int unsigned EntryW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [     RowW-1:0] lookup_row,
    output logic [ DIR_WAYS-1:0] lookup_mask,
    input  logic                 write_valid,
    input  logic [   EntryW-1:0] write_entry,
    input  logic [     RowW-1:0] write_row,
    input  logic [DIR_WAY_W-1:0] write_way,
    input  logic [  ENTRIES-1:0] clear_mask
);

  logic [ENTRIES-1:0]                valid_q;
  logic [ENTRIES-1:0][     RowW-1:0] row_q;
  logic [ENTRIES-1:0][DIR_WAY_W-1:0] way_q;

  // Gather the marked ways of one row
  always_comb begin
    lookup_mask = '0;
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      if (valid_q[entry] && row_q[entry] == lookup_row) begin
        lookup_mask[way_q[entry]] = 1'b1;
      end
    end
  end

  // Clear the freed entries, then write the new one. A clear never meets a
  // write of the same entry, because an entry is written at least seven
  // cycles after it is claimed again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_q & ~clear_mask;
      if (write_valid) begin
        valid_q[write_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      row_q[write_entry] <= write_row;
      way_q[write_entry] <= write_way;
    end
  end

endmodule
