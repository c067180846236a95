// Single-port RAM tester

module bnc_sp_ram_tester #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter longint unsigned SEED = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done
);

  import bnc_common_tb_pkg::*;

  localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  bnc_sp_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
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

  initial begin
    label         = $sformatf("sp_ram %0dx%0d", DEPTH, WIDTH);
    random        = new(SEED);
    done          = 1'b0;
    en            = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    read_pending  = 1'b0;
    checked_reads = 0;
    foreach (written[address]) written[address] = 1'b0;
    foreach (hot[slot]) hot[slot] = int'(random.below(DEPTH));
    hot[0] = 0;
    hot[1] = DEPTH - 1;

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

      // Drive the next access
      en = random.chance(80);
      we = random.chance(cycle < CYCLES / 4 ? 70 : 40);
      if (random.chance(50)) addr = AddrW'(hot[random.below(16)]);
      else addr = AddrW'(random.below(DEPTH));
      for (int chunk = 0; chunk < (WIDTH + 63) / 64; chunk++) begin
        wdata = (wdata << 64) | WIDTH'(random.next());
      end

      // Predict the access
      read_pending = 1'b0;
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en && written[addr]) begin
        read_pending = 1'b1;
        read_address = int'(addr);
      end
    end
    if (checked_reads < CYCLES / 10)
      fail($sformatf("%s: only %0d reads checked", label, checked_reads));
    $display("%s: %0d reads checked", label, checked_reads);
    done = 1'b1;
  end

endmodule
