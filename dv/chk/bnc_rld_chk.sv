// Remote-line directory checker

module bnc_rld_chk
  import bnc_pkg::*;
#(
    parameter int unsigned SETS  = 8192,
    parameter int unsigned BANKS = 4,
    parameter int unsigned SLOTS = 12,
    localparam int unsigned SlotW = $clog2(SLOTS),
    localparam int unsigned SetW  = $clog2(SETS)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              sweep_done,
    input logic                              injected,
    input logic       [1:0]                  req_valid,
    input logic       [1:0]                  req_ready,
    input dir_op_e    [1:0]                  req_op,
    input line_addr_t [1:0]                  req_line,
    input logic       [1:0][RLD_STATE_W-1:0] req_state,
    input logic       [1:0][      TXN_W-1:0] req_id,
    input logic       [1:0]                  rsp_valid,
    input logic       [1:0][      TXN_W-1:0] rsp_id,
    input logic       [1:0]                  rsp_hit,
    input logic       [1:0]                  rsp_unknown,
    input logic       [1:0]                  rsp_victim_valid,
    input logic       [1:0]                  rsp_full,
    input logic       [SlotW-1:0]            issue_slot,
    input logic       [BANKS-1:0]            bank_rsp_valid,
    input logic       [BANKS-1:0][TXN_W-1:0] bank_rsp_id
);

  // Check the RRT port and the ISE port alike
  for (genvar port = 0; port < 2; port++) begin : g_port
    bnc_dir_port_chk #(
        .STATE_W  (RLD_STATE_W),
        .MARK_FULL(1'b0)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .sweep_done      (sweep_done),
        .req_valid       (req_valid[port]),
        .req_ready       (req_ready[port]),
        .req_op          (req_op[port]),
        .req_line        (req_line[port]),
        .req_state       (req_state[port]),
        .req_id          (req_id[port]),
        .rsp_valid       (rsp_valid[port]),
        .rsp_id          (rsp_id[port]),
        .rsp_hit         (rsp_hit[port]),
        .rsp_unknown     (rsp_unknown[port]),
        .rsp_victim_valid(rsp_victim_valid[port]),
        .rsp_full        (rsp_full[port])
    );
  end

  // An access of either client takes effect in its bank only after every
  // access of the other client to its line that was accepted before it. Of
  // two accesses accepted in the same cycle the ISE's counts as the older.
  // The RRT's accesses are followed by the reorder slot that their bank
  // answer carries, the ISE's in order until their answer.
  //
  // The ISE's answer must also wait until the RRT has been given the answer
  // of every older RRT access to its set, not only until its bank answered,
  // so that a victim taken from the set is known to the RRT before the ISE
  // can probe for it.
  localparam int unsigned IseDepth = 16;

  logic       [       63:0]               stamp_q;
  logic       [  SLOTS-1:0]               rrt_open_q;
  logic       [  SLOTS-1:0]               rrt_unsent_q;
  logic       [  SlotW-1:0]               rrt_head_q;
  line_addr_t [  SLOTS-1:0]               rrt_line_q;
  logic       [  SLOTS-1:0][        64:0] rrt_age_q;
  logic       [IseDepth-1:0]              ise_open_q;
  line_addr_t [IseDepth-1:0]              ise_line_q;
  logic       [IseDepth-1:0][       64:0] ise_age_q;
  logic       [        3:0]               ise_head_q;
  logic       [        3:0]               ise_tail_q;
  logic                                   rrt_accept;
  logic                                   ise_accept;
  logic                                   rrt_overtook;
  logic                                   ise_overtook;
  logic                                   ise_overflow;

  assign rrt_accept = req_valid[0] && req_ready[0];
  assign ise_accept = req_valid[1] && req_ready[1];

  // Find a bank answer that overtook an older access of the other client
  always_comb begin
    rrt_overtook = 1'b0;
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      for (int entry = 0; entry < int'(IseDepth); entry++) begin
        if (bank_rsp_valid[bank] && ise_open_q[entry] &&
            ise_line_q[entry] == rrt_line_q[bank_rsp_id[bank][SlotW-1:0]] &&
            ise_age_q[entry] < rrt_age_q[bank_rsp_id[bank][SlotW-1:0]]) begin
          rrt_overtook = 1'b1;
        end
      end
    end
    ise_overtook = 1'b0;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      if (rsp_valid[1] && rrt_unsent_q[slot] &&
          rrt_line_q[slot][SetW-1:0] == ise_line_q[ise_head_q][SetW-1:0] &&
          rrt_age_q[slot] < ise_age_q[ise_head_q]) begin
        ise_overtook = 1'b1;
      end
    end
  end

  assign ise_overflow = ise_accept && ise_open_q[ise_tail_q] &&
      !(rsp_valid[1] && ise_head_q == ise_tail_q);

  // Keep the accesses of both clients with their acceptance age
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_q    <= '0;
      rrt_open_q <= '0;
      rrt_unsent_q <= '0;
      rrt_head_q <= '0;
      ise_open_q <= '0;
      ise_head_q <= '0;
      ise_tail_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (bank_rsp_valid[bank]) begin
          rrt_open_q[bank_rsp_id[bank][SlotW-1:0]] <= 1'b0;
        end
      end
      if (rsp_valid[0]) begin
        rrt_unsent_q[rrt_head_q] <= 1'b0;
        rrt_head_q <= (rrt_head_q == SlotW'(SLOTS - 1)) ? '0 : rrt_head_q + 1'b1;
      end
      if (rrt_accept) begin
        rrt_open_q[issue_slot] <= 1'b1;
        rrt_unsent_q[issue_slot] <= 1'b1;
        rrt_line_q[issue_slot] <= req_line[0];
        rrt_age_q[issue_slot]  <= {stamp_q, 1'b1};
      end
      if (rsp_valid[1]) begin
        ise_open_q[ise_head_q] <= 1'b0;
        ise_head_q             <= ise_head_q + 1'b1;
      end
      if (ise_accept) begin
        ise_open_q[ise_tail_q] <= 1'b1;
        ise_line_q[ise_tail_q] <= req_line[1];
        ise_age_q[ise_tail_q]  <= {stamp_q, 1'b0};
        ise_tail_q             <= ise_tail_q + 1'b1;
      end
    end
  end

  rrt_after_older_ise_a :
  assert property (@(posedge clk) disable iff (!rst_n) !rrt_overtook);
  ise_after_older_rrt_set_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ise_overtook);
  ise_tracked_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ise_overflow);

  // Injection done is a single pulse
  injected_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) injected |=> !injected);

endmodule

bind bnc_rld bnc_rld_chk #(
    .SETS (RLD_SETS),
    .BANKS(DIR_BANKS),
    .SLOTS(Slots)
) u_bnc_rld_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sweep_done      (u_dir.sweep_done),
    .injected        (u_dir.injected),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req_op          (req_op),
    .req_line        (req_line),
    .req_state       (req_state),
    .req_id          (req_id),
    .rsp_valid       (rsp_valid),
    .rsp_id          (rsp_id),
    .rsp_hit         (rsp_hit),
    .rsp_unknown     (rsp_unknown),
    .rsp_victim_valid(rsp_victim_valid),
    .rsp_full        (rsp_full),
    .issue_slot      (order_slot),
    .bank_rsp_valid  (dir_rsp_valid[DIR_BANKS-1:0]),
    .bank_rsp_id     (dir_rsp_id[DIR_BANKS-1:0])
);
