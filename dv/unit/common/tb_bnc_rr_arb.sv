// Round-robin arbiter unit test

module tb_bnc_rr_arb;

  import bnc_common_tb_pkg::*;

  logic       clk;
  logic [3:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bnc_rr_arb_tester #(
      .N(1),
      .SEED(64'h1111_2222_3333_4445)
  ) u_n1 (
      .clk (clk),
      .done(done[0])
  );
  bnc_rr_arb_tester #(
      .N(3),
      .SEED(64'h0123_4567_89AB_CDEF)
  ) u_n3 (
      .clk (clk),
      .done(done[1])
  );
  bnc_rr_arb_tester #(
      .N(8),
      .SEED(64'h7777_1234_0000_9999)
  ) u_n8 (
      .clk (clk),
      .done(done[2])
  );
  bnc_rr_arb_tester #(
      .N(19),
      .SEED(64'hABCD_EF01_2345_6789)
  ) u_n19 (
      .clk (clk),
      .done(done[3])
  );

  // Finish when every tester is done
  initial begin
    $display("%s: start", test_name());
    wait (&done);
    pass();
    $finish;
  end

  // End a run that stops making progress
  initial begin
    #10_000_000;
    fail("watchdog, testers did not finish in 1,000,000 cycles");
  end

endmodule
