// Uncached source cover points

module bnc_ucm_cover_chk
  import bnc_pkg::*;
  import bnc_ucm_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Find two sent operations to different nodes
  logic two_destinations;

  always_comb begin
    two_destinations = 1'b0;
    for (int first = 0; first < int'(UCM_SOURCE_ENTRIES); first++) begin
      for (int second = first + 1; second < int'(UCM_SOURCE_ENTRIES); second++) begin
        if (bnc_ucm_src.valid_q[first] && bnc_ucm_src.sent_q[first] &&
            bnc_ucm_src.valid_q[second] && bnc_ucm_src.sent_q[second] &&
            (bnc_ucm_src.entry_q[first].dest != bnc_ucm_src.entry_q[second].dest)) begin
          two_destinations = 1'b1;
        end
      end
    end
  end

  cp_uc_two_destinations :
  cover property (@(posedge clk) disable iff (!rst_n) two_destinations);

endmodule

bind bnc_ucm_src bnc_ucm_cover_chk u_bnc_ucm_cover_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
