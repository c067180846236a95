// FIFO proof wrapper

module bnc_fifo_formal #(
    parameter  int WIDTH  = 4,
    parameter  int DEPTH  = 3,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic              in_ready;
  logic              out_valid;
  logic [ WIDTH-1:0] out_data;
  logic [CountW-1:0] count;

  bnc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

`ifdef FORMAL
  logic              push;
  logic              pop;
  logic              started;
  logic              after_reset;
  logic [CountW-1:0] past_count;
  logic              past_push;
  logic              past_pop;
  logic              watching;
  logic              watched_out;
  logic [ WIDTH-1:0] watched_data;
  logic [CountW-1:0] ahead;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Start in reset
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Remember the last cycle
  always_ff @(posedge clk) begin
    after_reset <= started && rst_n;
    past_count  <= count;
    past_push   <= push;
    past_pop    <= pop;
  end

  // Follow one pushed item chosen by the solver
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching    <= 1'b0;
      watched_out <= 1'b0;
    end else if (!watching && !watched_out && push && pick) begin
      watching     <= 1'b1;
      watched_data <= in_data;
      ahead        <= count - CountW'(pop);
    end else if (watching && pop) begin
      if (ahead == '0) begin
        watching    <= 1'b0;
        watched_out <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Check the handshakes and the count
  always_comb begin
    if (started && rst_n) begin
      assert (count <= CountW'(DEPTH));
      assert (out_valid == (count != '0));

      // Ready may stay low in the first cycle after reset
      if (after_reset) begin
        assert (in_ready == (count != CountW'(DEPTH)));
        assert (count == past_count + CountW'(past_push) - CountW'(past_pop));
      end
    end
  end

  // Check order, loss and duplication on the watched item
  always_comb begin
    if (started && rst_n && watching) begin
      assert (ahead < count);
      if (ahead == '0) assert (!out_valid || out_data == watched_data);
    end
  end

  // Reach a full FIFO and the watched item leaving
  always_comb begin
    if (started && rst_n) begin
      cover (count == CountW'(DEPTH) && watching && ahead == CountW'(DEPTH - 1));
      cover (watched_out);
    end
  end
`endif

endmodule
