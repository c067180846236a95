// Home tracker line CAM

module bnc_ht_cam
  import bnc_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     search_valid,
    input  line_addr_t               search_line,
    input  logic       [ENTRIES-1:0] entry_valid,
    input  logic                     write_valid,
    input  logic       [ IndexW-1:0] write_index,
    input  line_addr_t               write_line,
    output logic       [ENTRIES-1:0] match,
    output line_addr_t [ENTRIES-1:0] lines
);

  // The 40-bit compare is split in two halves, each registered, and the
  // halves are joined in the next stage.
  localparam int unsigned LowW = LINE_ADDR_W / 2;
  localparam int unsigned HighW = LINE_ADDR_W - LowW;

  line_addr_t [ENTRIES-1:0] line_q;
  logic       [ENTRIES-1:0] match_low_q;
  logic       [ENTRIES-1:0] match_high_q;

  // Store the line of a claimed entry
  always_ff @(posedge clk) begin
    if (write_valid) begin
      line_q[write_index] <= write_line;
    end
  end

  // Compare both halves against every live entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_low_q  <= '0;
      match_high_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        match_low_q[entry] <= search_valid && entry_valid[entry] &&
            line_q[entry][LowW-1:0] == search_line[LowW-1:0];
        match_high_q[entry] <= search_valid && entry_valid[entry] &&
            line_q[entry][LINE_ADDR_W-1:LowW] == search_line[LINE_ADDR_W-1:LowW];
      end
    end
  end

  assign match = match_low_q & match_high_q;
  assign lines = line_q;

  // Width of the high half is implied by the line width
  if (HighW + LowW != LINE_ADDR_W) begin : g_width_error
    $error("bnc_ht_cam: split does not cover the line");
  end

endmodule
