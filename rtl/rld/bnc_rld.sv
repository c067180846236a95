// Remote-line directory

module bnc_rld
  import bnc_pkg::*;
#(
    parameter int unsigned RLD_SETS  = 8192,
    parameter int unsigned DIR_BANKS = 4
) (
    input logic             clk,
    input logic             rst_n,
          bnc_cfg_if.rld    cfg,
          bnc_dir_if.dir    rrt,
          bnc_dir_if.dir    ise,
          bnc_err_if.source err
);

  localparam int unsigned Ports = 2;
  localparam int unsigned RrtPort = 0;
  localparam int unsigned IsePort = 1;
  localparam int unsigned StateW = RLD_STATE_W;

  logic       [Ports-1:0]                req_valid;
  logic       [Ports-1:0]                req_ready;
  dir_op_e    [Ports-1:0]                req_op;
  line_addr_t [Ports-1:0]                req_line;
  logic       [Ports-1:0][   StateW-1:0] req_state;
  logic       [Ports-1:0][    TXN_W-1:0] req_id;
  logic       [Ports-1:0]                rsp_valid;
  logic       [Ports-1:0][    TXN_W-1:0] rsp_id;
  logic       [Ports-1:0]                rsp_hit;
  logic       [Ports-1:0]                rsp_unknown;
  logic       [Ports-1:0][DIR_WAY_W-1:0] rsp_way;
  logic       [Ports-1:0][   StateW-1:0] rsp_state;
  logic       [Ports-1:0][    Ports-1:0] rsp_marks;
  logic       [Ports-1:0]                rsp_victim_valid;
  line_addr_t [Ports-1:0]                rsp_victim_line;
  logic       [Ports-1:0][   StateW-1:0] rsp_victim_state;
  logic       [Ports-1:0]                rsp_full;
  // Remote-line victims are counted as recalls by the RRT, not here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  evicted;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only export directory lookups apply a change
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [Ports-1:0]                rsp_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather the two ports
  assign req_valid[RrtPort] = rrt.req_valid;
  assign req_op[RrtPort]    = rrt.req_op;
  assign req_line[RrtPort]  = rrt.req_line;
  assign req_state[RrtPort] = rrt.req_state;
  assign req_id[RrtPort]    = rrt.req_id;
  assign req_valid[IsePort] = ise.req_valid;
  assign req_op[IsePort]    = ise.req_op;
  assign req_line[IsePort]  = ise.req_line;
  assign req_state[IsePort] = ise.req_state;
  assign req_id[IsePort]    = ise.req_id;

  // Each port marks with its own bit: the RRT's busy mark and the ISE's
  // snoop-pending mark. Both keep a way from being a victim. An RRT update
  // also clears the busy mark, so a released line costs the RRT one
  // operation.
  bnc_dir #(
      .SETS        (RLD_SETS),
      .BANKS       (DIR_BANKS),
      .PORTS       (Ports),
      .STATE_W     (StateW),
      .KIND_W      (0),
      .MARKS_IN_RAM(1'b1),
      .MARK_ENTRIES(1),
      .UPDATE_UNMARKS(Ports'(1) << RrtPort)
  ) u_dir (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req_op          (req_op),
      .req_line        (req_line),
      .req_state       (req_state),
      .req_id          (req_id),
      .req_apply       ('0),
      .rsp_valid       (rsp_valid),
      .rsp_id          (rsp_id),
      .rsp_hit         (rsp_hit),
      .rsp_unknown     (rsp_unknown),
      .rsp_way         (rsp_way),
      .rsp_state       (rsp_state),
      .rsp_marks       (rsp_marks),
      .rsp_victim_valid(rsp_victim_valid),
      .rsp_victim_line (rsp_victim_line),
      .rsp_victim_state(rsp_victim_state),
      .rsp_full        (rsp_full),
      .rsp_applied     (rsp_applied),
      .cancel_valid    (1'b0),
      .cancel_entry    ('0),
      .clear_mask      ('0),
      .inject          (cfg.inject_rld),
      .inject_double   (cfg.inject_double),
      .injected        (cfg.rld_injected),
      .sweep_done      (cfg.rld_sweep_done),
      .evicted         (evicted),
      .err_valid       (err.err_valid),
      .err_class       (err.err_class),
      .err_addr        (err.err_addr),
      .err_detail      (err.err_detail)
  );

  // Drive the RRT port
  assign rrt.req_ready        = req_ready[RrtPort];
  assign rrt.rsp_valid        = rsp_valid[RrtPort];
  assign rrt.rsp_id           = rsp_id[RrtPort];
  assign rrt.rsp_hit          = rsp_hit[RrtPort];
  assign rrt.rsp_unknown      = rsp_unknown[RrtPort];
  assign rrt.rsp_way          = rsp_way[RrtPort];
  assign rrt.rsp_state        = rsp_state[RrtPort];
  assign rrt.rsp_marked       = rsp_marks[RrtPort][IsePort];
  assign rrt.rsp_victim_valid = rsp_victim_valid[RrtPort];
  assign rrt.rsp_victim_line  = rsp_victim_line[RrtPort];
  assign rrt.rsp_victim_state = rsp_victim_state[RrtPort];
  assign rrt.rsp_full         = rsp_full[RrtPort];

  // Drive the ISE port
  assign ise.req_ready        = req_ready[IsePort];
  assign ise.rsp_valid        = rsp_valid[IsePort];
  assign ise.rsp_id           = rsp_id[IsePort];
  assign ise.rsp_hit          = rsp_hit[IsePort];
  assign ise.rsp_unknown      = rsp_unknown[IsePort];
  assign ise.rsp_way          = rsp_way[IsePort];
  assign ise.rsp_state        = rsp_state[IsePort];
  assign ise.rsp_marked       = rsp_marks[IsePort][IsePort];
  assign ise.rsp_victim_valid = rsp_victim_valid[IsePort];
  assign ise.rsp_victim_line  = rsp_victim_line[IsePort];
  assign ise.rsp_victim_state = rsp_victim_state[IsePort];
  assign ise.rsp_full         = rsp_full[IsePort];

  assign err.event_pulse      = '0;

endmodule
