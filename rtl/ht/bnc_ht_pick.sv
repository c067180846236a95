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
  logic [     N-1:0] pick_onehot_q;
  logic [     N-1:0] load_onehot;
  logic [     N-1:0] mask_q;
  logic              refill;
  logic [     N-1:0] other_request;
  logic              upper_found;
  logic [IndexW-1:0] upper_index;
  logic              any_found;
  logic [IndexW-1:0] any_index;

  logic [     N-1:0] upper_onehot;
  logic [     N-1:0] any_onehot;

  // Offer the held pick only while its entry still asks. The index comes
  // from a flop, so the entry's fields are read without a search in front.
  // The valid is an AND-OR with a one-hot copy of the pick, which is
  // shallower than a mux on the index, because it often leaves the unit.
  assign valid  = pick_valid_q && |(pick_onehot_q & request);
  assign index  = pick_q;
  assign refill = !valid || accept;

  // Leave the entry just taken to a later round while others ask, so
  // that a pick whose request then drops does not cost a cycle
  always_comb begin
    other_request = request;
    if (pick_valid_q) begin
      other_request[pick_q] = 1'b0;
    end
  end

  // Search above the last entry taken first
  bnc_ffs #(
      .N(N)
  ) u_upper (
      .request(other_request & mask_q),
      .found  (upper_found),
      .onehot (upper_onehot),
      .index  (upper_index)
  );

  bnc_ffs #(
      .N(N)
  ) u_any (
      .request(other_request),
      .found  (any_found),
      .onehot (any_onehot),
      .index  (any_index)
  );

  // Pick the next entry, the held one when no other asks, or the one the
  // caller knows will ask
  always_comb begin
    load_onehot = '0;
    load_onehot[load_index] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_q        <= '0;
      pick_onehot_q <= '0;
    end else if (refill) begin
      pick_valid_q <= load_valid || any_found || valid;
      if (load_valid) begin
        pick_q        <= load_index;
        pick_onehot_q <= load_onehot;
      end else if (upper_found) begin
        pick_q        <= upper_index;
        pick_onehot_q <= upper_onehot;
      end else if (any_found) begin
        pick_q        <= any_index;
        pick_onehot_q <= any_onehot;
      end
    end
  end

  // Move priority past the entry taken. The pointer follows the held pick
  // rather than the search, to keep the search off the pointer's path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (valid && accept) begin
      for (int position = 0; position < N; position++) begin
        mask_q[position] <= (IndexW'(position) > pick_q);
      end
    end
  end

endmodule
