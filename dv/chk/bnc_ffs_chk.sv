// Find-first-set checker

module bnc_ffs_chk #(
    parameter int N = 8,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input logic [     N-1:0] request,
    input logic              found,
    input logic [     N-1:0] onehot,
    input logic [IndexW-1:0] index
);

  // Check the lowest request wins
  always_comb begin
    if (!$isunknown(request)) begin
      onehot_a : assert final ($onehot0(onehot));
      found_a : assert final (found == (request != '0));
      subset_a : assert final ((onehot & ~request) == '0);
      lowest_a : assert final ((request & (onehot - 1'b1)) == '0);
      index_a : assert final (!found || onehot[index]);
    end
  end

endmodule

bind bnc_ffs bnc_ffs_chk #(.N(N)) u_bnc_ffs_chk (.*);
