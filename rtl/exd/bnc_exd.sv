// Export directory

module bnc_exd
  import bnc_pkg::*;
#(
    parameter int unsigned EXD_SETS  = 8192,
    parameter int unsigned DIR_BANKS = 4,
    parameter int unsigned NUM_NODES = 32
) (
    input logic              clk,
    input logic              rst_n,
          bnc_cfg_if.exd     cfg,
          bnc_dir_if.dir     ht,
          bnc_exd_ctl_if.exd ht_ctl,
          bnc_err_if.source  err
);

  localparam int unsigned StateW = $bits(exd_state_t);
  localparam int unsigned KindW = $bits(exd_kind_e);

  logic evicted;

  // Check the entry width against the specification's limit
  if (LINE_ADDR_W - $clog2(EXD_SETS) + StateW + DIR_ECC_W > EXD_ENTRY_MAX_W) begin : g_width_error
    $error("bnc_exd: entry is wider than %0d bits", EXD_ENTRY_MAX_W);
  end

  if (NUM_NODES < 4 || NUM_NODES > MAX_NODES) begin : g_nodes_error
    $error("bnc_exd: NUM_NODES %0d is out of range", NUM_NODES);
  end

  // Busy marks are kept beside the RAM, one slot per HT tracker entry,
  // because a 512-set entry already fills the 60 bits. A lookup applies
  // its request's change in its own pass, and the HT clears the slots.
  bnc_dir #(
      .SETS          (EXD_SETS),
      .BANKS         (DIR_BANKS),
      .PORTS         (1),
      .STATE_W       (StateW),
      .KIND_W        (KindW),
      .MARKS_IN_RAM  (1'b0),
      .MARK_ENTRIES  (HT_ENTRIES),
      .UPDATE_UNMARKS(1'b0),
      .ONE_PASS      (1'b1)
  ) u_dir (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (ht.req_valid),
      .req_ready       (ht.req_ready),
      .req_op          (ht.req_op),
      .req_line        (ht.req_line),
      .req_state       (ht.req_state),
      .req_id          (ht.req_id),
      .req_apply       (ht_ctl.apply),
      .rsp_valid       (ht.rsp_valid),
      .rsp_id          (ht.rsp_id),
      .rsp_hit         (ht.rsp_hit),
      .rsp_unknown     (ht.rsp_unknown),
      .rsp_way         (ht.rsp_way),
      .rsp_state       (ht.rsp_state),
      .rsp_marks       (ht.rsp_marked),
      .rsp_victim_valid(ht.rsp_victim_valid),
      .rsp_victim_line (ht.rsp_victim_line),
      .rsp_victim_state(ht.rsp_victim_state),
      .rsp_full        (ht.rsp_full),
      .rsp_applied     (ht_ctl.applied),
      .cancel_valid    (ht_ctl.cancel_valid),
      .cancel_entry    (ht_ctl.cancel_entry),
      .clear_mask      (ht_ctl.clear_mask),
      .inject          (cfg.inject_exd),
      .inject_double   (cfg.inject_double),
      .injected        (cfg.exd_injected),
      .sweep_done      (cfg.exd_sweep_done),
      .evicted         (evicted),
      .err_valid       (err.err_valid),
      .err_class       (err.err_class),
      .err_addr        (err.err_addr),
      .err_detail      (err.err_detail)
  );

  // Count each victim handed back
  assign err.event_pulse = EVENTS'(evicted) << EV_DIR_EVICT;

endmodule
