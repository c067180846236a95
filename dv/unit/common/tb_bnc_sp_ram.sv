// Single-port RAM unit test

module tb_bnc_sp_ram;

  import bnc_common_tb_pkg::*;

  logic       clk;
  logic [8:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Flop arrays, and macro tiles of every shape when SYNTHESIS is defined
  bnc_sp_ram_tester #(
      .DEPTH(64),
      .WIDTH(64),
      .SEED (64'h0102_0304_0506_0708)
  ) u_64x64 (
      .clk (clk),
      .done(done[0])
  );
  bnc_sp_ram_tester #(
      .DEPTH(2048),
      .WIDTH(60),
      .SEED (64'h1111_2222_3333_4444)
  ) u_2048x60 (
      .clk (clk),
      .done(done[1])
  );
  bnc_sp_ram_tester #(
      .DEPTH(8192),
      .WIDTH(120),
      .SEED (64'hFEDC_BA98_7654_3210)
  ) u_8192x120 (
      .clk (clk),
      .done(done[2])
  );
  bnc_sp_ram_tester #(
      .DEPTH(512),
      .WIDTH(960),
      .SEED (64'h5A5A_A5A5_5A5A_A5A5)
  ) u_512x960 (
      .clk (clk),
      .done(done[3])
  );
  bnc_sp_ram_tester #(
      .DEPTH(300),
      .WIDTH(40),
      .SEED (64'h0BAD_CAFE_1234_5678)
  ) u_300x40 (
      .clk (clk),
      .done(done[4])
  );
  bnc_sp_ram_tester #(
      .DEPTH(64),
      .WIDTH(512),
      .SEED (64'h1357_2468_1357_2468)
  ) u_64x512 (
      .clk (clk),
      .done(done[5])
  );
  bnc_sp_ram_tester #(
      .DEPTH(128),
      .WIDTH(200),
      .SEED (64'h0000_0000_DEAD_BEEF)
  ) u_128x200 (
      .clk (clk),
      .done(done[6])
  );

  // Controls registered inside the wrapper, as the directory banks use it
  bnc_sp_ram_tester #(
      .DEPTH           (2048),
      .WIDTH           (896),
      .SEED            (64'h2468_ACE0_1357_9BDF),
      .REGISTER_CONTROL(1'b1)
  ) u_2048x896_registered (
      .clk (clk),
      .done(done[7])
  );
  bnc_sp_ram_tester #(
      .DEPTH           (512),
      .WIDTH           (960),
      .SEED            (64'h0F1E_2D3C_4B5A_6978),
      .REGISTER_CONTROL(1'b1)
  ) u_512x960_registered (
      .clk (clk),
      .done(done[8])
  );

  // Finish when every tester is done
  initial begin
`ifdef SYNTHESIS
    $display("%s: start, macro tiles", test_name());
`else
    $display("%s: start, behavioral arrays", test_name());
`endif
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
