// Round-robin pick made a cycle ahead

module bnc_ht_pick #(
    parameter int N = 8,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [     N-1:0] request,
    input  logic              accept,
    input  logic              load_valid,
    input  logic [IndexW-1:0] load_index,
    output logic              valid,
    output logic [IndexW-1:0] index
);

  logic              pick_valid_q;
  logic [IndexW-1:0] pick_q;
  logic              refill;
  logic [     N-1:0] other_request;
  logic [     N-1:0] arb_request;
  logic [     N-1:0] arb_grant;
  logic [IndexW-1:0] arb_index;

  // Offer the held pick only while its entry still asks. The index comes
  // from a flop, so the entry's fields are read without a search in front.
  assign valid  = pick_valid_q && request[pick_q];
  assign index  = pick_q;
  assign refill = !valid || accept;

  // Leave the entry just taken to a later round while others ask, so
  // that a pick whose request then drops does not cost a cycle
  always_comb begin
    other_request = request;
    if (pick_valid_q) begin
      other_request[pick_q] = 1'b0;
    end
    arb_request = |other_request ? other_request : request;
  end

  bnc_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .accept     (refill && !load_valid && |arb_request),
      .grant      (arb_grant),
      .grant_index(arb_index)
  );

  // Pick the next entry, or the one the caller knows will ask
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
    end else if (refill) begin
      pick_valid_q <= load_valid || |arb_request;
      pick_q       <= load_valid ? load_index : arb_index;
    end
  end

  // The one-hot grant duplicates the index
  // verilator lint_off UNUSEDSIGNAL
  logic unused_grant;
  assign unused_grant = ^arb_grant;
  // verilator lint_on UNUSEDSIGNAL

endmodule
