// SECDED encoder and decoder unit test

module tb_bnc_secded;

  import bnc_common_tb_pkg::*;

  logic [6:0] done;

  bnc_secded_tester #(
      .DATA_W(8),
      .SEED  (64'h0102_0304_0506_0708)
  ) u_d8 (
      .done(done[0])
  );
  bnc_secded_tester #(
      .DATA_W(26),
      .SEED  (64'h1111_2222_3333_4444)
  ) u_d26 (
      .done(done[1])
  );
  bnc_secded_tester #(
      .DATA_W(49),
      .SEED  (64'h0BAD_CAFE_1234_5678)
  ) u_d49 (
      .done(done[2])
  );
  bnc_secded_tester #(
      .DATA_W(53),
      .SEED  (64'hFEDC_BA98_7654_3210)
  ) u_d53 (
      .done(done[3])
  );
  bnc_secded_tester #(
      .DATA_W(57),
      .SEED  (64'h1357_2468_1357_2468)
  ) u_d57 (
      .done(done[4])
  );
  bnc_secded_tester #(
      .DATA_W(58),
      .SEED  (64'h5A5A_A5A5_5A5A_A5A5)
  ) u_d58 (
      .done(done[5])
  );
  bnc_secded_tester #(
      .DATA_W(64),
      .SEED  (64'h0000_0000_DEAD_BEEF)
  ) u_d64 (
      .done(done[6])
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
    #1_000_000;
    fail("watchdog, testers did not finish");
  end

endmodule
