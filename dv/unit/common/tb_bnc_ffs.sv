// Find-first-set unit test

module tb_bnc_ffs;

  import bnc_common_tb_pkg::*;

  logic [4:0] done;

  bnc_ffs_tester #(
      .N(1),
      .SEED(64'h0000_1111_2222_3333)
  ) u_n1 (
      .done(done[0])
  );
  bnc_ffs_tester #(
      .N(5),
      .SEED(64'h1357_9BDF_0246_8ACE)
  ) u_n5 (
      .done(done[1])
  );
  bnc_ffs_tester #(
      .N(16),
      .SEED(64'h0F1E_2D3C_4B5A_6978)
  ) u_n16 (
      .done(done[2])
  );
  bnc_ffs_tester #(
      .N(37),
      .SEED(64'h8899_AABB_CCDD_EEFF)
  ) u_n37 (
      .done(done[3])
  );
  bnc_ffs_tester #(
      .N(128),
      .SEED(64'h1234_0000_5678_0001)
  ) u_n128 (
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
