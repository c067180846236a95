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
    // Entries an Inv marks this cycle
    input  logic                  [ ENTRIES-1:0] inv_marks,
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
  localparam int unsigned WbIdxW = $clog2(WB_ENTRIES);

  typedef logic [IDX_W-1:0] idx_t;

  idx_t                    cmp_idx;

  sl_tag_t                 waiter_tag_q     [  WAITERS];

  // ---------------------------------------------------------------------
  // Socket completions
  // ---------------------------------------------------------------------

  logic    [CMP_SLOTS-1:0] slot_valid_q;
  logic    [CMP_SLOTS-1:0] slot_valid_next;
  logic    [ CmpSlotW : 0] slot_count_q;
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
  logic    [  Entries-1:0] may_carry;
  logic                    data_ok;
  logic                    cmp_data;
  idx_t                    cmp_idx_q;
  logic                    cmp_shared_q;

  bnc_ffs #(
      .N(CMP_SLOTS)
  ) u_slot_pick (
      .request(~slot_valid_q),
      .found  (slot_free_found),
      .onehot (slot_free_onehot),
      .index  (slot_free_index)
  );

  // Offer a completion with data or an error only while the link agent's data
  // queue has room for it, so that it never holds the offer against a Cmp
  assign data_ok = cmp.data_room;

  // Request entries with a completion or a merged read to hand over
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      may_carry[e] = view.buf_held_q[e] || view.error_q[e];
      want_cmp[e] = view.valid_q[e] && (view.state_q[e] == ST_CMP) &&
          (!view.own_done_q[e] || view.wl_any_q[e]) &&
          !(view.cmp_last[e] && view.buf_held_q[e] && (view.cmp_out_q[e] != '0)) &&
          (data_ok || !may_carry[e]);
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
  logic take_req;
  logic take_wb;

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
    end else if (!cmp_found || take_req) begin
      cmp_pick_valid_q <= cmp_cand_found;
      cmp_pick_q       <= cmp_cand_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!cmp_found || take_req) begin
      cmp_pick_line_q <= view.line_q[cmp_cand_idx];
    end
  end

  assign cmp_found = cmp_pick_valid_q && want_cmp[cmp_pick_q];

  // Queue writeback entries for their Cmp in the order they open. Each
  // writeback entry owes one Cmp from its opening, and at most one opens per
  // cycle, so the queue head is always the oldest Cmp owed.
  logic [WB_ENTRIES-1:0] wb_queued_q;
  logic [WB_ENTRIES-1:0] wb_push_vec;
  logic                  wb_push;
  // The push uses the index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WB_ENTRIES-1:0] wb_push_onehot;
  logic                  wb_queue_ready;
  logic [    WbIdxW : 0] wb_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    WbIdxW-1:0] wb_push_slot;
  logic                  wb_head_valid;
  logic [    WbIdxW-1:0] wb_head;
  logic                  wb_pop;

  always_comb begin
    for (int w = 0; w < WB_ENTRIES; w++) begin
      wb_push_vec[w] = view.valid_q[WbBase+w] && view.wb_cmp_q[WbBase+w] && !wb_queued_q[w];
    end
  end

  bnc_ffs #(
      .N(WB_ENTRIES)
  ) u_wb_push (
      .request(wb_push_vec),
      .found  (wb_push),
      .onehot (wb_push_onehot),
      .index  (wb_push_slot)
  );

  bnc_fifo #(
      .WIDTH(WbIdxW),
      .DEPTH(WB_ENTRIES)
  ) u_wb_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_push),
      .in_ready (wb_queue_ready),
      .in_data  (wb_push_slot),
      .out_valid(wb_head_valid),
      .out_ready(wb_pop),
      .out_data (wb_head),
      .count    (wb_queue_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_queued_q <= '0;
    end else begin
      for (int w = 0; w < WB_ENTRIES; w++) begin
        if (wb_pop && (wb_head == WbIdxW'(w))) begin
          wb_queued_q[w] <= 1'b0;
        end else if (wb_push && (wb_push_slot == WbIdxW'(w))) begin
          wb_queued_q[w] <= 1'b1;
        end
      end
    end
  end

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

  assign recall_hold = |recall_open;

  // Choose between the two kinds. A writeback Cmp is the first response to
  // its request and goes first, but a read completion that has waited behind
  // WB_CMP_STREAK of them in a row takes the next turn. Read completions
  // leave WB_CMP_SLOTS slots free for the writeback Cmps, because reads
  // with data can hold every slot while they wait for DAT credit.
  localparam int unsigned StreakW = $clog2(WB_CMP_STREAK + 1);

  logic               port_free;
  logic               req_go;
  logic               wb_go;
  logic [StreakW-1:0] streak_q;

  assign port_free = !cmp_valid_q || cmp.ready;
  assign req_go = cmp_found && !recall_hold && (slot_count_q < (CmpSlotW + 1)'(CMP_SLOTS - WB_CMP_SLOTS));
  assign wb_go = wb_head_valid && slot_free_found;
  assign take_req = port_free && req_go && (!wb_go || (streak_q == StreakW'(WB_CMP_STREAK)));
  assign take_wb = port_free && wb_go && !take_req;
  assign wb_pop = take_wb;

  always_ff @(posedge clk) begin
    if (!rst_n || !cmp_found || take_req) begin
      streak_q <= '0;
    end else if (take_wb && (streak_q != StreakW'(WB_CMP_STREAK))) begin
      streak_q <= streak_q + 1'b1;
    end
  end

  assign cmp_fire = take_req || take_wb;
  assign cmp_idx = take_wb ? (idx_t'(WbBase) + idx_t'(wb_head)) : cmp_pick_q;
  assign cmp_onehot = cmp_fire ? (Entries'(1) << cmp_idx) : '0;
  assign cmp_is_owner = take_wb || !view.own_done_q[cmp_idx];
  assign cmp_data = take_req && view.buf_held_q[cmp_idx] && !view.error_q[cmp_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
    end else if (cmp_fire) begin
      cmp_valid_q <= 1'b1;
    end else if (cmp.ready) begin
      cmp_valid_q <= 1'b0;
    end
  end

  // Turn an offered shared grant into a use-once grant when an Inv marks its
  // entry, in the cycle of the mark, so the offered state comes from a flop
  logic mark_at_fire;
  logic mark_held;

  assign mark_at_fire = inv_marks[cmp_idx] && take_req && (view.op_q[cmp_idx] == REQ_RD_SHARED);
  assign mark_held = cmp_valid_q && cmp_shared_q && inv_marks[cmp_idx_q];

  always_ff @(posedge clk) begin
    if (cmp_fire) begin
      cmp.tag <= cmp_is_owner ? view.tag_q[cmp_idx] : waiter_tag_q[view.wl_head_q[cmp_idx]];
      cmp.addr <= pa_of(view.line_q[cmp_idx]);
      cmp.error <= take_req && view.error_q[cmp_idx];
      cmp.has_data <= cmp_data;
      cmp.buffer <= view.buffer_q[cmp_idx];
      cmp.buffer_class <= LB_CLS_RRT;
      cmp.keep_buffer <= cmp_data && !view.cmp_last[cmp_idx];
      cmp_idx_q <= cmp_idx;
      cmp_shared_q <= take_req && (view.op_q[cmp_idx] == REQ_RD_SHARED);
      if (take_wb || view.final_invalid[cmp_idx] || view.error_q[cmp_idx] || mark_at_fire) begin
        cmp.state <= MESI_I;
      end else begin
        cmp.state <= view.grant_m_q[cmp_idx] ? MESI_M : MESI_S;
      end
    end else if (mark_held) begin
      cmp.state <= MESI_I;
    end
  end

  assign cmp.valid = cmp_valid_q;
  assign held_vec  = cmp_valid_q ? (Entries'(1) << cmp_idx_q) : '0;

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
    slot_valid_next = (slot_valid_q & ~slot_sent & ~slot_dropped) | (cmp_fire ? slot_free_onehot : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_count_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_next;
      slot_count_q <= (CmpSlotW + 1)'($countones(slot_valid_next));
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
