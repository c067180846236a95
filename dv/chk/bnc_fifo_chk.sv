// FIFO checker

module bnc_fifo_chk #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ WIDTH-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ WIDTH-1:0] out_data,
    input logic [CountW-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Handshake signals are known
  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, out_valid, in_ready, out_ready}
  ));

  // No push when full, no pop when empty
  push_not_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < CountW'(DEPTH));
  pop_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0);
  if ((1 << CountW) - 1 > DEPTH) begin : g_count_bound
    count_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(DEPTH));
  end

  // Ready follows the count one cycle after reset
  ready_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> in_ready == (count != CountW'(DEPTH)));
  empty_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  // Count moves by the handshakes only
  count_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + CountW'($past(
      push
  )) - CountW'($past(
      pop
  )));

  // Output holds until taken
  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Queue model for order, loss and duplication
  logic [WIDTH-1:0] model_q[DEPTH+1];
  int unsigned model_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_q <= 0;
    end else begin
      automatic int unsigned level = model_count_q;

      // Take the head, then add the pushed item behind the rest
      if (pop && level != 0) begin
        for (int i = 0; i < DEPTH; i++) model_q[i] <= model_q[i+1];
        level--;
      end
      if (push && level <= DEPTH) model_q[level] <= in_data;
      if (push) level++;
      model_count_q <= level;
    end
  end

  model_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(model_count_q));
  held_shown_a :
  assert property (@(posedge clk) disable iff (!rst_n) model_count_q != 0 |-> out_valid);
  pop_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_data == model_q[0]);

endmodule

bind bnc_fifo bnc_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bnc_fifo_chk (.*);
