// Directory port checker

module bnc_dir_port_chk
  import bnc_pkg::*;
#(
    parameter int unsigned STATE_W = 2,
    parameter bit MARK_FULL = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sweep_done,
    input logic                     req_valid,
    input logic                     req_ready,
    input dir_op_e                  req_op,
    input line_addr_t               req_line,
    input logic       [STATE_W-1:0] req_state,
    input logic       [  TXN_W-1:0] req_id,
    input logic                     rsp_valid,
    input logic       [  TXN_W-1:0] rsp_id,
    input logic                     rsp_hit,
    input logic                     rsp_unknown,
    input logic                     rsp_victim_valid,
    input logic                     rsp_full
);

  localparam int unsigned Depth = 16;

  logic    [TXN_W-1:0] id_q      [Depth];
  dir_op_e             op_q      [Depth];
  logic    [      3:0] head_q;
  logic    [      3:0] tail_q;
  logic    [      4:0] count_q;
  logic                accept;
  dir_op_e             oldest_op;
  logic    [TXN_W-1:0] oldest_id;

  assign accept    = req_valid && req_ready;
  assign oldest_op = op_q[head_q];
  assign oldest_id = id_q[head_q];

  // Track accepted requests in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (accept) begin
        id_q[tail_q] <= req_id;
        op_q[tail_q] <= req_op;
        tail_q       <= tail_q + 1'b1;
      end
      if (rsp_valid) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + 5'(accept) - 5'(rsp_valid);
    end
  end

  // No transfer in reset or before the sweep is done
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !req_ready);
  ready_after_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> sweep_done);
  sweep_stays_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> sweep_done);

  // Handshake
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, req_ready, rsp_valid}
  ));
  request_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_op, req_line, req_state, req_id}
  ));

  // Responses in request order, one per request
  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> count_q != '0);
  response_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_id == oldest_id);
  outstanding_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q < 5'(Depth));

  // Response fields fit the operation
  victim_on_allocate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_victim_valid |-> oldest_op inside {DIR_ALLOCATE, DIR_APPLY} && !rsp_hit &&
      !rsp_full);
  full_on_allocate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_full |-> oldest_op inside {DIR_ALLOCATE, DIR_APPLY} ||
      (MARK_FULL && oldest_op == DIR_MARK));
  unknown_on_miss_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_hit |-> !rsp_unknown);

endmodule
