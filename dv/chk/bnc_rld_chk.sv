// Remote-line directory checker

module bnc_rld_chk
  import bnc_pkg::*;
(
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
    input logic       [1:0]                  rsp_full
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

  // Injection done is a single pulse
  injected_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) injected |=> !injected);

endmodule

bind bnc_rld bnc_rld_chk u_bnc_rld_chk (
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
    .rsp_full        (rsp_full)
);
