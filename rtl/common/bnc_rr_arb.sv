// Round-robin arbiter

module bnc_rr_arb #(
    parameter int N = 4,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [     N-1:0] request,
    input  logic              accept,
    output logic [     N-1:0] grant,
    output logic [IndexW-1:0] grant_index
);

  logic [     N-1:0] mask_q;
  logic [     N-1:0] masked_request;
  logic              masked_found;
  logic [     N-1:0] masked_onehot;
  logic [IndexW-1:0] masked_index;
  logic              any_found;
  logic [     N-1:0] any_onehot;
  logic [IndexW-1:0] any_index;

  // Search above the last winner first
  assign masked_request = request & mask_q;

  bnc_ffs #(
      .N(N)
  ) u_masked_ffs (
      .request(masked_request),
      .found  (masked_found),
      .onehot (masked_onehot),
      .index  (masked_index)
  );

  bnc_ffs #(
      .N(N)
  ) u_any_ffs (
      .request(request),
      .found  (any_found),
      .onehot (any_onehot),
      .index  (any_index)
  );

  assign grant       = masked_found ? masked_onehot : any_onehot;
  assign grant_index = masked_found ? masked_index : any_index;

  // Move priority past the accepted winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (accept && any_found) begin
      for (int position = 0; position < N; position++) begin
        mask_q[position] <= (IndexW'(position) > grant_index);
      end
    end
  end

endmodule
