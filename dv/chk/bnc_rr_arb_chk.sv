// Round-robin arbiter checker

module bnc_rr_arb_chk #(
    parameter int N = 4,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [     N-1:0] request,
    input logic              accept,
    input logic [     N-1:0] grant,
    input logic [IndexW-1:0] grant_index
);

  localparam int WaitW = $clog2(N + 1);

  logic [N-1:0][WaitW-1:0] waited_q;

  // Grant is one-hot, requested and never withheld
  grant_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  grant_given_a :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0));
  grant_index_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) |-> grant[grant_index]);
  accept_granted_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (request != '0));

  // Count accepts that pass over each waiting requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int requester = 0; requester < N; requester++) begin
        if (!request[requester] || (accept && grant[requester])) begin
          waited_q[requester] <= '0;
        end else if (accept && waited_q[requester] != WaitW'(N)) begin
          waited_q[requester] <= waited_q[requester] + 1'b1;
        end
      end
    end
  end

  // A waiting requester wins within N-1 accepts of others
  for (genvar requester = 0; requester < N; requester++) begin : g_fair
    fairness_a :
    assert property (@(posedge clk) disable iff (!rst_n) waited_q[requester] < WaitW'(N));
  end

endmodule

bind bnc_rr_arb bnc_rr_arb_chk #(.N(N)) u_bnc_rr_arb_chk (.*);
