// FIFO tester

module bnc_fifo_tester #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter longint unsigned SEED = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done
);

  import bnc_common_tb_pkg::*;

  localparam int CountW = $clog2(DEPTH + 1);

  logic              rst_n;
  logic              in_valid;
  logic              in_ready;
  logic [ WIDTH-1:0] in_data;
  logic              out_valid;
  logic              out_ready;
  logic [ WIDTH-1:0] out_data;
  logic [CountW-1:0] count;

  bnc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic      [WIDTH-1:0] model         [$];
  bnc_random             random;
  int                    push_percent;
  int                    pop_percent;
  int                    idle_cycles;
  int                    stream_pushes;
  bit                    after_reset;
  string                 label;

  initial begin
    label       = $sformatf("fifo W%0d D%0d", WIDTH, DEPTH);
    random      = new(SEED);
    done        = 1'b0;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    out_ready   = 1'b0;
    in_data     = '0;
    idle_cycles = 0;
    after_reset = 1'b1;

    // Hold reset from a random state
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Pick a traffic phase
      if (cycle % 500 == 0) begin
        case ((cycle / 500) % 5)
          0: begin
            push_percent = 90;
            pop_percent  = 90;
          end
          1: begin
            push_percent = 90;
            pop_percent  = 15;
          end
          2: begin
            push_percent = 15;
            pop_percent  = 90;
          end
          3: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
        stream_pushes = 0;
      end

      // Compare state with the model
      if (!rst_n) begin
        if (in_ready || out_valid) fail($sformatf("%s: port active in reset", label));
      end else begin
        if (count != CountW'(model.size()))
          fail($sformatf("%s: count %0d, model %0d", label, count, model.size()));
        if (out_valid != (model.size() != 0))
          fail($sformatf("%s: out_valid %0b wrong", label, out_valid));
        if (!after_reset && in_ready != (model.size() != DEPTH))
          fail($sformatf("%s: in_ready %0b with %0d entries", label, in_ready, model.size()));
      end

      // Reset in mid-traffic now and then
      if (rst_n && random.below(4000) == 0) begin
        rst_n = 1'b0;
        model.delete();
        after_reset = 1'b1;
        continue;
      end
      if (!rst_n) begin
        rst_n = 1'b1;
        continue;
      end

      // Drive new inputs
      in_valid  = random.chance(push_percent);
      in_data   = WIDTH'(random.next());
      out_ready = random.chance(pop_percent);

      // Apply the handshakes of the next edge to the model
      if (out_valid && out_ready) begin
        if (out_data != model[0])
          fail($sformatf("%s: popped %h, expected %h", label, out_data, model[0]));
        void'(model.pop_front());
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        stream_pushes++;
      end
      after_reset = 1'b0;

      // Check full rate in the streaming phase
      if (DEPTH >= 2 && (cycle % 500) == 499 && push_percent == 100 && stream_pushes < 495)
        fail($sformatf("%s: only %0d pushes in a streaming phase", label, stream_pushes));

      // Stop a stalled run
      if (idle_cycles > 2000) fail($sformatf("%s: watchdog, no pop for 2000 cycles", label));
    end
    $display("%s: %0d cycles done", label, CYCLES);
    done = 1'b1;
  end

endmodule
