// Single-port RAM tester

module bnc_sp_ram_tester #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter longint unsigned SEED = 1,
    parameter int CYCLES = 20000,
    parameter bit REGISTER_CONTROL = 1'b0
) (
    input  logic clk,
    output logic done
);

  import bnc_common_tb_pkg::*;

  localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             rst_n;
  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  bnc_sp_ram #(
      .DEPTH           (DEPTH),
      .WIDTH           (WIDTH),
      .REGISTER_CONTROL(REGISTER_CONTROL)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic      [WIDTH-1:0] model         [DEPTH];
  bit                    written       [DEPTH];
  int                    hot           [   16];
  bnc_random             random;
  bit                    read_pending;
  int                    read_address;
  int                    checked_reads;
  string                 label;
  logic                  access_en;
  logic                  access_we;
  logic      [AddrW-1:0] access_addr;
  logic      [WIDTH-1:0] access_wdata;
  logic                  drawn_en;
  logic                  drawn_we;
  logic      [AddrW-1:0] drawn_addr;
  logic      [WIDTH-1:0] drawn_wdata;

  initial begin
    label = $sformatf("sp_ram %0dx%0d%s", DEPTH, WIDTH, REGISTER_CONTROL ? " registered" : "");
    random = new(SEED);
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    checked_reads = 0;
    drawn_en = 1'b0;
    drawn_we = 1'b0;
    drawn_addr = '0;
    drawn_wdata = '0;
    foreach (written[address]) written[address] = 1'b0;
    foreach (hot[slot]) hot[slot] = int'(random.below(DEPTH));
    hot[0] = 0;
    hot[1] = DEPTH - 1;

    // Hold the registered controls in reset for two cycles
    rst_n  = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the word read at the last edge
      if (read_pending) begin
        if (rdata != model[read_address])
          fail($sformatf(
               "%s: address %0d read %h, expected %h",
               label,
               read_address,
               rdata,
               model[read_address]
               ));
        checked_reads++;
      end

      // Draw the next access. With registered controls it is performed one
      // cycle later, when its write data is driven.
      if (REGISTER_CONTROL) begin
        access_en    = drawn_en;
        access_we    = drawn_we;
        access_addr  = drawn_addr;
        access_wdata = drawn_wdata;
      end
      drawn_en = random.chance(80);
      drawn_we = random.chance(cycle < CYCLES / 4 ? 70 : 40);
      if (random.chance(50)) drawn_addr = AddrW'(hot[random.below(16)]);
      else drawn_addr = AddrW'(random.below(DEPTH));
      for (int chunk = 0; chunk < (WIDTH + 63) / 64; chunk++) begin
        drawn_wdata = (drawn_wdata << 64) | WIDTH'(random.next());
      end
      if (!REGISTER_CONTROL) begin
        access_en    = drawn_en;
        access_we    = drawn_we;
        access_addr  = drawn_addr;
        access_wdata = drawn_wdata;
      end

      // Drive the controls and the write data
      en    = drawn_en;
      we    = drawn_we;
      addr  = drawn_addr;
      wdata = access_wdata;

      // Predict the access
      read_pending = 1'b0;
      if (access_en && access_we) begin
        model[access_addr]   = access_wdata;
        written[access_addr] = 1'b1;
      end else if (access_en && written[access_addr]) begin
        read_pending = 1'b1;
        read_address = int'(access_addr);
      end
    end
    if (checked_reads < CYCLES / 10)
      fail($sformatf("%s: only %0d reads checked", label, checked_reads));
    $display("%s: %0d reads checked", label, checked_reads);
    done = 1'b1;
  end

endmodule
