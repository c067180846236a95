// Find first set

module bnc_ffs #(
    parameter int N = 8,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic [     N-1:0] request,
    output logic              found,
    output logic [     N-1:0] onehot,
    output logic [IndexW-1:0] index
);

  localparam int Levels = (N > 1) ? $clog2(N) : 0;

  logic [Levels:0][N-1:0] below;

  // Build prefix OR of lower bits as a log-depth tree
  if (N > 1) begin : g_shift
    assign below[0] = {request[N-2:0], 1'b0};
  end else begin : g_single
    assign below[0] = '0;
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    for (genvar bit_index = 0; bit_index < N; bit_index++) begin : g_bit
      if (bit_index >= (1 << level)) begin : g_merge
        assign below[level+1][bit_index] = below[level][bit_index] | below[level][bit_index-(1<<level)];
      end else begin : g_pass
        assign below[level+1][bit_index] = below[level][bit_index];
      end
    end
  end

  // Keep the lowest request
  assign onehot = request & ~below[Levels];
  assign found  = |request;

  // Encode the index
  always_comb begin
    index = '0;
    for (int unsigned position = 0; position < N; position++) begin
      index = index | ({IndexW{onehot[position]}} & IndexW'(position));
    end
  end

endmodule
