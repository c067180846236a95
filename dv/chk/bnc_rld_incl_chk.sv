// Remote-line directory inclusion checker

module bnc_rld_incl_chk
  import bnc_pkg::*;
#(
    parameter int unsigned RLD_SETS = 8192
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic       [1:0]                  req_valid,
    input logic       [1:0]                  req_ready,
    input dir_op_e    [1:0]                  req_op,
    input line_addr_t [1:0]                  req_line,
    input logic       [1:0][RLD_STATE_W-1:0] req_state,
    input logic       [1:0]                  rsp_valid,
    input logic       [1:0]                  rsp_hit,
    input logic       [1:0]                  rsp_unknown,
    input logic       [1:0]                  rsp_victim_valid,
    input line_addr_t [1:0]                  rsp_victim_line,
    input logic       [1:0]                  rsp_full
);

  localparam int unsigned RrtPort = 0;
  localparam int unsigned IsePort = 1;
  localparam int unsigned SetW = $clog2(RLD_SETS);
  localparam int unsigned PermW = $bits(rld_perm_e);

  // Each valid way as the two clients have left it
  typedef struct {
    rld_perm_e perm;
    bit        installed;
  } way_t;

  way_t       ways                  [line_addr_t];
  bit         given_up              [line_addr_t];
  dir_op_e    pending_op            [          2] [$];
  line_addr_t pending_line          [          2] [$];

  logic       unmark_installed_q;
  logic       ise_shared_given_up_q;
  logic       ise_left_given_up_q;
  line_addr_t bad_line_q;

  // Only the set bits of the lines are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit same_set(line_addr_t a, line_addr_t b);
    return a[SetW-1:0] == b[SetW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Forget a set whose row could not be corrected, since its ways are gone
  function automatic void drop_set(line_addr_t line);
    line_addr_t lines[$];
    foreach (ways[l]) if (same_set(l, line)) lines.push_back(l);
    foreach (lines[i]) ways.delete(lines[i]);
  endfunction

  always @(posedge clk) begin
    unmark_installed_q    <= 1'b0;
    ise_shared_given_up_q <= 1'b0;
    ise_left_given_up_q   <= 1'b0;
    if (!rst_n) begin
      ways.delete();
      given_up.delete();
      for (int port = 0; port < 2; port++) begin
        pending_op[port].delete();
        pending_line[port].delete();
      end
    end else begin
      // Apply the answers of earlier requests
      for (int port = 0; port < 2; port++) begin
        if (rsp_valid[port] && pending_op[port].size() != 0) begin
          dir_op_e    op;
          line_addr_t line;
          op   = pending_op[port].pop_front();
          line = pending_line[port].pop_front();
          if (rsp_unknown[port]) begin
            drop_set(line);
          end else if (op == DIR_ALLOCATE && !rsp_full[port]) begin
            if (rsp_victim_valid[port]) ways.delete(rsp_victim_line[port]);
            if (!rsp_hit[port]) begin
              ways[line] = '{perm: RLD_INVALID, installed: 1'b1};
            end else if (!ways.exists(line)) begin
              ways[line] = '{perm: RLD_INVALID, installed: 1'b0};
            end
          end
        end
      end

      // Check and apply the tracker's requests
      if (req_valid[RrtPort] && req_ready[RrtPort]) begin
        line_addr_t line;
        line = req_line[RrtPort];
        pending_op[RrtPort].push_back(req_op[RrtPort]);
        pending_line[RrtPort].push_back(line);
        case (req_op[RrtPort])
          DIR_UPDATE: begin
            if (ways.exists(line)) begin
              ways[line].perm = rld_perm_e'(req_state[RrtPort][PermW-1:0]);
              ways[line].installed = 1'b0;
            end
            given_up.delete(line);
          end
          DIR_CLEAR: begin
            ways.delete(line);
            given_up[line] = 1'b1;
          end
          DIR_LOOKUP: given_up[line] = 1'b1;
          // A new request may grant the line before its update is sent, and
          // a finished entry no longer parks a forward
          DIR_ALLOCATE: given_up.delete(line);
          DIR_UNMARK: begin
            if (ways.exists(line) && ways[line].installed) begin
              unmark_installed_q <= 1'b1;
              bad_line_q <= line;
            end
          end
          default: ;
        endcase
      end

      // Check and apply the snoop engine's requests
      if (req_valid[IsePort] && req_ready[IsePort]) begin
        line_addr_t line;
        rld_perm_e  perm;
        line = req_line[IsePort];
        perm = rld_perm_e'(req_state[IsePort][PermW-1:0]);
        pending_op[IsePort].push_back(req_op[IsePort]);
        pending_line[IsePort].push_back(line);
        if (ways.exists(line)) begin
          if (req_op[IsePort] == DIR_UPDATE) begin
            if (perm != RLD_INVALID && given_up.exists(line)) begin
              ise_shared_given_up_q <= 1'b1;
              bad_line_q <= line;
            end
            ways[line].perm = perm;
          end
          if (req_op[IsePort] == DIR_UNMARK && given_up.exists(
                  line
              ) && ways[line].perm != RLD_INVALID) begin
            ise_left_given_up_q <= 1'b1;
            bad_line_q <= line;
          end
        end
      end
    end
  end

  // A way the tracker installed is cleared or granted, never only unmarked
  rrt_unmark_installed_a :
  assert property (@(posedge clk) disable iff (!rst_n) !unmark_installed_q)
  else $error("RLD line %h: tracker unmarked a way it installed and never granted", bad_line_q);

  // Once the socket has given a line up, only the tracker grants it again
  ise_shared_given_up_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ise_shared_given_up_q)
  else $error("RLD line %h: snoop engine wrote S for a line the socket has given up", bad_line_q);

  ise_left_given_up_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ise_left_given_up_q)
  else $error("RLD line %h: snoop engine left a given-up line with a permission", bad_line_q);

endmodule

// The RLD takes its reset from the reset stage a cycle after rst_n, so the
// checker follows the RLD's own reset
bind bnc_top bnc_rld_incl_chk #(
    .RLD_SETS(RLD_SETS)
) u_bnc_rld_incl_chk (
    .clk             (clk),
    .rst_n           (u_rld.rst_n),
    .req_valid       (u_rld.req_valid),
    .req_ready       (u_rld.req_ready),
    .req_op          (u_rld.req_op),
    .req_line        (u_rld.req_line),
    .req_state       (u_rld.req_state),
    .rsp_valid       (u_rld.rsp_valid),
    .rsp_hit         (u_rld.rsp_hit),
    .rsp_unknown     (u_rld.rsp_unknown),
    .rsp_victim_valid(u_rld.rsp_victim_valid),
    .rsp_victim_line (u_rld.rsp_victim_line),
    .rsp_full        (u_rld.rsp_full)
);
