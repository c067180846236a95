// Queue with several pushes per cycle

module bnc_sla_mq #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 8,
    parameter  int PUSHES = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [PUSHES-1:0]            push,
    input  logic [PUSHES-1:0][WIDTH-1:0] push_data,
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic [ WIDTH-1:0]            out_data,
    output logic [CountW-1:0]            count
);

  // DEPTH must be a power of two so that the pointers wrap by truncation
  localparam int PointerW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] store_q;
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [CountW-1:0] count_q;
  logic [PUSHES-1:0][PointerW-1:0] place;
  logic [CountW-1:0] push_count;
  logic pop;

  assign out_valid = (count_q != '0);
  assign out_data  = store_q[read_pointer_q];
  assign count     = count_q;
  assign pop       = out_valid && out_ready;

  // Pack the pushes behind the tail in port order
  always_comb begin
    push_count = '0;
    for (int port = 0; port < PUSHES; port++) begin
      place[port] = write_pointer_q + PointerW'(push_count);
      push_count  = push_count + CountW'(push[port]);
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PUSHES; port++) begin
      if (push[port]) begin
        store_q[place[port]] <= push_data[port];
      end
    end
  end

  // Move the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + PointerW'(push_count);
      read_pointer_q  <= read_pointer_q + PointerW'(pop);
      count_q         <= count_q + push_count - CountW'(pop);
    end
  end

endmodule
