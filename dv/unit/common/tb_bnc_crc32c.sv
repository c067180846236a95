// CRC-32C unit test

module tb_bnc_crc32c;

  import bnc_common_tb_pkg::*;

  logic [4:0] done;

  bnc_crc32c_tester #(
      .DATA_W(8),
      .SEED  (64'h0A0B_0C0D_0E0F_1011)
  ) u_d8 (
      .done(done[0])
  );
  bnc_crc32c_tester #(
      .DATA_W(72),
      .SEED  (64'h1111_3333_5555_7777)
  ) u_d72 (
      .done(done[1])
  );
  bnc_crc32c_tester #(
      .DATA_W(64),
      .SEED  (64'h9999_AAAA_BBBB_CCCC)
  ) u_d64 (
      .done(done[2])
  );
  bnc_crc32c_tester #(
      .DATA_W(256),
      .SEED  (64'h2468_ACE0_1357_9BDF)
  ) u_d256 (
      .done(done[3])
  );
  bnc_crc32c_tester #(
      .DATA_W(333),
      .SEED  (64'hCAFE_F00D_BEEF_0001)
  ) u_d333 (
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
    #1_000_000;
    fail("watchdog, testers did not finish");
  end

endmodule
