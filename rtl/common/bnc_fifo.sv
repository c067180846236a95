// Synchronous FIFO

module bnc_fifo #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ WIDTH-1:0] in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ WIDTH-1:0] out_data,
    output logic [CountW-1:0] count
);

  // The head entry sits in the output register and the rest wait in a
  // body array, so out_data comes straight from a flop.
  localparam int BodyDepth = DEPTH - 1;
  localparam int PointerW = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;
  localparam int BodyCountW = (BodyDepth > 0) ? $clog2(BodyDepth + 1) : 1;

  logic                  push;
  logic                  pop;
  logic [    CountW-1:0] count_q;
  logic                  ready_q;
  logic                  head_valid_q;
  logic [     WIDTH-1:0] head_data_q;
  logic [BodyCountW-1:0] body_count;
  logic                  body_empty;
  logic                  head_load;
  logic                  body_push;
  logic                  body_pop;

  assign push       = in_valid && ready_q;
  assign pop        = head_valid_q && out_ready;
  assign in_ready   = ready_q;
  assign out_valid  = head_valid_q;
  assign out_data   = head_data_q;
  assign count      = count_q;
  assign body_count = BodyCountW'(count_q - CountW'(head_valid_q));
  assign body_empty = (body_count == '0);

  // Route the incoming entry
  always_comb begin
    head_load = 1'b0;
    body_push = 1'b0;
    body_pop  = 1'b0;
    if (!head_valid_q || pop) begin
      if (!body_empty) begin
        head_load = 1'b1;
        body_pop  = 1'b1;
        body_push = push;
      end else begin
        head_load = push;
      end
    end else begin
      body_push = push;
    end
  end

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q      <= '0;
      ready_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      count_q      <= count_q + CountW'(push) - CountW'(pop);
      ready_q      <= (count_q + CountW'(push) - CountW'(pop)) != CountW'(DEPTH);
      head_valid_q <= head_load || (head_valid_q && !pop);
    end
  end

  if (BodyDepth == 0) begin : g_no_body
    always_ff @(posedge clk) begin
      if (head_load) begin
        head_data_q <= in_data;
      end
    end
  end else begin : g_body
    logic [BodyDepth-1:0][WIDTH-1:0] body_q;
    logic [ PointerW-1:0]            write_pointer_q;
    logic [ PointerW-1:0]            read_pointer_q;

    // Store behind the head
    always_ff @(posedge clk) begin
      if (body_push) begin
        body_q[write_pointer_q] <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
      end else begin
        if (body_push) begin
          write_pointer_q <= (write_pointer_q == PointerW'(BodyDepth - 1)) ? '0 : write_pointer_q + 1'b1;
        end
        if (body_pop) begin
          read_pointer_q <= (read_pointer_q == PointerW'(BodyDepth - 1)) ? '0 : read_pointer_q + 1'b1;
        end
      end
    end

    // Refill the head
    always_ff @(posedge clk) begin
      if (head_load) begin
        head_data_q <= body_pop ? body_q[read_pointer_q] : in_data;
      end
    end
  end

endmodule
