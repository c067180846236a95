// Round-robin arbiter tester

module bnc_rr_arb_tester #(
    parameter int N = 4,
    parameter longint unsigned SEED = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done
);

  import bnc_common_tb_pkg::*;

  localparam int IndexW = (N > 1) ? $clog2(N) : 1;

  logic              rst_n;
  logic [     N-1:0] request;
  logic              accept;
  logic [     N-1:0] grant;
  logic [IndexW-1:0] grant_index;

  bnc_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (accept),
      .grant      (grant),
      .grant_index(grant_index)
  );

  bnc_random random;
  int        last_winner;
  int        expected;
  int        request_percent;
  int        wins            [N];
  string     label;

  // Pick the first requester after the last winner
  function automatic int model_grant(input logic [N-1:0] requests, input int last);
    for (int step = 1; step <= N; step++) begin
      if (requests[(last+step)%N]) return (last + step) % N;
    end
    return -1;
  endfunction

  initial begin
    label       = $sformatf("rr_arb N%0d", N);
    random      = new(SEED);
    done        = 1'b0;
    rst_n       = 1'b0;
    request     = '0;
    accept      = 1'b0;
    last_winner = N - 1;
    foreach (wins[requester]) wins[requester] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) request_percent = (cycle / 1000) % 2 == 0 ? 30 : 90;

      // Reset in mid-traffic now and then
      if (random.below(5000) == 0) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n       = 1'b1;
        last_winner = N - 1;
      end

      // Hold most waiting requests, redraw the others
      for (int requester = 0; requester < N; requester++) begin
        if (!request[requester] || (accept && requester == last_winner) || random.chance(10)) begin
          request[requester] = random.chance(request_percent);
        end
      end
      accept = 1'b0;
      #1;

      // Compare the grant with the model
      expected = model_grant(request, last_winner);
      if (expected < 0) begin
        if (grant != '0) fail($sformatf("%s: grant %b without request", label, grant));
      end else begin
        if (grant != N'(1) << expected)
          fail($sformatf(
               "%s: request %b last %0d grant %b, expected %0d",
               label,
               request,
               last_winner,
               grant,
               expected
               ));
        if (int'(grant_index) != expected)
          fail($sformatf("%s: grant_index %0d, expected %0d", label, grant_index, expected));
        accept = random.chance(70);
        if (accept) begin
          last_winner = expected;
          wins[expected]++;
        end
      end
    end

    // Check every requester won
    foreach (wins[requester]) begin
      if (wins[requester] == 0) fail($sformatf("%s: requester %0d never won", label, requester));
    end
    $display("%s: %0d cycles done", label, CYCLES);
    done = 1'b1;
  end

endmodule
