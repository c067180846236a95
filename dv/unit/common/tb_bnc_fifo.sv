// FIFO unit test

module tb_bnc_fifo;

  import bnc_common_tb_pkg::*;

  logic       clk;
  logic [4:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bnc_fifo_tester #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (64'h1234_5678_9ABC_DEF1)
  ) u_depth1 (
      .clk (clk),
      .done(done[0])
  );
  bnc_fifo_tester #(
      .WIDTH(16),
      .DEPTH(2),
      .SEED (64'h0F0F_1357_2468_ACE1)
  ) u_depth2 (
      .clk (clk),
      .done(done[1])
  );
  bnc_fifo_tester #(
      .WIDTH(33),
      .DEPTH(3),
      .SEED (64'h5555_0000_AAAA_1111)
  ) u_depth3 (
      .clk (clk),
      .done(done[2])
  );
  bnc_fifo_tester #(
      .WIDTH(8),
      .DEPTH(5),
      .SEED (64'h0123_4567_89AB_CDEF)
  ) u_depth5 (
      .clk (clk),
      .done(done[3])
  );
  bnc_fifo_tester #(
      .WIDTH(64),
      .DEPTH(16),
      .SEED (64'hDEAD_BEEF_0BAD_F00D)
  ) u_depth16 (
      .clk (clk),
      .done(done[4])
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
