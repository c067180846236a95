// Launched pick proof wrapper

module bnc_ht_pick_formal #(
    parameter int N = 6,
    localparam int IndexW = $clog2(N)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [     N-1:0] request_next,
    input logic [     N-1:0] mark_next,
    input logic [     N-1:0] request_seen,
    input logic [     N-1:0] mark_seen,
    input logic              accept,
    input logic              taken,
    input logic              load_valid,
    input logic [IndexW-1:0] load_index
);

  logic [     N-1:0] request_q;
  logic [     N-1:0] mark_reg;
  logic              valid;
  logic              marked;
  logic [IndexW-1:0] index;

  // Register the requests as the entry table does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= '0;
      mark_reg  <= '0;
    end else begin
      request_q <= request_next;
      mark_reg  <= mark_next;
    end
  end

  bnc_ht_pick_launch #(
      .N(N)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request_q),
      .request_next(request_seen),
      .mark_next   (mark_seen),
      .accept      (accept),
      .taken       (taken),
      .load_valid  (load_valid),
      .load_index  (load_index),
      .valid       (valid),
      .marked      (marked),
      .index       (index)
  );

`ifdef FORMAL
  logic started;

  // Start in reset, with one reset only
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);
  always_comb if (started) assume (rst_n);

  // A loaded index names an entry, as the callers' loads do
  always_comb assume (int'(load_index) < N);

  // The pick sees the next requests, except that a take of the held entry
  // may be left out for that entry. Such a take is accepted, and no load
  // names the entry taken.
  always_comb begin
    if (taken) begin
      assume (valid && accept);
      if (load_valid) assume (load_index != index);
    end
    for (int entry = 0; entry < N; entry++) begin
      if (!(taken && entry == int'(index))) begin
        assume (request_seen[entry] == request_next[entry]);
        assume (mark_seen[entry] == mark_next[entry]);
      end
    end
  end

  // Offer the held entry exactly while it asks, and mark it exactly while
  // its mark is set, so nothing is offered after its request has dropped
  always_comb begin
    if (started && rst_n) begin
      assert (valid == (u_pick.pick_valid_q && request_q[index]));
      if (valid) assert (request_q[index]);
      if (u_pick.pick_valid_q) begin
        assert (int'(index) < N);
        assert (u_pick.pick_onehot_q == (N'(1) << index));
        assert (marked == mark_reg[index]);
      end
    end
  end

  // Reach a pick whose request drops while it is held, and a marked offer
  logic dropped;

  assign dropped = u_pick.pick_valid_q && !valid;

  always_comb begin
    if (started && rst_n) begin
      cover (dropped);
      cover (valid && marked && !accept);
      cover (taken && request_seen[index] && !request_next[index]);
    end
  end
`endif

endmodule
