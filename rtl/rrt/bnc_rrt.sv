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

  typedef probe.probe_result_e probe_result_e;
  localparam probe_result_e ProbeMiss = probe_result_e'(0);
  localparam probe_result_e ProbeParked = probe_result_e'(1);
  localparam probe_result_e ProbeWriteback = probe_result_e'(2);
  localparam probe_result_e ProbeInvMarked = probe_result_e'(3);
  localparam probe_result_e ProbeRetry = probe_result_e'(4);

  typedef logic [IdxW-1:0] idx_t;

  // CAM and resolve stage item
  typedef struct packed {
    item_kind_e kind;
    line_addr_t line;
    sl_op_e     opcode;
    sl_tag_t    tag;
    node_t      home;
    lb_id_t     buffer;
    fab_hdr_t   hdr;
  } item_t;

  // ---------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------

  logic         [  Entries-1:0] valid_q;
  entry_state_e                 state_q            [Entries];
  entry_kind_e                  kind_q             [Entries];
  req_op_e                      op_q               [Entries];
  line_addr_t                   line_q             [Entries];
  node_t                        home_q             [Entries];
  sl_tag_t                      tag_q              [Entries];
  idx_t                         next_q             [Entries];
  logic         [  Entries-1:0] has_prev_q;
  logic         [  Entries-1:0] has_next_q;
  logic         [  Entries-1:0] token_q;
  logic         [  Entries-1:0] rld_todo_q;
  logic         [  Entries-1:0] rld_pending_q;
  logic         [  Entries-1:0] full_retry_q;
  logic         [  Entries-1:0] way_ok_q;
  logic         [  Entries-1:0] rld_hit_q;
  logic         [  Entries-1:0] inv_q;
  logic         [  Entries-1:0] grant_m_q;
  logic         [  Entries-1:0] error_q;
  logic         [  Entries-1:0] buf_held_q;
  lb_id_t                       buffer_q           [Entries];
  logic         [  Entries-1:0] own_done_q;
  logic         [  Entries-1:0] wl_any_q;
  logic         [ WAITER_W-1:0] wl_head_q          [Entries];
  logic         [ WAITER_W-1:0] wl_tail_q          [Entries];
  logic         [CMP_OUT_W-1:0] cmp_out_q          [Entries];
  logic         [  Entries-1:0] park_q;
  parked_t                      parked_q           [Entries];
  logic         [  Entries-1:0] served_q;
  logic         [  Entries-1:0] wb_cmp_q;
  logic         [  Entries-1:0] lent_q;
  logic         [  Entries-1:0] updated_q;
  logic         [  Entries-1:0] rc_data_q;
  logic         [    AGE_W-1:0] age_q              [Entries];
  logic         [  Entries-1:0] timed_out_q;

  // Merged socket reads
  logic         [  WAITERS-1:0] waiter_valid_q;
  logic         [ WAITER_W-1:0] waiter_next_q      [WAITERS];

  // Per-entry views
  logic         [  Entries-1:0] is_req;
  logic         [  Entries-1:0] is_wb_range;
  logic         [  Entries-1:0] mergeable;
  logic         [  Entries-1:0] want_send;
  logic         [  Entries-1:0] want_bubble_free;
  logic         [  Entries-1:0] want_bubble_update;
  logic         [  Entries-1:0] want_bubble_rld;
  logic         [  Entries-1:0] want_bubble_poll;
  logic         [  Entries-1:0] final_invalid;
  logic         [  Entries-1:0] next_req_q;
  logic         [  Entries-1:0] installed_q;
  logic         [  Entries-1:0] release_line;
  logic         [  Entries-1:0] cmp_last;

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

  // ---------------------------------------------------------------------
  // Remote-line directory context and victims
  // ---------------------------------------------------------------------

  logic                ctx_push;
  rld_ctx_e            ctx_push_kind;
  idx_t                ctx_push_idx;
  logic                ctx_in_ready;
  logic                ctx_out_valid;
  logic     [CtxW-1:0] ctx_out_data;
  // The context queue is as deep as the directory pipeline can hold, and the
  // victim queue holds at most one victim per recall token, so neither count
  // is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     4:0] ctx_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                rld_room;

  bnc_fifo #(
      .WIDTH(CtxW),
      .DEPTH(16)
  ) u_rld_ctx (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_push),
      .in_ready (ctx_in_ready),
      .in_data  ({ctx_push_kind, ctx_push_idx}),
      .out_valid(ctx_out_valid),
      .out_ready(rld.rsp_valid),
      .out_data (ctx_out_data),
      .count    (ctx_count)
  );

  assign rld_room = rld.req_ready && ctx_in_ready;

  logic                        rr_valid_q;
  rld_ctx_e                    rr_kind_q;
  idx_t                        rr_idx_q;
  logic                        rr_hit_q;
  logic                        rr_unknown_q;
  logic                        rr_marked_q;
  logic                        rr_victim_q;
  line_addr_t                  rr_victim_line_q;
  node_t                       rr_victim_home_q;
  logic                        rr_full_q;
  logic       [   Entries-1:0] rr_vec;

  // ---------------------------------------------------------------------
  // Early lookups
  // ---------------------------------------------------------------------

  // An early lookup has the directory port first, so that its answer is back
  // by the time the request could be sent
  logic                        look_issue;
  line_addr_t                  look_issue_line;
  logic       [    LOOK_W-1:0] look_issue_slot;
  logic                        rld_free;
  logic                        look_rr;
  logic       [    LOOK_W-1:0] look_rr_slot;
  logic                        stale_valid;
  logic                        look_open;
  logic                        look_find;
  logic                        look_done;
  logic                        look_ok;
  logic                        look_hit;
  logic                        look_installed;
  logic       [LOOK_SLOTS-1:0] look_bound;
  idx_t                        look_entry       [LOOK_SLOTS];
  logic                        clean_valid;
  dir_op_e                     clean_op;
  line_addr_t                  clean_line;
  logic                        clean_take;
  item_t                       res_item_q;
  logic                        res_valid_q;
  logic                        res_new;
  logic                        res_link;
  logic                        res_rld_op;
  logic                        bubble_rld_op;
  idx_t                        res_new_idx;

  assign rld_free = rld_room && !look_issue;
  assign look_rr = rr_valid_q && (rr_kind_q == CTX_LOOK);
  assign look_rr_slot = LOOK_W'(rr_idx_q);
  assign token_take_look = look_issue;
  assign look_open = res_new && !res_link && (res_item_q.kind == ITEM_REQ) &&
      (res_item_q.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE});
  assign clean_take = clean_valid && rld_free && !res_rld_op && !bubble_rld_op;
  assign stale_valid = rld.req_valid && rld_room && !look_issue && !clean_take &&
      (rld.req_op inside {DIR_UPDATE, DIR_CLEAR, DIR_UNMARK});

  bnc_rrt_look #(
      .IDX_W(IdxW)
  ) u_look (
      .clk           (clk),
      .rst_n         (rst_n),
      .look          (look),
      .port_free     (rld_room),
      .token_free    (tokens_q > TokenW'(2)),
      .issue         (look_issue),
      .issue_line    (look_issue_line),
      .issue_slot    (look_issue_slot),
      .rr_valid      (look_rr),
      .rr_slot       (look_rr_slot),
      .rr_hit        (rr_hit_q),
      .rr_unknown    (rr_unknown_q),
      .rr_marked     (rr_marked_q),
      .rr_full       (rr_full_q),
      .stale_valid   (stale_valid),
      .stale_line    (rld.req_line),
      .res_req       (res_valid_q && (res_item_q.kind == ITEM_REQ)),
      .res_line      (res_item_q.line),
      .res_tag       (res_item_q.tag),
      .res_open      (look_open),
      .res_idx       (res_new_idx),
      .find_valid    (look_find),
      .find_done     (look_done),
      .find_ok       (look_ok),
      .find_hit      (look_hit),
      .find_installed(look_installed),
      .bound_q       (look_bound),
      .entry_q       (look_entry),
      .clean_valid   (clean_valid),
      .clean_op      (clean_op),
      .clean_line    (clean_line),
      .clean_take    (clean_take)
  );

  // Register the response with its context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_valid_q <= 1'b0;
    end else begin
      rr_valid_q <= rld.rsp_valid && ctx_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    {rr_kind_q, rr_idx_q} <= ctx_out_data;
    rr_hit_q              <= rld.rsp_hit;
    rr_unknown_q          <= rld.rsp_unknown;
    rr_marked_q           <= rld.rsp_marked;
    rr_victim_q           <= rld.rsp_victim_valid;
    rr_victim_line_q      <= rld.rsp_victim_line;
    rr_victim_home_q      <= node_t'(rld.rsp_victim_state >> 2);
    rr_full_q             <= rld.rsp_full;
  end

  // A lookup's result goes to the entry that took it over, if any
  always_comb begin
    rr_vec = '0;
    if (look_rr) begin
      if (look_bound[look_rr_slot]) begin
        rr_vec[look_entry[look_rr_slot]] = 1'b1;
      end
    end else if (rr_valid_q && (rr_kind_q != CTX_NONE)) begin
      rr_vec[rr_idx_q] = 1'b1;
    end
  end

  // A victim holds its entry's recall token until it owns a slot
  logic               victim_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               victim_in_ready;
  logic               victim_valid;
  logic               victim_pop;
  logic [VictimW-1:0] victim_data;
  logic [        4:0] victim_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign victim_push = rr_valid_q && (rr_kind_q inside {CTX_ALLOCATE, CTX_LOOK}) && rr_victim_q &&
      !rr_full_q;

  bnc_fifo #(
      .WIDTH(VictimW),
      .DEPTH(WB_ENTRIES)
  ) u_victims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (victim_push),
      .in_ready (victim_in_ready),
      .in_data  ({rr_victim_line_q, rr_victim_home_q}),
      .out_valid(victim_valid),
      .out_ready(victim_pop),
      .out_data (victim_data),
      .count    (victim_count)
  );

  // ---------------------------------------------------------------------
  // CAM stage
  // ---------------------------------------------------------------------

  item_t               cam_item;
  logic                cam_valid;
  logic                req_accept;
  logic                probe_accept;
  logic                bubble_forced;
  logic                req_fits;
  logic  [        2:0] starve_q;
  logic                bubble_work;

  logic  [Entries-1:0] match_q;
  logic                same_line_q;
  logic                res_created;
  idx_t                res_created_idx;
  logic                prev_created_q;
  idx_t                prev_created_idx_q;

  // Hold new items back for one cycle when bubble work has starved
  assign bubble_forced = bubble_work && (starve_q == 3'd4);

  // A writeback needs a slot, every other request a free entry
  always_comb begin
    if (req.opcode == SL_WB_MTOI) begin
      req_fits = (tokens_q >= TokenW'(2));
    end else begin
      req_fits = req_cand_found;
    end
  end

  assign victim_pop = victim_valid && !bubble_forced;
  assign probe_accept = rst_n && probe.probe_valid && !victim_valid && !bubble_forced;
  assign req.ready = rst_n && cfg.running && !victim_valid && !probe.probe_valid &&
      !bubble_forced && req_fits;
  assign req_accept = req.valid && req.ready;
  assign probe.probe_ready = probe_accept;
  assign token_take_wb = req_accept && (req.opcode == SL_WB_MTOI);

  always_comb begin
    cam_item  = '0;
    cam_valid = 1'b0;
    if (victim_pop) begin
      cam_valid     = 1'b1;
      cam_item.kind = ITEM_VICTIM;
      cam_item.line = victim_data[VictimW-1:NODE_W];
      cam_item.home = victim_data[NODE_W-1:0];
    end else if (probe_accept) begin
      cam_valid     = 1'b1;
      cam_item.kind = ITEM_PROBE;
      cam_item.line = line_of(probe.probe_hdr.addr);
      cam_item.hdr  = probe.probe_hdr;
    end else if (req_accept) begin
      cam_valid       = 1'b1;
      cam_item.kind   = ITEM_REQ;
      cam_item.line   = line_of(req.addr);
      cam_item.opcode = req.opcode;
      cam_item.tag    = req.tag;
      cam_item.home   = req.home;
      cam_item.buffer = req.buffer;
    end
  end

  bnc_rrt_cam #(
      .ENTRIES(Entries)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(cam_valid),
      .search_line (cam_item.line),
      .entry_valid (valid_q),
      .entry_line  (line_q),
      .match_q     (match_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q    <= 1'b0;
      same_line_q    <= 1'b0;
      prev_created_q <= 1'b0;
      starve_q       <= '0;
    end else begin
      res_valid_q    <= cam_valid;
      same_line_q    <= cam_valid && res_valid_q && (cam_item.line == res_item_q.line);
      prev_created_q <= res_created;
      if (!bubble_work || !res_valid_q) begin
        starve_q <= '0;
      end else if (starve_q != 3'd4) begin
        starve_q <= starve_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    res_item_q         <= cam_item;
    prev_created_idx_q <= res_created_idx;
  end

  // ---------------------------------------------------------------------
  // Resolve stage
  // ---------------------------------------------------------------------

  logic [Entries-1:0] match_eff;
  logic [Entries-1:0] tail_vec;
  logic               line_busy;
  idx_t               tail_idx;
  logic               tail_mergeable;
  logic [Entries-1:0] wb_match;
  logic [Entries-1:0] head_req_match;
  logic               head_req_hit;
  idx_t               head_req_idx;
  logic               wb_kind_hit;
  logic [Entries-1:0] req_chain;

  always_comb begin
    match_eff = match_q;
    if (same_line_q && prev_created_q) begin
      match_eff[prev_created_idx_q] = 1'b1;
    end
    match_eff = match_eff & valid_q;
    tail_vec = match_eff & ~has_next_q;
    line_busy = |match_eff;
    tail_idx = '0;
    head_req_hit = 1'b0;
    head_req_idx = '0;
    wb_kind_hit = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      wb_match[e] = match_eff[e] && is_wb_range[e];
      head_req_match[e] = match_eff[e] && is_req[e] && !has_prev_q[e];
      req_chain[e] = match_eff[e] && is_req[e];
      if (tail_vec[e]) begin
        tail_idx = tail_idx | idx_t'(e);
      end
      if (head_req_match[e]) begin
        head_req_hit = 1'b1;
        head_req_idx = head_req_idx | idx_t'(e);
      end
      if (wb_match[e] && kind_q[e] == KIND_WB) begin
        wb_kind_hit = 1'b1;
      end
    end
    tail_mergeable = mergeable[tail_idx];
  end

  // Decide what the item does
  logic    res_req;
  logic    res_merge;
  logic    res_is_read;
  logic    res_is_upgrade;
  logic    res_is_wb;
  logic    res_is_evict;
  dir_op_e res_rld_kind;
  logic    res_fast;
  logic    res_victim_new;
  logic    res_victim_flag;
  logic    pkt_load_ok;
  logic    pkt_valid_q;

  assign res_req = res_valid_q && (res_item_q.kind == ITEM_REQ);
  assign res_is_read = res_item_q.opcode inside {SL_RD_SHARED, SL_RD_OWN};
  assign res_is_upgrade = res_item_q.opcode == SL_UPGRADE;
  assign res_is_wb = res_item_q.opcode == SL_WB_MTOI;
  assign res_is_evict = !(res_is_read || res_is_upgrade || res_is_wb);
  assign pkt_load_ok = !pkt_valid_q || fab_req.ready;

  always_comb begin
    res_merge       = 1'b0;
    res_new         = 1'b0;
    res_link        = 1'b0;
    res_rld_op      = 1'b0;
    res_rld_kind    = DIR_ALLOCATE;
    res_fast        = 1'b0;
    res_victim_new  = 1'b0;
    res_victim_flag = 1'b0;
    res_take_wb     = 1'b0;
    token_take_res  = 1'b0;
    res_new_idx     = idx_t'(req_pick_q);
    if (res_req) begin
      if ((res_item_q.opcode == SL_RD_SHARED) && line_busy && tail_mergeable &&
          waiter_pick_valid_q) begin
        res_merge = 1'b1;
      end else begin
        res_new  = 1'b1;
        res_link = line_busy;
        if (res_is_wb) begin
          res_take_wb = 1'b1;
          res_new_idx = idx_t'(WbBase) + idx_t'(wb_pick_q);
        end
        if (!line_busy) begin
          if (res_is_wb || res_is_evict) begin
            res_rld_op   = rld_free;
            res_rld_kind = res_is_wb ? DIR_LOOKUP : DIR_CLEAR;
          end else if (look_find) begin
            // The early lookup has secured the way or is about to tell
            res_fast = look_done && look_ok && pkt_load_ok && (stock_q != '0);
          end else if (tokens_q != '0) begin
            token_take_res = 1'b1;
            res_rld_op     = rld_free;
          end
        end
      end
    end else if (res_valid_q && (res_item_q.kind == ITEM_VICTIM)) begin
      if (wb_kind_hit) begin
        res_victim_flag = 1'b1;
      end else begin
        res_victim_new = 1'b1;
        res_link       = line_busy;
        res_take_wb    = 1'b1;
        res_new_idx    = idx_t'(WbBase) + idx_t'(wb_pick_q);
      end
    end
  end

  assign res_created = res_new || res_victim_new;
  assign res_created_idx = res_new_idx;
  assign token_return_victim = res_victim_flag;

  // Probe answer
  probe_result_e probe_res;
  lb_id_t        probe_buffer;
  logic          probe_park;
  logic          probe_lend;
  logic          probe_inv;
  idx_t          probe_idx;
  logic          res_probe;
  logic          probe_is_inv;

  assign res_probe = res_valid_q && (res_item_q.kind == ITEM_PROBE);

  logic victim_busy;
  assign victim_busy = victim_push || victim_valid;

  // A writeback or recall entry of the line serves a forward from its data,
  // parks it until the recall brings the data, or asks for a retry while it
  // checks the directory. A finished one leaves the forward to the request
  // entries and the socket.
  logic wb_serves;
  logic wb_recalling;
  logic wb_checking;
  idx_t serve_idx;
  idx_t recall_idx;

  always_comb begin
    wb_serves    = 1'b0;
    wb_recalling = 1'b0;
    wb_checking  = 1'b0;
    serve_idx    = '0;
    recall_idx   = '0;
    for (int w = 0; w < WB_ENTRIES; w++) begin
      if (wb_match[WbBase+w]) begin
        if (buf_held_q[WbBase+w] &&
            (state_q[WbBase+w] inside {ST_WB_PUTM, ST_WB_ACK, ST_WB_SERVE, ST_WB_HOLD, ST_WB_END})) begin
          wb_serves = 1'b1;
          serve_idx = serve_idx | idx_t'(WbBase + w);
        end
        if (state_q[WbBase+w] inside {ST_RC_RESERVE, ST_RC_ALLOC, ST_RC_SNOOP, ST_RC_RSP}) begin
          wb_recalling = 1'b1;
          recall_idx   = recall_idx | idx_t'(WbBase + w);
        end
        if (state_q[WbBase+w] inside {ST_WAIT, ST_WB_CHECK}) begin
          wb_checking = 1'b1;
        end
      end
    end
  end
  assign probe_is_inv = res_item_q.hdr.opcode == F_INV;

  always_comb begin
    probe_res    = ProbeMiss;
    probe_buffer = '0;
    probe_park   = 1'b0;
    probe_lend   = 1'b0;
    probe_inv    = 1'b0;
    probe_idx    = head_req_idx;
    if (res_probe) begin
      if (probe_is_inv) begin
        // An Inv waits for a recall that is still snooping the socket's copy
        if (wb_recalling) begin
          probe_res = ProbeRetry;
        end else if (head_req_hit) begin
          probe_res = ProbeInvMarked;
          probe_inv = 1'b1;
        end
      end else if (wb_serves) begin
        probe_idx    = serve_idx;
        probe_res    = ProbeWriteback;
        probe_buffer = buffer_q[serve_idx];
        probe_lend   = 1'b1;
      end else if (wb_recalling) begin
        probe_idx = recall_idx;
        if (!park_q[recall_idx]) begin
          probe_res  = ProbeParked;
          probe_park = 1'b1;
        end else begin
          probe_res = ProbeRetry;
        end
      end else if (wb_checking) begin
        probe_res = ProbeRetry;
      end else if (victim_busy) begin
        // A victim that left the directory before the probe's mark may be this
        // line's, and its recall entry does not exist yet
        probe_res = ProbeRetry;
      end else if (head_req_hit && (state_q[head_req_idx] == ST_DONE)) begin
        // Every deferred response is sent, so the socket is snooped for it
        probe_res = ProbeMiss;
      end else if (head_req_hit) begin
        if (!park_q[head_req_idx] && (state_q[head_req_idx] != ST_RELEASE)) begin
          probe_res  = ProbeParked;
          probe_park = 1'b1;
        end else begin
          probe_res = ProbeRetry;
        end
      end
    end
  end

  logic          probe_result_valid_q;
  probe_result_e probe_result_q;
  lb_id_t        probe_buffer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_result_valid_q <= 1'b0;
    end else begin
      probe_result_valid_q <= res_probe;
    end
  end

  always_ff @(posedge clk) begin
    probe_result_q <= probe_res;
    probe_buffer_q <= probe_buffer;
  end

  assign probe.result_valid  = probe_result_valid_q;
  assign probe.result        = probe_result_q;
  assign probe.result_buffer = probe_buffer_q;
  assign probe.result_dirty  = probe_result_valid_q && (probe_result_q == ProbeWriteback);

  parked_t probe_parked;
  assign probe_parked = '{
          own: (res_item_q.hdr.opcode == F_FWD_RD_OWN),
          src: res_item_q.hdr.src,
          req_node: res_item_q.hdr.req_node,
          req_txn: res_item_q.hdr.req_txn,
          home_txn: res_item_q.hdr.home_txn,
          to_home: res_item_q.hdr.to_home
      };

  // ---------------------------------------------------------------------
  // Bubble work: releases, late directory operations and polls
  // ---------------------------------------------------------------------

  logic     [RETRY_TICK_W-1:0] retry_count_q;
  logic                        retry_tick;
  logic                        bubble;
  logic     [     Entries-1:0] bubble_any;
  logic                        bubble_found;
  logic     [     Entries-1:0] bubble_onehot;
  idx_t                        bubble_idx;
  logic                        bubble_free;
  logic                        bubble_update;
  logic                        bubble_rld;
  logic                        bubble_poll;
  dir_op_e                     bubble_rld_kind;
  rld_ctx_e                    bubble_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_count_q <= '0;
    end else begin
      retry_count_q <= retry_count_q + 1'b1;
    end
  end

  assign retry_tick = &retry_count_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_bubble_update[e] = is_req[e] && (state_q[e] == ST_DONE) && !has_prev_q[e] &&
          release_line[e] && !final_invalid[e] && !updated_q[e];
      want_bubble_free[e] = valid_q[e] && (state_q[e] == ST_DONE) && !has_prev_q[e] &&
          !want_bubble_update[e];
      want_bubble_rld[e] = valid_q[e] && rld_todo_q[e] && !rld_pending_q[e] &&
          (state_q[e] != ST_WB_HOLD) &&
          (!full_retry_q[e] || retry_tick) &&
          ((kind_q[e] != KIND_REQ) || token_q[e] || (tokens_q != '0));
      want_bubble_poll[e] = valid_q[e] && (state_q[e] == ST_WB_HOLD) && !rld_pending_q[e] &&
          retry_tick;
    end
    bubble_any = want_bubble_update | want_bubble_free | want_bubble_rld | want_bubble_poll;
  end

  assign bubble_work = |(want_bubble_update | want_bubble_free | want_bubble_rld);
  assign bubble = !res_valid_q;

  bnc_ffs #(
      .N(Entries)
  ) u_bubble_pick (
      .request(bubble_any),
      .found  (bubble_found),
      .onehot (bubble_onehot),
      .index  (bubble_idx)
  );

  always_comb begin
    bubble_free       = 1'b0;
    bubble_update     = 1'b0;
    bubble_rld        = 1'b0;
    bubble_poll       = 1'b0;
    bubble_rld_op     = 1'b0;
    bubble_rld_kind   = DIR_LOOKUP;
    bubble_ctx        = CTX_NONE;
    token_take_bubble = 1'b0;
    if (bubble && bubble_found) begin
      if (want_bubble_update[bubble_idx]) begin
        bubble_rld_kind = DIR_UPDATE;
        bubble_update   = rld_free;
      end else if (want_bubble_free[bubble_idx]) begin
        if (is_req[bubble_idx] && release_line[bubble_idx]) begin
          // A use-once entry removes only a line it installed itself, since an
          // earlier grant of the same line may still be held by the socket
          bubble_rld_kind = (final_invalid[bubble_idx] && installed_q[bubble_idx]) ?
              DIR_CLEAR : DIR_UNMARK;
          bubble_free = rld_free;
        end else begin
          bubble_free = 1'b1;
        end
        bubble_rld_op = bubble_free && is_req[bubble_idx] && release_line[bubble_idx];
      end else if (want_bubble_rld[bubble_idx]) begin
        bubble_rld = rld_free;
        if (kind_q[bubble_idx] == KIND_REQ) begin
          bubble_rld_kind   = DIR_ALLOCATE;
          bubble_ctx        = CTX_ALLOCATE;
          token_take_bubble = bubble_rld && !token_q[bubble_idx];
        end else if ((kind_q[bubble_idx] == KIND_WB) && (state_q[bubble_idx] == ST_WB_CHECK)) begin
          bubble_rld_kind = DIR_LOOKUP;
          bubble_ctx      = CTX_WB_CHECK;
        end else begin
          bubble_rld_kind = DIR_CLEAR;
        end
      end else begin
        bubble_rld_kind = DIR_LOOKUP;
        bubble_ctx      = CTX_POLL;
        bubble_poll     = rld_free;
      end
      if (bubble_update || bubble_rld || bubble_poll) begin
        bubble_rld_op = 1'b1;
      end
    end
  end

  assign token_return_free = bubble_free && (kind_q[bubble_idx] inside {KIND_WB, KIND_RECALL});

  // Promote the next entry of a freed entry's line
  logic [Entries-1:0] promote_vec;

  always_comb begin
    promote_vec = '0;
    if (bubble_free && has_next_q[bubble_idx]) begin
      promote_vec[next_q[bubble_idx]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Remote-line directory requests
  // ---------------------------------------------------------------------

  rld_perm_e final_perm;
  assign final_perm = grant_m_q[bubble_idx] ? RLD_MODIFIED : RLD_SHARED;

  always_comb begin
    rld.req_valid = 1'b0;
    rld.req_op    = DIR_LOOKUP;
    rld.req_line  = res_item_q.line;
    rld.req_state = '0;
    rld.req_way   = '0;
    rld.req_id    = TXN_W'(res_new_idx);
    ctx_push      = 1'b0;
    ctx_push_kind = CTX_NONE;
    ctx_push_idx  = res_new_idx;
    if (look_issue) begin
      rld.req_valid = 1'b1;
      rld.req_op    = DIR_ALLOCATE;
      rld.req_line  = look_issue_line;
      rld.req_state = RLD_STATE_W'({NODE_W'(0), RLD_INVALID});
      rld.req_id    = TXN_W'(look_issue_slot);
      ctx_push      = 1'b1;
      ctx_push_kind = CTX_LOOK;
      ctx_push_idx  = idx_t'(look_issue_slot);
    end else if (res_rld_op) begin
      rld.req_valid = 1'b1;
      rld.req_op = res_rld_kind;
      rld.req_state = RLD_STATE_W'({res_item_q.home, RLD_INVALID});
      ctx_push = 1'b1;
      ctx_push_kind = (res_rld_kind == DIR_ALLOCATE) ? CTX_ALLOCATE :
          res_is_wb ? CTX_WB_CHECK : CTX_NONE;
    end else if (bubble_rld_op) begin
      rld.req_valid = 1'b1;
      rld.req_op    = bubble_rld_kind;
      rld.req_line  = line_q[bubble_idx];
      rld.req_state = RLD_STATE_W'({home_q[bubble_idx], final_perm});
      rld.req_id    = TXN_W'(bubble_idx);
      ctx_push      = 1'b1;
      ctx_push_kind = bubble_ctx;
      ctx_push_idx  = bubble_idx;
    end else if (clean_take) begin
      rld.req_valid = 1'b1;
      rld.req_op    = clean_op;
      rld.req_line  = clean_line;
      ctx_push      = 1'b1;
    end
    if (!look_issue && bubble_rld_op && (bubble_rld_kind == DIR_ALLOCATE)) begin
      rld.req_state = RLD_STATE_W'({home_q[bubble_idx], RLD_INVALID});
    end
  end

  // Give back the token once the way is known to be secured without a victim
  assign token_return_rld = rr_valid_q && !rr_victim_q &&
      (((rr_kind_q == CTX_ALLOCATE) && !rr_full_q) || (rr_kind_q == CTX_LOOK));

  // ---------------------------------------------------------------------
  // Fabric responses
  // ---------------------------------------------------------------------

  logic               rsp_valid_q;
  // The release fields of a received packet concern only the packet layer
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_t               rsp_pkt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Entries-1:0] rsp_vec;
  idx_t               rsp_idx;
  logic               rsp_in_range;

  assign fab_rsp.ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= fab_rsp.valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp_pkt_q <= fab_rsp.pkt;
  end

  always_comb begin
    rsp_vec = '0;
    rsp_in_range = 1'b0;
    rsp_idx = '0;
    if (rsp_pkt_q.hdr.req_txn >= txn_t'(WB_TXN_BASE)) begin
      rsp_in_range = (rsp_pkt_q.hdr.req_txn < txn_t'(WB_TXN_BASE + WB_ENTRIES));
      rsp_idx = idx_t'(WbBase) + idx_t'(rsp_pkt_q.hdr.req_txn - txn_t'(WB_TXN_BASE));
    end else begin
      rsp_in_range = (rsp_pkt_q.hdr.req_txn < txn_t'(RRT_ENTRIES));
      rsp_idx = idx_t'(rsp_pkt_q.hdr.req_txn);
    end
    if (rsp_valid_q && rsp_in_range) begin
      rsp_vec[rsp_idx] = 1'b1;
    end
  end

  // Cancel the reservation of a grant that brought no data
  assign lb.cancel_valid = rsp_valid_q && rsp_in_range && is_req[rsp_idx] &&
      (rsp_pkt_q.hdr.opcode inside {F_GRANT_M, F_ERR_RSP}) && !rsp_pkt_q.has_data;
  assign lb.cancel_class = LB_CLS_RRT;

  // ---------------------------------------------------------------------
  // Request packets
  // ---------------------------------------------------------------------

  logic [Entries-1:0] send_onehot;
  logic               send_found;
  idx_t               send_idx;
  logic               send_fire;
  pkt_t               pkt_q;
  pkt_t               send_pkt;
  logic               event_read_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_send[e] = valid_q[e] && !has_prev_q[e] &&
          (((state_q[e] == ST_SEND) && (stock_q != '0) && way_ok_q[e] && !rld_pending_q[e]) ||
           (state_q[e] == ST_WB_PUTM));
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_send_pick (
      .request(want_send),
      .found  (send_found),
      .onehot (send_onehot),
      .index  (send_idx)
  );

  // Send a request whose early lookup answers now, straight from the answer
  logic                  look_rsp;
  logic     [LOOK_W-1:0] look_rsp_slot;
  rld_ctx_e              ctx_out_kind;
  // A lookup's context holds its slot in the low bits of the index
  /* verilator lint_off UNUSEDSIGNAL */
  idx_t                  ctx_out_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t                  fast_idx;
  logic                  fast_hit;
  logic                  rsp_fast;

  assign {ctx_out_kind, ctx_out_idx} = ctx_out_data;
  assign look_rsp = rld.rsp_valid && ctx_out_valid && (ctx_out_kind == CTX_LOOK);
  assign look_rsp_slot = LOOK_W'(ctx_out_idx);
  assign fast_idx = look_entry[look_rsp_slot];
  assign fast_hit = rld.rsp_hit && !rld.rsp_unknown && !rld.rsp_marked;
  assign rsp_fast = look_rsp && look_bound[look_rsp_slot] && !rld.rsp_full &&
      valid_q[fast_idx] && (state_q[fast_idx] == ST_SEND) && !has_prev_q[fast_idx] &&
      rld_pending_q[fast_idx] && (stock_q != '0) && pkt_load_ok && !res_fast;

  assign send_fire = send_found && pkt_load_ok && !res_req && !rsp_fast;


  function automatic fab_op_e request_opcode(input req_op_e op, input logic hit, input logic inv);
    if (op == REQ_RD_SHARED) return F_RD_SHARED;
    if ((op == REQ_UPGRADE) && hit && !inv) return F_UPGRADE;
    return F_RD_OWN;
  endfunction

  always_comb begin
    send_pkt = '0;
    send_pkt.hdr.src = cfg.node_id;
    send_pkt.hdr.req_node = cfg.node_id;
    if (res_fast) begin
      send_pkt.hdr.opcode  = (res_item_q.opcode == SL_RD_SHARED) ? F_RD_SHARED :
          ((res_item_q.opcode == SL_UPGRADE) && look_hit) ? F_UPGRADE : F_RD_OWN;
      send_pkt.hdr.dst = res_item_q.home;
      send_pkt.hdr.req_txn = txn_t'(res_new_idx);
      send_pkt.hdr.addr = pa_of(res_item_q.line);
    end else if (rsp_fast) begin
      send_pkt.hdr.opcode  = request_opcode(op_q[fast_idx], fast_hit, inv_q[fast_idx]);
      send_pkt.hdr.dst     = home_q[fast_idx];
      send_pkt.hdr.req_txn = txn_t'(fast_idx);
      send_pkt.hdr.addr    = pa_of(line_q[fast_idx]);
    end else begin
      send_pkt.hdr.dst  = home_q[send_idx];
      send_pkt.hdr.addr = pa_of(line_q[send_idx]);
      if (state_q[send_idx] == ST_WB_PUTM) begin
        send_pkt.hdr.opcode   = F_PUTM;
        send_pkt.hdr.req_txn  = txn_t'(WB_TXN_BASE) + txn_t'(WbIdxW'(send_idx - idx_t'(WbBase)));
        send_pkt.has_data     = 1'b1;
        send_pkt.buffer       = buffer_q[send_idx];
        send_pkt.buffer_class = (kind_q[send_idx] == KIND_RECALL) ? LB_CLS_ISE : LB_CLS_RRT;
      end else begin
        send_pkt.hdr.opcode  = request_opcode(op_q[send_idx], rld_hit_q[send_idx], inv_q[send_idx]);
        send_pkt.hdr.req_txn = txn_t'(send_idx);
      end
    end
  end

  assign stock_use = res_fast || rsp_fast || (send_fire && (state_q[send_idx] == ST_SEND));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkt_valid_q  <= 1'b0;
      event_read_q <= 1'b0;
    end else begin
      if (res_fast || rsp_fast || send_fire) begin
        pkt_valid_q <= 1'b1;
      end else if (fab_req.ready) begin
        pkt_valid_q <= 1'b0;
      end
      event_read_q <= stock_use;
    end
  end

  always_ff @(posedge clk) begin
    if (res_fast || rsp_fast || send_fire) begin
      pkt_q <= send_pkt;
    end
  end

  assign fab_req.valid = pkt_valid_q;
  assign fab_req.pkt   = pkt_q;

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

  assign follow_recall   = res_new && res_is_wb && res_link && (kind_q[tail_idx] == KIND_RECALL);
  assign recall_answered = rc_rsp_vec[tail_idx] && (state_q[tail_idx] == ST_RC_RSP);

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
    open_data.follow_data = recall_answered ? recall.rsp_has_data : rc_data_q[tail_idx];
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
        .merge            (res_merge && (tail_idx == idx_t'(e))),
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
