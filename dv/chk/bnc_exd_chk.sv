// Export directory checker

module bnc_exd_chk
  import bnc_pkg::*;
#(
    parameter int unsigned EXD_SETS = 8192
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sweep_done,
    input logic                          injected,
    input logic       [NODE_COUNT_W-1:0] node_count,
    input logic                          req_valid,
    input logic                          req_ready,
    input dir_op_e                       req_op,
    input line_addr_t                    req_line,
    input exd_state_t                    req_state,
    input logic       [       TXN_W-1:0] req_id,
    input logic                          rsp_valid,
    input logic       [       TXN_W-1:0] rsp_id,
    input logic                          rsp_hit,
    input logic                          rsp_unknown,
    input logic                          rsp_victim_valid,
    input logic                          rsp_full
);

  localparam int unsigned EntryW = LINE_ADDR_W - $clog2(EXD_SETS) + $bits(exd_state_t) + DIR_ECC_W;

  logic pointers_present;

  bnc_dir_port_chk #(
      .STATE_W  ($bits(exd_state_t)),
      .MARK_FULL(1'b1)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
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

  // Entry width within the specification's limit
  if (EntryW > EXD_ENTRY_MAX_W) begin : g_width_error
    $error("bnc_exd_chk: entry of %0d bits", EntryW);
  end

  // Pointers written by the HT name configured nodes
  always_comb begin
    pointers_present = 1'b1;
    for (int unsigned slot = 0; slot < PTR_SLOTS; slot++) begin
      if (NODE_COUNT_W'(req_state.sharers[slot*NODE_W+:NODE_W]) >= node_count)
        pointers_present = 1'b0;
    end
  end

  pointers_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op inside {DIR_ALLOCATE, DIR_UPDATE, DIR_APPLY} &&
      req_state.kind == EXD_FRESH_PTR
      |-> pointers_present);
  allocate_valid_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op == DIR_ALLOCATE |-> req_state.kind != EXD_INVALID);

  // Injection done is a single pulse
  injected_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) injected |=> !injected);

endmodule

bind bnc_exd bnc_exd_chk #(
    .EXD_SETS(EXD_SETS)
) u_bnc_exd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sweep_done      (u_dir.sweep_done),
    .injected        (u_dir.injected),
    .node_count      (cfg.node_count),
    .req_valid       (ht.req_valid),
    .req_ready       (ht.req_ready),
    .req_op          (ht.req_op),
    .req_line        (ht.req_line),
    .req_state       (ht.req_state),
    .req_id          (ht.req_id),
    .rsp_valid       (ht.rsp_valid),
    .rsp_id          (ht.rsp_id),
    .rsp_hit         (ht.rsp_hit),
    .rsp_unknown     (ht.rsp_unknown),
    .rsp_victim_valid(ht.rsp_victim_valid),
    .rsp_full        (ht.rsp_full)
);
