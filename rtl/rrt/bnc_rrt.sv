// Remote request tracker

module bnc_rrt
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 128
) (
    input logic                    clk,
    input logic                    rst_n,
          bnc_cfg_if.unit          cfg,
          bnc_sreq_if.dst          req,
          bnc_rrt_look_if.tracker  look,
          bnc_scmp_if.src          cmp,
          bnc_pkt_if.src           fab_req,
          bnc_pkt_if.dst           fab_rsp,
          bnc_dir_if.client        rld,
          bnc_rrt_probe_if.tracker probe,
          bnc_sl_txn_if.initiator  recall,
          bnc_lb_ctl_if.client     lb,
          bnc_err_if.source        err
);

  localparam int unsigned Entries = RRT_ENTRIES + WB_ENTRIES;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned ReqIdxW = $clog2(RRT_ENTRIES);
  localparam int unsigned WbIdxW = $clog2(WB_ENTRIES);
  localparam int unsigned WbBase = RRT_ENTRIES;
  localparam int unsigned TokenW = $clog2(WB_ENTRIES + 1);
  localparam int unsigned CtxW = $bits(rld_ctx_e) + IdxW;
  localparam int unsigned VictimW = LINE_ADDR_W + NODE_W;

  typedef logic [IdxW-1:0] idx_t;

  // ---------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------

  logic         [   Entries-1:0] valid_q;
  entry_state_e                  state_q         [   Entries];
  entry_kind_e                   kind_q          [   Entries];
  req_op_e                       op_q            [   Entries];
  line_addr_t                    line_q          [   Entries];
  node_t                         home_q          [   Entries];
  sl_tag_t                       tag_q           [   Entries];
  idx_t                          next_q          [   Entries];
  logic         [   Entries-1:0] has_prev_q;
  logic         [   Entries-1:0] has_next_q;
  logic         [   Entries-1:0] token_q;
  logic         [   Entries-1:0] rld_todo_q;
  logic         [   Entries-1:0] rld_pending_q;
  logic         [   Entries-1:0] full_retry_q;
  logic         [   Entries-1:0] way_ok_q;
  logic         [   Entries-1:0] rld_hit_q;
  logic         [   Entries-1:0] inv_q;
  logic         [   Entries-1:0] grant_m_q;
  logic         [   Entries-1:0] error_q;
  logic         [   Entries-1:0] buf_held_q;
  lb_id_t                        buffer_q        [   Entries];
  logic         [   Entries-1:0] own_done_q;
  logic         [   Entries-1:0] wl_any_q;
  logic         [  WAITER_W-1:0] wl_head_q       [   Entries];
  logic         [  WAITER_W-1:0] wl_tail_q       [   Entries];
  logic         [ CMP_OUT_W-1:0] cmp_out_q       [   Entries];
  logic         [   Entries-1:0] park_q;
  parked_t                       parked_q        [   Entries];
  logic         [   Entries-1:0] served_q;
  logic         [   Entries-1:0] wb_cmp_q;
  logic         [   Entries-1:0] lent_q;
  logic         [   Entries-1:0] updated_q;
  logic         [   Entries-1:0] rc_data_q;
  logic         [     AGE_W-1:0] age_q           [   Entries];
  logic         [   Entries-1:0] timed_out_q;

  // Merged socket reads
  logic         [   WAITERS-1:0] waiter_valid_q;
  logic         [  WAITER_W-1:0] waiter_next_q   [   WAITERS];

  // Per-entry views
  logic         [   Entries-1:0] is_req;
  logic         [   Entries-1:0] is_wb_range;
  logic         [   Entries-1:0] mergeable;
  logic         [   Entries-1:0] final_invalid;
  logic         [   Entries-1:0] next_req_q;
  logic         [   Entries-1:0] installed_q;
  logic         [   Entries-1:0] release_line;
  logic         [   Entries-1:0] cmp_last;

  // Signals between the tracker's stages
  rld_ctx_e                      bubble_ctx;
  logic                          bubble_free;
  logic         [   Entries-1:0] bubble_onehot;
  logic                          bubble_poll;
  logic                          bubble_rld;
  logic                          bubble_update;
  logic                          bubble_work;
  logic         [      CtxW-1:0] ctx_out_data;
  logic                          ctx_out_valid;
  logic         [LOOK_SLOTS-1:0] look_bound;
  logic                          look_done;
  idx_t                          look_entry      [LOOK_SLOTS];
  logic                          look_find;
  logic                          look_hit;
  logic                          look_installed;
  logic                          look_ok;
  logic                          look_open;
  logic         [   Entries-1:0] promote_vec;
  logic                          res_is_wb;
  item_t                         res_item_q;
  logic                          res_link;
  logic         [   Entries-1:0] res_match_q;
  logic                          res_new;
  idx_t                          res_new_idx;
  dir_op_e                       res_rld_kind;
  logic                          res_rld_op;
  logic                          res_valid_q;
  logic                          rld_free;
  logic                          rr_full_q;
  logic                          rr_hit_q;
  rld_ctx_e                      rr_kind_q;
  logic                          rr_marked_q;
  logic                          rr_empty_q;
  logic                          rr_unknown_q;
  logic         [   Entries-1:0] rr_vec;
  logic         [   VictimW-1:0] victim_data;
  logic                          victim_pop;
  logic                          victim_push;
  logic                          victim_valid;
  logic                          pkt_load_ok;
  logic                          pkt_valid_q;
  idx_t                          probe_idx;
  logic                          probe_inv;
  logic                          probe_lend;
  logic                          probe_park;
  parked_t                       probe_parked;
  logic         [   Entries-1:0] req_chain;
  logic                          res_created;
  logic                          res_fast;
  logic                          res_is_evict;
  logic                          res_merge;
  logic                          res_probe;
  logic                          res_req;
  logic                          res_victim_flag;
  logic                          res_victim_new;
  idx_t                          tail_idx;
  logic         [   Entries-1:0] tail_vec;
  logic         [   Entries-1:0] wb_match;
  logic                          event_read_q;
  idx_t                          fast_idx;
  logic                          rsp_fast;
  // The release fields of a received packet concern only the packet layer
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_t                          rsp_pkt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   Entries-1:0] rsp_vec;
  logic                          send_fire;
  logic         [   Entries-1:0] send_onehot;

  // Entry state seen by the stages
  bnc_rrt_view_if #(
      .ENTRIES(Entries),
      .IDX_W  (IdxW)
  ) view ();

  assign view.valid_q = valid_q;
  assign view.state_q = state_q;
  assign view.kind_q = kind_q;
  assign view.op_q = op_q;
  assign view.line_q = line_q;
  assign view.home_q = home_q;
  assign view.next_q = next_q;
  assign view.has_prev_q = has_prev_q;
  assign view.has_next_q = has_next_q;
  assign view.token_q = token_q;
  assign view.rld_todo_q = rld_todo_q;
  assign view.rld_pending_q = rld_pending_q;
  assign view.full_retry_q = full_retry_q;
  assign view.way_ok_q = way_ok_q;
  assign view.rld_hit_q = rld_hit_q;
  assign view.inv_q = inv_q;
  assign view.grant_m_q = grant_m_q;
  assign view.buf_held_q = buf_held_q;
  assign view.buffer_q = buffer_q;
  assign view.park_q = park_q;
  assign view.updated_q = updated_q;
  assign view.is_req = is_req;
  assign view.is_wb_range = is_wb_range;
  assign view.mergeable = mergeable;
  assign view.final_invalid = final_invalid;
  assign view.installed_q = installed_q;
  assign view.release_line = release_line;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      is_wb_range[e] = (e >= WbBase);
      is_req[e] = valid_q[e] && (kind_q[e] == KIND_REQ);
      // The busy mark stays only for a request entry that follows on the line
      release_line[e] = !has_next_q[e] || !next_req_q[e];
      final_invalid[e] = (inv_q[e] && (op_q[e] == REQ_RD_SHARED)) || error_q[e];
      mergeable[e] = is_req[e] && (op_q[e] == REQ_RD_SHARED) && !inv_q[e] &&
          (state_q[e] inside {ST_WAIT, ST_SEND, ST_GRANT});
    end
  end

  // ---------------------------------------------------------------------
  // Free entry, writeback slot and waiter picks, made a cycle early
  // ---------------------------------------------------------------------

  logic [RRT_ENTRIES-1:0] req_avail;
  logic                   req_cand_found;
  // Picks use the index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RRT_ENTRIES-1:0] req_cand_onehot;
  logic [    ReqIdxW-1:0] req_cand_index;
  logic                   req_pick_valid_q;
  logic [    ReqIdxW-1:0] req_pick_q;

  logic [ WB_ENTRIES-1:0] wb_avail;
  logic                   wb_cand_found;
  logic [ WB_ENTRIES-1:0] wb_cand_onehot;
  logic [     WbIdxW-1:0] wb_cand_index;
  logic                   wb_pick_valid_q;
  logic [     WbIdxW-1:0] wb_pick_q;

  logic [    WAITERS-1:0] waiter_avail;
  logic                   waiter_cand_found;
  logic [    WAITERS-1:0] waiter_cand_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   WAITER_W-1:0] waiter_cand_index;
  logic                   waiter_pick_valid_q;
  logic [   WAITER_W-1:0] waiter_pick_q;

  logic                   res_take_wb;

  // Skip the current pick, since the resolve stage may be taking it now
  always_comb begin
    for (int e = 0; e < RRT_ENTRIES; e++) begin
      req_avail[e] = !valid_q[e] && !(req_pick_valid_q && (req_pick_q == ReqIdxW'(e)));
    end
    for (int w = 0; w < WB_ENTRIES; w++) begin
      wb_avail[w] = !valid_q[WbBase+w] &&
          !(res_take_wb && wb_pick_valid_q && (wb_pick_q == WbIdxW'(w)));
    end
    for (int w = 0; w < WAITERS; w++) begin
      waiter_avail[w] = !waiter_valid_q[w] &&
          !(waiter_pick_valid_q && (waiter_pick_q == WAITER_W'(w)));
    end
  end

  bnc_ffs #(
      .N(RRT_ENTRIES)
  ) u_req_pick (
      .request(req_avail),
      .found  (req_cand_found),
      .onehot (req_cand_onehot),
      .index  (req_cand_index)
  );

  bnc_ffs #(
      .N(WB_ENTRIES)
  ) u_wb_pick (
      .request(wb_avail),
      .found  (wb_cand_found),
      .onehot (wb_cand_onehot),
      .index  (wb_cand_index)
  );

  bnc_ffs #(
      .N(WAITERS)
  ) u_waiter_pick (
      .request(waiter_avail),
      .found  (waiter_cand_found),
      .onehot (waiter_cand_onehot),
      .index  (waiter_cand_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pick_valid_q    <= 1'b0;
      req_pick_q          <= '0;
      wb_pick_valid_q     <= 1'b0;
      wb_pick_q           <= '0;
      waiter_pick_valid_q <= 1'b0;
      waiter_pick_q       <= '0;
    end else begin
      req_pick_valid_q    <= req_cand_found;
      req_pick_q          <= req_cand_index;
      wb_pick_valid_q     <= wb_cand_found || (wb_pick_valid_q && !res_take_wb);
      wb_pick_q           <= (wb_pick_valid_q && !res_take_wb) ? wb_pick_q : wb_cand_index;
      waiter_pick_valid_q <= waiter_cand_found;
      waiter_pick_q       <= waiter_cand_index;
    end
  end

  // ---------------------------------------------------------------------
  // Recall tokens: free writeback slots not yet promised
  // ---------------------------------------------------------------------

  logic [TokenW-1:0] tokens_q;
  logic              token_take_res;
  logic              token_take_bubble;
  logic              token_take_wb;
  logic              token_take_look;
  logic              token_return_rld;
  logic              token_return_free;
  logic              token_return_victim;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_q <= TokenW'(WB_ENTRIES);
    end else begin
      tokens_q <= tokens_q + TokenW'(token_return_rld) + TokenW'(token_return_free) +
          TokenW'(token_return_victim) - TokenW'(token_take_res) - TokenW'(token_take_bubble) -
          TokenW'(token_take_wb) - TokenW'(token_take_look);
    end
  end

  // ---------------------------------------------------------------------
  // Pool reservations kept for requests
  // ---------------------------------------------------------------------

  logic [STOCK_W-1:0] stock_q;
  logic               stock_use;
  logic               stock_refill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stock_q <= '0;
    end else begin
      stock_q <= stock_q + STOCK_W'(stock_refill) - STOCK_W'(stock_use);
    end
  end

  // Tracker directory port
  bnc_rrt_dirq #(
      .RRT_ENTRIES(RRT_ENTRIES),
      .IDX_W(IdxW)
  ) u_dirq (
      .clk(clk),
      .rst_n(rst_n),
      .look(look),
      .rld(rld),
      .view(view),
      .bubble_ctx(bubble_ctx),
      .bubble_free(bubble_free),
      .bubble_onehot(bubble_onehot),
      .bubble_poll(bubble_poll),
      .bubble_rld(bubble_rld),
      .bubble_update(bubble_update),
      .bubble_work(bubble_work),
      .ctx_out_data(ctx_out_data),
      .ctx_out_valid(ctx_out_valid),
      .look_bound(look_bound),
      .look_done(look_done),
      .look_entry(look_entry),
      .look_find(look_find),
      .look_hit(look_hit),
      .look_installed(look_installed),
      .look_ok(look_ok),
      .look_open(look_open),
      .promote_vec(promote_vec),
      .res_is_wb(res_is_wb),
      .res_item_q(res_item_q),
      .res_link(res_link),
      .res_match_q(res_match_q),
      .res_new(res_new),
      .res_new_idx(res_new_idx),
      .res_rld_kind(res_rld_kind),
      .res_rld_op(res_rld_op),
      .res_valid_q(res_valid_q),
      .rld_free(rld_free),
      .rr_full_q(rr_full_q),
      .rr_hit_q(rr_hit_q),
      .rr_kind_q(rr_kind_q),
      .rr_marked_q(rr_marked_q),
      .rr_unknown_q(rr_unknown_q),
      .rr_vec(rr_vec),
      .token_return_free(token_return_free),
      .token_return_rld(token_return_rld),
      .token_take_bubble(token_take_bubble),
      .token_take_look(token_take_look),
      .tokens_q(tokens_q),
      .victim_data(victim_data),
      .victim_pop(victim_pop),
      .victim_push(victim_push),
      .victim_valid(victim_valid)
  );

  // Register whether the answered way is empty, beside the port's own result
  always_ff @(posedge clk) begin
    rr_empty_q <= rld.rsp_state[$bits(rld_perm_e)-1:0] == RLD_INVALID;
  end

  // Tracker CAM and resolve stages
  bnc_rrt_res #(
      .RRT_ENTRIES(RRT_ENTRIES),
      .IDX_W(IdxW)
  ) u_res (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fab_req(fab_req),
      .probe(probe),
      .req(req),
      .view(view),
      .bubble_work(bubble_work),
      .look_done(look_done),
      .look_find(look_find),
      .look_ok(look_ok),
      .pkt_load_ok(pkt_load_ok),
      .pkt_valid_q(pkt_valid_q),
      .probe_idx(probe_idx),
      .probe_inv(probe_inv),
      .probe_lend(probe_lend),
      .probe_park(probe_park),
      .probe_parked(probe_parked),
      .req_cand_found(req_cand_found),
      .req_chain(req_chain),
      .req_pick_q(req_pick_q),
      .res_created(res_created),
      .res_fast(res_fast),
      .res_is_evict(res_is_evict),
      .res_is_wb(res_is_wb),
      .res_item_q(res_item_q),
      .res_link(res_link),
      .res_match_q(res_match_q),
      .res_merge(res_merge),
      .res_new(res_new),
      .res_new_idx(res_new_idx),
      .res_probe(res_probe),
      .res_req(res_req),
      .res_rld_kind(res_rld_kind),
      .res_rld_op(res_rld_op),
      .res_take_wb(res_take_wb),
      .res_valid_q(res_valid_q),
      .res_victim_flag(res_victim_flag),
      .res_victim_new(res_victim_new),
      .rld_free(rld_free),
      .stock_q(stock_q),
      .tail_idx(tail_idx),
      .tail_vec(tail_vec),
      .token_return_victim(token_return_victim),
      .token_take_res(token_take_res),
      .token_take_wb(token_take_wb),
      .tokens_q(tokens_q),
      .victim_data(victim_data),
      .victim_pop(victim_pop),
      .victim_push(victim_push),
      .victim_valid(victim_valid),
      .waiter_pick_valid_q(waiter_pick_valid_q),
      .wb_match(wb_match),
      .wb_pick_q(wb_pick_q)
  );

  // Tracker fabric packets
  bnc_rrt_send #(
      .RRT_ENTRIES(RRT_ENTRIES),
      .IDX_W(IdxW)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fab_req(fab_req),
      .fab_rsp(fab_rsp),
      .lb(lb),
      .rld(rld),
      .view(view),
      .ctx_out_data(ctx_out_data),
      .ctx_out_valid(ctx_out_valid),
      .event_read_q(event_read_q),
      .fast_idx(fast_idx),
      .look_bound(look_bound),
      .look_entry(look_entry),
      .look_hit(look_hit),
      .pkt_load_ok(pkt_load_ok),
      .pkt_valid_q(pkt_valid_q),
      .res_fast(res_fast),
      .res_item_q(res_item_q),
      .res_new_idx(res_new_idx),
      .res_req(res_req),
      .rsp_fast(rsp_fast),
      .rsp_pkt_q(rsp_pkt_q),
      .rsp_vec(rsp_vec),
      .send_fire(send_fire),
      .send_onehot(send_onehot),
      .stock_q(stock_q),
      .stock_use(stock_use)
  );

  // ---------------------------------------------------------------------
  // Socket completions and merged reads
  // ---------------------------------------------------------------------

  logic [Entries-1:0] cmp_onehot;
  logic               cmp_fire;
  logic [Entries-1:0] sent_vec;

  bnc_rrt_cmp #(
      .ENTRIES(Entries),
      .IDX_W  (IdxW)
  ) u_cmp (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid_q       (valid_q),
      .state_q       (state_q),
      .op_q          (op_q),
      .line_q        (line_q),
      .tag_q         (tag_q),
      .buffer_q      (buffer_q),
      .own_done_q    (own_done_q),
      .wl_any_q      (wl_any_q),
      .wl_head_q     (wl_head_q),
      .cmp_last      (cmp_last),
      .buf_held_q    (buf_held_q),
      .cmp_out_q     (cmp_out_q),
      .wb_cmp_q      (wb_cmp_q),
      .error_q       (error_q),
      .final_invalid (final_invalid),
      .grant_m_q     (grant_m_q),
      .inv_q         (inv_q),
      .res_merge     (res_merge),
      .waiter_pick_q (waiter_pick_q),
      .merge_tag     (res_item_q.tag),
      .tail_wl_any   (wl_any_q[tail_idx]),
      .tail_wl_tail  (wl_tail_q[tail_idx]),
      .cmp           (cmp),
      .cmp_fire      (cmp_fire),
      .cmp_onehot    (cmp_onehot),
      .sent_vec      (sent_vec),
      .waiter_valid_q(waiter_valid_q),
      .waiter_next_q (waiter_next_q)
  );

  // ---------------------------------------------------------------------
  // Side ports: parked release, recalls, pool and timeout
  // ---------------------------------------------------------------------

  logic               release_fire;
  logic [Entries-1:0] release_onehot;
  logic [Entries-1:0] served_vec;
  logic [Entries-1:0] rc_reserve_vec;
  logic [Entries-1:0] rc_alloc_vec;
  logic [Entries-1:0] rc_snoop_vec;
  logic [Entries-1:0] rc_rsp_vec;
  logic [Entries-1:0] free_vec;
  logic               age_tick;
  logic               timeout_found;
  logic [Entries-1:0] timeout_onehot;

  bnc_rrt_side #(
      .ENTRIES(Entries),
      .WB_BASE(WbBase),
      .IDX_W  (IdxW)
  ) u_side (
      .clk           (clk),
      .rst_n         (rst_n),
      .node_id       (cfg.node_id),
      .valid_q       (valid_q),
      .state_q       (state_q),
      .kind_q        (kind_q),
      .park_q        (park_q),
      .parked_q      (parked_q),
      .line_q        (line_q),
      .buffer_q      (buffer_q),
      .buf_held_q    (buf_held_q),
      .lent_q        (lent_q),
      .served_q      (served_q),
      .is_req        (is_req),
      .age_q         (age_q),
      .timed_out_q   (timed_out_q),
      .stock_low     (rst_n && (stock_q < STOCK_W'(STOCK)) && !stock_use),
      .release_valid (probe.release_valid),
      .release_ready (probe.release_ready),
      .release_hdr   (probe.release_hdr),
      .served_valid  (probe.served_valid),
      .served_line   (probe.served_line),
      .recall        (recall),
      .lb            (lb),
      .err           (err),
      .release_fire  (release_fire),
      .release_onehot(release_onehot),
      .served_vec    (served_vec),
      .rc_reserve_vec(rc_reserve_vec),
      .rc_alloc_vec  (rc_alloc_vec),
      .rc_snoop_vec  (rc_snoop_vec),
      .rc_rsp_vec    (rc_rsp_vec),
      .free_vec      (free_vec),
      .stock_refill  (stock_refill),
      .age_tick      (age_tick),
      .timeout_found (timeout_found),
      .timeout_onehot(timeout_onehot)
  );

  always_comb begin
    err.event_pulse = '0;
    err.event_pulse[int'(EV_REMOTE_READ)] = event_read_q;
  end

  // ---------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------

  entry_open_t               open_data;
  entry_rsp_t                rsp_data;

  // A writeback that finds a recall of its line is completed at once and
  // follows the recall, because the recall's snoop may already be past the
  // socket's writeback
  logic                      follow_recall;
  logic                      recall_answered;
  logic        [Entries-1:0] follow_vec;
  logic        [Entries-1:0] recall_vec;
  logic        [Entries-1:0] answered_vec;

  // Read the tail's flags by its one-hot vector
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      recall_vec[e]   = kind_q[e] == KIND_RECALL;
      answered_vec[e] = rc_rsp_vec[e] && (state_q[e] == ST_RC_RSP);
    end
  end

  assign follow_recall   = res_new && res_is_wb && res_link && |(tail_vec & recall_vec);
  assign recall_answered = |(tail_vec & answered_vec);

  // Pass a recall's answer to the writeback that follows it
  always_comb begin
    follow_vec = '0;
    for (int e = 0; e < Entries; e++) begin
      if (rc_rsp_vec[e] && (state_q[e] == ST_RC_RSP) && has_next_q[e]) begin
        follow_vec[next_q[e]] = 1'b1;
      end
    end
  end

  // Build the contents of a new entry
  always_comb begin
    open_data = '0;
    open_data.line = res_item_q.line;
    open_data.home = res_item_q.home;
    open_data.tag = res_item_q.tag;
    open_data.buffer = res_item_q.buffer;
    open_data.has_prev = res_link;
    open_data.token = token_take_res;
    open_data.rld_pending = (res_rld_op && ((res_rld_kind == DIR_ALLOCATE) || res_is_wb)) ||
        (look_open && look_find && !look_done);
    open_data.way_ok = look_open && look_find && look_done && look_ok;
    open_data.rld_hit = look_open && look_find && look_done && look_hit;
    open_data.installed = look_open && look_find && look_done && look_installed;
    open_data.buf_held = res_new && res_is_wb;
    open_data.follow = follow_recall;
    open_data.wb_cmp = follow_recall;
    open_data.follow_data = recall_answered ? recall.rsp_has_data : |(tail_vec & rc_data_q);
    if (res_victim_new) begin
      open_data.kind  = KIND_RECALL;
      open_data.state = ST_RC_RESERVE;
      open_data.op    = REQ_RD_OWN;
    end else begin
      case (res_item_q.opcode)
        SL_RD_SHARED: open_data.op = REQ_RD_SHARED;
        SL_UPGRADE:   open_data.op = REQ_UPGRADE;
        default:      open_data.op = REQ_RD_OWN;
      endcase
      if (res_is_wb) begin
        open_data.kind = KIND_WB;
      end else if (res_is_evict) begin
        open_data.kind = KIND_EVICT;
      end else begin
        open_data.kind = KIND_REQ;
      end
      if (res_link) begin
        open_data.state = ST_WAIT;
      end else begin
        open_data.rld_todo = (look_open && look_find) ? (look_done && !look_ok) : !res_rld_op;
        if (res_is_wb) begin
          open_data.state = ST_WB_CHECK;
        end else if (res_is_evict) begin
          open_data.state  = ST_EVICT;
          open_data.wb_cmp = 1'b1;
        end else begin
          open_data.state = res_fast ? ST_GRANT : ST_SEND;
        end
      end
    end
  end

  always_comb begin
    rsp_data.opcode   = rsp_pkt_q.hdr.opcode;
    rsp_data.ack_cnt  = rsp_pkt_q.hdr.ack_cnt;
    rsp_data.stale    = rsp_pkt_q.hdr.stale;
    rsp_data.has_data = rsp_pkt_q.has_data;
    rsp_data.buffer   = rsp_pkt_q.buffer;
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    bnc_rrt_entry #(
        .IDX_W(IdxW)
    ) u_entry (
        .clk              (clk),
        .rst_n            (rst_n),
        .open             (res_created && (res_new_idx == idx_t'(e))),
        .open_data        (open_data),
        .link             (res_link && tail_vec[e]),
        .link_idx         (res_new_idx),
        .link_req         (res_new),
        .merge            (res_merge && tail_vec[e]),
        .waiter_pick      (waiter_pick_q),
        .promote          (promote_vec[e]),
        .mark_inv         (res_probe && probe_inv && req_chain[e]),
        .park             (probe_park && (probe_idx == idx_t'(e))),
        .parked           (probe_parked),
        .lend             (probe_lend && (probe_idx == idx_t'(e))),
        .victimize        (res_victim_flag && wb_match[e] && (kind_q[e] == KIND_WB)),
        .bubble           (bubble_onehot[e]),
        .bubble_update    (bubble_update),
        .bubble_rld       (bubble_rld),
        .bubble_rld_result(bubble_ctx != CTX_NONE),
        .bubble_poll      (bubble_poll),
        .bubble_free      (bubble_free),
        .rr               (rr_vec[e]),
        .rr_kind          (rr_kind_q),
        .rr_full          (rr_full_q),
        .rr_hit           (rr_hit_q),
        .rr_unknown       (rr_unknown_q),
        .rr_marked        (rr_marked_q),
        .rr_empty         (rr_empty_q),
        .rsp              (rsp_vec[e]),
        .rsp_data         (rsp_data),
        .served           (served_vec[e]),
        .send             ((send_fire && send_onehot[e]) || (rsp_fast && (fast_idx == idx_t'(e)))),
        .cmp_issue        (cmp_fire && cmp_onehot[e]),
        .waiter_next      (waiter_next_q[wl_head_q[e]]),
        .sent             (sent_vec[e]),
        .rc_reserved      (rc_reserve_vec[e]),
        .rc_alloc         (rc_alloc_vec[e]),
        .alloc_id         (lb.alloc_id),
        .rc_snooped       (rc_snoop_vec[e]),
        .rc_rsp           (rc_rsp_vec[e]),
        .rc_rsp_data      (recall.rsp_has_data),
        .follow_set       (follow_vec[e]),
        .follow_set_data  (recall.rsp_has_data),
        .buf_freed        (free_vec[e]),
        .released         (release_fire && release_onehot[e]),
        .age_tick         (age_tick),
        .timeout_logged   (timeout_found && timeout_onehot[e]),
        .valid_q          (valid_q[e]),
        .state_q          (state_q[e]),
        .kind_q           (kind_q[e]),
        .op_q             (op_q[e]),
        .line_q           (line_q[e]),
        .home_q           (home_q[e]),
        .tag_q            (tag_q[e]),
        .next_q           (next_q[e]),
        .has_prev_q       (has_prev_q[e]),
        .has_next_q       (has_next_q[e]),
        .next_req_q       (next_req_q[e]),
        .token_q          (token_q[e]),
        .rld_todo_q       (rld_todo_q[e]),
        .rld_pending_q    (rld_pending_q[e]),
        .full_retry_q     (full_retry_q[e]),
        .way_ok_q         (way_ok_q[e]),
        .rld_hit_q        (rld_hit_q[e]),
        .installed_q      (installed_q[e]),
        .inv_q            (inv_q[e]),
        .grant_m_q        (grant_m_q[e]),
        .error_q          (error_q[e]),
        .buf_held_q       (buf_held_q[e]),
        .buffer_q         (buffer_q[e]),
        .own_done_q       (own_done_q[e]),
        .wl_any_q         (wl_any_q[e]),
        .wl_head_q        (wl_head_q[e]),
        .wl_tail_q        (wl_tail_q[e]),
        .cmp_out_q        (cmp_out_q[e]),
        .park_q           (park_q[e]),
        .parked_q         (parked_q[e]),
        .served_q         (served_q[e]),
        .wb_cmp_q         (wb_cmp_q[e]),
        .lent_q           (lent_q[e]),
        .updated_q        (updated_q[e]),
        .age_q            (age_q[e]),
        .timed_out_q      (timed_out_q[e]),
        .rc_data_q        (rc_data_q[e]),
        .cmp_last         (cmp_last[e])
    );
  end

endmodule
