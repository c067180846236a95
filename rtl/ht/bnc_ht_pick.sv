// Round-robin pick that holds its choice until taken

module bnc_ht_pick #(
    parameter int N = 8,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [     N-1:0] request,
    input  logic              accept,
    output logic              valid,
    output logic [IndexW-1:0] index
);

  logic              hold_q;
  logic [IndexW-1:0] hold_index_q;
  logic [     N-1:0] arb_request;
  logic [     N-1:0] arb_grant;
  logic [IndexW-1:0] arb_index;

  // Offer only the held request while an offer waits and is still wanted
  always_comb begin
    arb_request = request;
    if (hold_q && request[hold_index_q]) begin
      arb_request = '0;
      arb_request[hold_index_q] = 1'b1;
    end
  end

  bnc_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .accept     (valid && accept),
      .grant      (arb_grant),
      .grant_index(arb_index)
  );

  assign valid = |arb_request;
  assign index = arb_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q       <= 1'b0;
      hold_index_q <= '0;
    end else begin
      hold_q       <= valid && !accept;
      hold_index_q <= arb_index;
    end
  end

  // The one-hot grant duplicates the index
  // verilator lint_off UNUSEDSIGNAL
  logic unused_grant;
  assign unused_grant = ^arb_grant;
  // verilator lint_on UNUSEDSIGNAL

endmodule
