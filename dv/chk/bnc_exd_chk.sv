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
    input logic                          rsp_full,
    input exd_apply_e                    req_apply,
    input logic                          rsp_applied,
    input exd_state_t                    rsp_state,
    input line_addr_t                    rsp_victim_line,
    input logic                          inject_double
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

  // ---------------------------------------------------------------------
  // Lines held per set
  // ---------------------------------------------------------------------

  // A shadow of the lines that each set holds is built from the answers
  // alone: an applied miss adds its line, a victim and a freeing change or
  // update remove theirs. It must agree with every hit and miss and never
  // hold more lines than ways. A double-bit injection kills a way and loses
  // its tag, so the shadow stops at the first one.
  localparam int unsigned SetW = $clog2(EXD_SETS);

  typedef struct packed {
    dir_op_e    op;
    line_addr_t line;
    exd_state_t state;
    exd_apply_e apply;
    logic [TXN_W-1:0] id;
  } pending_t;

  pending_t pending   [          $];
  bit       held      [line_addr_t];
  int       set_lines [int];
  bit       shadow_on;

  function automatic int set_of(line_addr_t line);
    return int'(line[SetW-1:0]);
  endfunction

  function automatic void shadow_add(line_addr_t line);
    held[line] = 1'b1;
    set_lines[set_of(line)] = set_lines.exists(set_of(line)) ? set_lines[set_of(line)] + 1 : 1;
  endfunction

  function automatic void shadow_remove(line_addr_t line);
    held.delete(line);
    set_lines[set_of(line)] = set_lines[set_of(line)] - 1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      held.delete();
      set_lines.delete();
      shadow_on <= 1'b1;
    end else begin
      // Record accepted requests, answered in order
      if (req_valid && req_ready) begin
        pending.push_back('{op: req_op, line: req_line, state: req_state, apply: req_apply,
                          id: req_id});
      end
      if (injected && inject_double) begin
        shadow_on <= 1'b0;
      end

      // Follow each answer
      if (rsp_valid && pending.size() != 0) begin
        pending_t oldest;
        int       lines_before;
        oldest = pending.pop_front();
        lines_before = set_lines.exists(set_of(oldest.line)) ? set_lines[set_of(oldest.line)] : 0;
        if (shadow_on && !rsp_unknown) begin
          if (rsp_hit != held.exists(oldest.line))
            $error(
                "bnc_exd_chk: line %h %s in the directory but the shadow %s it",
                oldest.line,
                rsp_hit ? "hits" : "misses",
                rsp_hit ? "lacks" : "holds"
            );
          // The HT sets the top id bit on its final updates
          if (oldest.op == DIR_UPDATE && oldest.id[TXN_W-1] && !rsp_hit)
            $error("bnc_exd_chk: the final update of line %h finds no way", oldest.line);
          if (rsp_full && lines_before != DIR_WAYS)
            $error(
                "bnc_exd_chk: set %h answered full with %0d lines",
                set_of(
                    oldest.line
                ),
                lines_before
            );
          if (rsp_victim_valid && !held.exists(rsp_victim_line))
            $error("bnc_exd_chk: victim %h is not held", rsp_victim_line);
          if (rsp_victim_valid && set_of(rsp_victim_line) != set_of(oldest.line))
            $error(
                "bnc_exd_chk: victim %h is not in the set of line %h", rsp_victim_line, oldest.line
            );
          if (rsp_victim_valid && lines_before != DIR_WAYS)
            $error(
                "bnc_exd_chk: victim taken from set %h with %0d lines",
                set_of(
                    oldest.line
                ),
                lines_before
            );
          if (oldest.op == DIR_APPLY && !rsp_hit && rsp_applied && !rsp_victim_valid &&
              lines_before >= DIR_WAYS)
            $error("bnc_exd_chk: line %h allocated in a full set without a victim", oldest.line);
        end

        // Apply the answer to the shadow
        if (shadow_on) begin
          if (rsp_victim_valid && held.exists(rsp_victim_line)) begin
            shadow_remove(rsp_victim_line);
          end
          case (oldest.op)
            DIR_APPLY: begin
              if (rsp_applied && !rsp_hit && !held.exists(oldest.line)) begin
                shadow_add(oldest.line);
              end
              if (rsp_applied && rsp_hit && held.exists(
                      oldest.line
                  ) && (oldest.apply == EXD_APPLY_SNP_INV ||
                        (oldest.apply == EXD_APPLY_PUTM && rsp_state.kind == EXD_GONE &&
                         rsp_state.sharers[NODE_W-1:0] == oldest.state.sharers[NODE_W-1:0]))) begin
                shadow_remove(oldest.line);
              end
            end
            DIR_ALLOCATE: begin
              if (!rsp_hit && !rsp_full && !held.exists(oldest.line)) begin
                shadow_add(oldest.line);
              end
            end
            DIR_UPDATE: begin
              if (rsp_hit && oldest.state.kind == EXD_INVALID && held.exists(oldest.line)) begin
                shadow_remove(oldest.line);
              end
            end
            DIR_CLEAR: begin
              if (rsp_hit && held.exists(oldest.line)) begin
                shadow_remove(oldest.line);
              end
            end
            default: begin
            end
          endcase
          if (set_lines.exists(set_of(oldest.line)) && set_lines[set_of(oldest.line)] > DIR_WAYS)
            $error(
                "bnc_exd_chk: set %h holds %0d lines in %0d ways",
                set_of(
                    oldest.line
                ),
                set_lines[set_of(
                    oldest.line
                )],
                DIR_WAYS
            );
        end

      end
    end
  end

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
    .rsp_full        (ht.rsp_full),
    .req_apply       (ht_ctl.apply),
    .rsp_applied     (ht_ctl.applied),
    .rsp_state       (ht.rsp_state),
    .rsp_victim_line (ht.rsp_victim_line),
    .inject_double   (cfg.inject_double)
);
