// Tracker line CAM

module bnc_rrt_cam
  import bnc_pkg::*;
#(
    parameter int unsigned ENTRIES = 144
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     search_valid,
    input  line_addr_t               search_line,
    input  logic       [ENTRIES-1:0] entry_valid,
    input  line_addr_t               entry_line  [ENTRIES],
    output logic       [ENTRIES-1:0] match_q
);

  logic [ENTRIES-1:0] match;

  // Compare every entry for equality
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      match[entry] = entry_valid[entry] && (entry_line[entry] == search_line);
    end
  end

  // Register the match vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_q <= '0;
    end else begin
      match_q <= search_valid ? match : '0;
    end
  end

endmodule
