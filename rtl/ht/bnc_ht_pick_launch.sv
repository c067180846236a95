// Round-robin pick for a launched output

module bnc_ht_pick_launch #(
    parameter int N = 8,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [     N-1:0] request,
    input  logic [     N-1:0] request_next,
    input  logic [     N-1:0] mark_next,
    input  logic              accept,
    input  logic              taken,
    input  logic              load_valid,
    input  logic [IndexW-1:0] load_index,
    output logic              valid,
    output logic              marked,
    output logic [IndexW-1:0] index
);

  logic              pick_valid_q;
  logic [IndexW-1:0] pick_q;
  logic [     N-1:0] pick_onehot_q;
  logic              valid_q;
  logic              pick_valid_d;
  logic              mark_q;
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
  logic [     N-1:0] next_onehot;
  logic              ask_d;
  logic              mark_d;

  // The valid leaves the unit, so whether the held entry still asks is kept
  // in a flop of its own instead of being read from the request vector.
  // The flop is loaded from request_next, of which request must be the
  // registered copy, so it equals the entry's request in every cycle and
  // drops in the same cycle as the request. The mark (a write flag) is
  // kept the same way. In a cycle in which the port takes the held entry,
  // request_next and mark_next may leave out the take for that entry alone,
  // so the pick lets that entry go and no load may name it then.
  assign valid  = valid_q;
  assign marked = mark_q;
  assign index  = pick_q;
  assign refill = !valid || accept;

  // Leave the entry just taken to a later round while others ask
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

  always_comb begin
    load_onehot = '0;
    load_onehot[load_index] = 1'b1;
  end

  // Choose the entry held next cycle
  always_comb begin
    next_onehot = pick_onehot_q;
    if (refill) begin
      if (load_valid) begin
        next_onehot = load_onehot;
      end else if (upper_found) begin
        next_onehot = upper_onehot;
      end else if (any_found) begin
        next_onehot = any_onehot;
      end
    end
  end

  // Read its next request and mark. The AND-OR of each candidate comes
  // before the choice, which keeps the accept near the flop.
  always_comb begin
    ask_d  = |(pick_onehot_q & request_next);
    mark_d = |(pick_onehot_q & mark_next);
    if (refill) begin
      if (load_valid) begin
        ask_d  = |(load_onehot & request_next);
        mark_d = |(load_onehot & mark_next);
      end else if (upper_found) begin
        ask_d  = |(upper_onehot & request_next);
        mark_d = |(upper_onehot & mark_next);
      end else if (any_found) begin
        ask_d  = |(any_onehot & request_next);
        mark_d = |(any_onehot & mark_next);
      end
    end
  end

  assign pick_valid_d = refill ? load_valid || any_found || (valid && !taken) : pick_valid_q;

  // Register the port valid apart from the pick's own flag, which has many
  // loads, so that the valid leaves from a flop of its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_q        <= '0;
      pick_onehot_q <= '0;
      valid_q       <= 1'b0;
      mark_q        <= 1'b0;
    end else begin
      pick_valid_q <= pick_valid_d;
      valid_q      <= pick_valid_d && ask_d;
      mark_q       <= mark_d;
      if (refill) begin
        pick_onehot_q <= next_onehot;
        if (load_valid) begin
          pick_q <= load_index;
        end else if (upper_found) begin
          pick_q <= upper_index;
        end else if (any_found) begin
          pick_q <= any_index;
        end
      end
    end
  end

  // Move priority past the entry taken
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
