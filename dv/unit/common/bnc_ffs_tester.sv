// Find-first-set tester

module bnc_ffs_tester #(
    parameter int N = 8,
    parameter longint unsigned SEED = 1,
    parameter int VECTORS = 20000
) (
    output logic done
);

  import bnc_common_tb_pkg::*;

  localparam int IndexW = (N > 1) ? $clog2(N) : 1;

  logic [     N-1:0] request;
  logic              found;
  logic [     N-1:0] onehot;
  logic [IndexW-1:0] index;

  bnc_ffs #(
      .N(N)
  ) u_dut (
      .request(request),
      .found  (found),
      .onehot (onehot),
      .index  (index)
  );

  bnc_random random;
  int        expected;
  int        density;

  initial begin
    random = new(SEED);
    done   = 1'b0;
    for (int vector = 0; vector < VECTORS; vector++) begin
      // Draw sparse and dense vectors
      density = int'(random.below(101));
      for (int position = 0; position < N; position++) begin
        request[position] = random.chance(density);
      end
      if (vector < N) request = N'(1) << vector;
      #1;

      // Scan for the lowest set bit
      expected = -1;
      for (int position = N - 1; position >= 0; position--) begin
        if (request[position]) expected = position;
      end
      if (found != (expected >= 0))
        fail($sformatf("ffs N%0d: request %b found %0b", N, request, found));
      if (expected >= 0 && (onehot != N'(1) << expected || int'(index) != expected))
        fail($sformatf(
             "ffs N%0d: request %b onehot %b index %0d, expected %0d",
             N,
             request,
             onehot,
             index,
             expected
             ));
      if (expected < 0 && onehot != '0)
        fail($sformatf("ffs N%0d: onehot %b without request", N, onehot));
    end
    $display("ffs N%0d: %0d vectors done", N, VECTORS);
    done = 1'b1;
  end

endmodule
