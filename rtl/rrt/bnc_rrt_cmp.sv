// Tracker completions and merged reads

module bnc_rrt_cmp
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned ENTRIES = 144,
    parameter int unsigned IDX_W   = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           bnc_rrt_view_if.reader                view,
    // A read merged into the tail entry of its line
    input  logic                                 res_merge,
    input  logic                  [WAITER_W-1:0] waiter_pick_q,
    input  sl_tag_t                              merge_tag,
    input  logic                  [   IDX_W-1:0] tail_idx,
    // Entries freed this cycle
    input  logic                  [ ENTRIES-1:0] entry_freed,
    // Recall snoop handed to the link agent by the snoop engine
    input  logic                                 recall_sent,
    input  sl_tag_t                              recall_tag,
    // Link agent
           bnc_scmp_if.src                       cmp,
    // Events for the entries
    output logic                                 cmp_fire,
    output logic                  [ ENTRIES-1:0] cmp_onehot,
    output logic                  [ ENTRIES-1:0] sent_vec,
    output logic                  [ ENTRIES-1:0] held_vec,
    output logic                  [ WAITERS-1:0] waiter_valid_q,
    output logic                  [WAITER_W-1:0] waiter_next_q [WAITERS]
);

  localparam int unsigned Entries = ENTRIES;
  localparam int unsigned WbBase = ENTRIES - WB_ENTRIES;
  localparam int unsigned CmpSlotW = $clog2(CMP_SLOTS);

  typedef logic [IDX_W-1:0] idx_t;

  idx_t                    cmp_idx;

  sl_tag_t                 waiter_tag_q     [  WAITERS];

  // ---------------------------------------------------------------------
  // Socket completions
  // ---------------------------------------------------------------------

  logic    [CMP_SLOTS-1:0] slot_valid_q;
  sl_tag_t                 slot_tag_q       [CMP_SLOTS];
  idx_t                    slot_idx_q       [CMP_SLOTS];
  logic    [CMP_SLOTS-1:0] slot_free_onehot;
  logic                    slot_free_found;
  logic    [ CmpSlotW-1:0] slot_free_index;
  logic    [CMP_SLOTS-1:0] slot_sent;
  logic    [CMP_SLOTS-1:0] slot_dropped;
  logic                    cmp_found;
  logic                    cmp_valid_q;
  logic                    cmp_is_owner;
  logic    [  Entries-1:0] want_cmp;
  logic                    cmp_data;
  idx_t                    cmp_idx_q;
  mesi_e                   cmp_state_q;

  bnc_ffs #(
      .N(CMP_SLOTS)
  ) u_slot_pick (
      .request(~slot_valid_q),
      .found  (slot_free_found),
      .onehot (slot_free_onehot),
      .index  (slot_free_index)
  );

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_cmp[e] = view.valid_q[e] &&
          (((view.state_q[e] == ST_CMP) && (!view.own_done_q[e] || view.wl_any_q[e]) &&
            !(view.cmp_last[e] && view.buf_held_q[e] && (view.cmp_out_q[e] != '0))) ||
           (view.wb_cmp_q[e] &&
            (view.state_q[e] inside {ST_WAIT, ST_EVICT, ST_WB_PUTM, ST_WB_ACK, ST_WB_SERVE, ST_WB_HOLD,
                                 ST_WB_END})));
    end
  end

  // Pick the next entry a cycle ahead and check it again when used, to keep
  // the pick out of the waiter read below
  logic cmp_cand_found;
  // The pick uses the index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] cmp_cand_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t cmp_cand_idx;
  logic cmp_pick_valid_q;
  idx_t cmp_pick_q;
  line_addr_t cmp_pick_line_q;

  bnc_ffs #(
      .N(Entries)
  ) u_cmp_pick (
      .request(want_cmp),
      .found  (cmp_cand_found),
      .onehot (cmp_cand_onehot),
      .index  (cmp_cand_idx)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_pick_valid_q <= 1'b0;
      cmp_pick_q       <= '0;
    end else if (!cmp_found || cmp_fire) begin
      cmp_pick_valid_q <= cmp_cand_found;
      cmp_pick_q       <= cmp_cand_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!cmp_found || cmp_fire) begin
      cmp_pick_line_q <= view.line_q[cmp_cand_idx];
    end
  end

  assign cmp_idx = cmp_pick_q;
  assign cmp_found = cmp_pick_valid_q && want_cmp[cmp_pick_q];
  assign cmp_onehot = cmp_found ? (Entries'(1) << cmp_pick_q) : '0;

  // Hold a grant of a line from the snoop engine's intake of a recall of
  // that line until the recall's snoop has gone to the link agent. The
  // engine asks the CompAck table about the line in between, so a grant
  // handed over then would pass the snoop.
  logic [WB_ENTRIES-1:0] recall_sent_q;
  logic [WB_ENTRIES-1:0] recall_taken;
  logic [WB_ENTRIES-1:0] recall_open;
  logic                  recall_hold;

  always_comb begin
    for (int w = 0; w < WB_ENTRIES; w++) begin
      recall_taken[w] = view.valid_q[WbBase+w] && (view.state_q[WbBase+w] == ST_RC_RSP);
      recall_open[w] = recall_taken[w] && !recall_sent_q[w] &&
          (view.line_q[WbBase+w] == cmp_pick_line_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_sent_q <= '0;
    end else begin
      for (int w = 0; w < WB_ENTRIES; w++) begin
        if (!recall_taken[w]) begin
          recall_sent_q[w] <= 1'b0;
        end else if (recall_sent && (recall_tag == sl_tag_t'(WB_TXN_BASE + w))) begin
          recall_sent_q[w] <= 1'b1;
        end
      end
    end
  end

  assign recall_hold = (view.state_q[cmp_idx] == ST_CMP) && (|recall_open);

  assign cmp_fire = cmp_found && slot_free_found && (!cmp_valid_q || cmp.ready) && !recall_hold;
  assign cmp_is_owner = (view.state_q[cmp_idx] != ST_CMP) || !view.own_done_q[cmp_idx];
  assign cmp_data = (view.state_q[cmp_idx] == ST_CMP) && view.buf_held_q[cmp_idx] && !view.error_q[cmp_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
    end else if (cmp_fire) begin
      cmp_valid_q <= 1'b1;
    end else if (cmp.ready) begin
      cmp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_fire) begin
      cmp.tag <= cmp_is_owner ? view.tag_q[cmp_idx] : waiter_tag_q[view.wl_head_q[cmp_idx]];
      cmp.addr <= pa_of(view.line_q[cmp_idx]);
      cmp.error <= (view.state_q[cmp_idx] == ST_CMP) && view.error_q[cmp_idx];
      cmp.has_data <= cmp_data;
      cmp.buffer <= view.buffer_q[cmp_idx];
      cmp.buffer_class <= LB_CLS_RRT;
      cmp.keep_buffer <= cmp_data && !view.cmp_last[cmp_idx];
      cmp_idx_q <= cmp_idx;
      if ((view.state_q[cmp_idx] != ST_CMP) || view.final_invalid[cmp_idx] ||
          view.error_q[cmp_idx]) begin
        cmp_state_q <= MESI_I;
      end else begin
        cmp_state_q <= view.grant_m_q[cmp_idx] ? MESI_M : MESI_S;
      end
    end
  end

  // An Inv that reaches a waiting completion turns it into a use-once grant
  assign cmp.valid = cmp_valid_q;
  assign held_vec = cmp_valid_q ? (Entries'(1) << cmp_idx_q) : '0;
  assign cmp.state = (view.inv_q[cmp_idx_q] && (view.op_q[cmp_idx_q] == REQ_RD_SHARED)) ? MESI_I : cmp_state_q;

  // Track completions until the link agent reports them sent. A request
  // entry can be freed while its last response still waits in the link
  // agent, so its slots are dropped with it and a later sent pulse reaches
  // no entry that reuses the index.
  always_comb begin
    sent_vec = '0;
    for (int s = 0; s < CMP_SLOTS; s++) begin
      slot_sent[s] = cmp.sent && slot_valid_q[s] && (slot_tag_q[s] == cmp.sent_tag);
      slot_dropped[s] = slot_valid_q[s] && entry_freed[slot_idx_q[s]];
      if (slot_sent[s]) begin
        sent_vec[slot_idx_q[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~slot_sent & ~slot_dropped) | (cmp_fire ? slot_free_onehot : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_fire) begin
      slot_tag_q[slot_free_index] <= cmp_is_owner ? view.tag_q[cmp_idx] : waiter_tag_q[view.wl_head_q[cmp_idx]];
      slot_idx_q[slot_free_index] <= cmp_idx;
    end
  end

  // ---------------------------------------------------------------------
  // Merged read list
  // ---------------------------------------------------------------------

  logic [WAITERS-1:0] waiter_pop;

  always_comb begin
    waiter_pop = '0;
    if (cmp_fire && !cmp_is_owner) begin
      waiter_pop[view.wl_head_q[cmp_idx]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiter_valid_q <= '0;
    end else begin
      waiter_valid_q <= (waiter_valid_q & ~waiter_pop) |
          (res_merge ? (WAITERS'(1) << waiter_pick_q) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (res_merge) begin
      waiter_tag_q[waiter_pick_q] <= merge_tag;
      if (view.wl_any_q[tail_idx]) begin
        waiter_next_q[view.wl_tail_q[tail_idx]] <= waiter_pick_q;
      end
    end
  end

endmodule
