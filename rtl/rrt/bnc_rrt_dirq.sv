// Tracker directory port

module bnc_rrt_dirq
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 128,
    parameter int unsigned IDX_W = 8,
    localparam int unsigned Entries = RRT_ENTRIES + WB_ENTRIES,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned CtxW = $bits(rld_ctx_e) + IdxW,
    localparam int unsigned VictimW = LINE_ADDR_W + NODE_W + 1,
    localparam int unsigned WbBase = RRT_ENTRIES,
    localparam int unsigned VictimSeqW = $clog2(WB_ENTRIES) + 1,
    localparam int unsigned WbIdxW = $clog2(WB_ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    bnc_rrt_look_if.tracker look,
    bnc_dir_if.client rld,
    bnc_rrt_view_if.reader view,
    output rld_ctx_e bubble_ctx,
    output logic bubble_free,
    output logic [   Entries-1:0] bubble_onehot,
    output logic bubble_poll,
    output logic bubble_rld,
    output logic bubble_update,
    output logic bubble_work,
    output logic [CtxW-1:0] ctx_out_data,
    output logic ctx_out_valid,
    output logic [LOOK_SLOTS-1:0] look_bound,
    output logic look_done,
    output logic [IDX_W-1:0] look_entry [LOOK_SLOTS],
    output logic look_find,
    output logic look_hit,
    output logic look_installed,
    output logic look_ok,
    output logic look_open,
    output logic [Entries-1:0] promote_vec,
    output logic promote_held,
    input logic res_is_wb,
    // Only some fields of the resolving item are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input item_t res_item_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic res_link,
    input logic [Entries-1:0] res_match_q,
    input logic res_new,
    input logic [IDX_W-1:0] res_new_idx,
    input dir_op_e res_rld_kind,
    input logic res_rld_op,
    input logic res_valid_q,
    output logic rld_free,
    output logic rr_full_q,
    output logic rr_hit_q,
    output rld_ctx_e rr_kind_q,
    output logic rr_marked_q,
    input logic rr_empty_q,
    output logic rr_unknown_q,
    output logic [Entries-1:0] rr_vec,
    output logic token_return_free,
    output logic token_return_rld,
    output logic token_take_bubble,
    output logic token_take_look,
    input logic tokens_any_q,
    input logic tokens_three_q,
    output logic [VictimW-1:0] victim_data,
    input logic victim_pop,
    output logic victim_push,
    output logic victim_valid
);


  logic [Entries-1:0] want_bubble_free;
  logic [Entries-1:0] want_bubble_update;
  logic [Entries-1:0] want_bubble_rld;
  logic [Entries-1:0] want_bubble_poll;
  typedef logic [IDX_W-1:0] idx_t;


  // ---------------------------------------------------------------------
  // Remote-line directory context and victims
  // ---------------------------------------------------------------------

  logic           ctx_push;
  rld_ctx_e       ctx_push_kind;
  idx_t           ctx_push_idx;
  logic           ctx_in_ready;
  // The context queue is as deep as the directory pipeline can hold, and the
  // victim queue holds at most one victim per recall token, so neither count
  // is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [4:0] ctx_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           rld_room;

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

  // ---------------------------------------------------------------------
  // Early lookups
  // ---------------------------------------------------------------------

  // An early lookup has the directory port first, so that its answer is back
  // by the time the request could be sent
  logic                    look_issue;
  line_addr_t              look_issue_line;
  logic       [LOOK_W-1:0] look_issue_slot;
  logic                    look_rr;
  logic       [LOOK_W-1:0] look_rr_slot;
  logic                    stale_valid;
  logic                    clean_valid;
  dir_op_e                 clean_op;
  line_addr_t              clean_line;
  logic                    clean_take;
  logic                    bubble_rld_op;
  logic                    rr_valid_q;
  idx_t                    rr_idx_q;
  logic                    rr_victim_q;
  line_addr_t              rr_victim_line_q;
  node_t                   rr_victim_home_q;
  logic                    rr_victim_live_q;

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
      .token_free    (tokens_three_q),
      .issue         (look_issue),
      .issue_line    (look_issue_line),
      .issue_slot    (look_issue_slot),
      .rr_valid      (look_rr),
      .rr_slot       (look_rr_slot),
      .rr_hit        (rr_hit_q),
      .rr_unknown    (rr_unknown_q),
      .rr_marked     (rr_marked_q),
      .rr_empty      (rr_empty_q),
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
    rr_victim_live_q      <= rld.rsp_victim_state[$bits(rld_perm_e)-1:0] != RLD_INVALID;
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic       victim_in_ready;
  logic [4:0] victim_count;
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
      .in_data  ({rr_victim_line_q, rr_victim_home_q, rr_victim_live_q}),
      .out_valid(victim_valid),
      .out_ready(victim_pop),
      .out_data (victim_data),
      .count    (victim_count)
  );

  // ---------------------------------------------------------------------
  // Victims ahead of each writeback's directory check
  // ---------------------------------------------------------------------

  // A victim of a writeback's line leaves the directory before the line's
  // check does, but may still sit in the victim queue when the check or a
  // poll answers. Count victims in and out, and poll a held writeback only
  // once every victim queued before its check has been resolved, so that the
  // victim has flagged the entry first.
  logic [VictimSeqW-1:0] victim_in_q;
  logic [VictimSeqW-1:0] victim_out_q;
  logic                  victim_resolved;
  logic [VictimSeqW-1:0] hold_seq_q       [WB_ENTRIES];
  logic [WB_ENTRIES-1:0] victims_clear_q;

  assign victim_resolved = res_valid_q && (res_item_q.kind == ITEM_VICTIM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_in_q     <= '0;
      victim_out_q    <= '0;
      victims_clear_q <= '0;
      for (int w = 0; w < WB_ENTRIES; w++) begin
        hold_seq_q[w] <= '0;
      end
    end else begin
      victim_in_q  <= victim_in_q + VictimSeqW'(victim_push);
      victim_out_q <= victim_out_q + VictimSeqW'(victim_resolved);
      for (int w = 0; w < WB_ENTRIES; w++) begin
        if (rr_vec[WbBase+w] && (rr_kind_q == CTX_WB_CHECK)) begin
          hold_seq_q[w]      <= victim_in_q;
          victims_clear_q[w] <= 1'b0;
        end else if (victim_out_q == hold_seq_q[w]) begin
          victims_clear_q[w] <= 1'b1;
        end
      end
    end
  end

  // Request entries never hold on victims
  logic [Entries-1:0] poll_clear;
  assign poll_clear = {victims_clear_q, {RRT_ENTRIES{1'b1}}};

  // ---------------------------------------------------------------------
  // Bubble work: releases, late directory operations and polls
  // ---------------------------------------------------------------------

  logic    [RETRY_TICK_W-1:0] retry_count_q;
  logic                       retry_tick;
  logic                       tokens_left;
  logic                       bubble;
  logic                       release_slot;
  logic                       port_slot;
  logic    [     Entries-1:0] bubble_any;
  logic    [     Entries-1:0] bubble_now;
  logic    [     Entries-1:0] bubble_timed;
  logic                       retry_pick;
  logic                       cand_found;
  logic    [     Entries-1:0] cand_onehot;
  idx_t                       cand_idx;
  logic                       now_found;
  logic    [     Entries-1:0] now_onehot;
  idx_t                       now_idx;
  logic    [     Entries-1:0] timed_mask_q;
  logic                       timed_high_found;
  logic    [     Entries-1:0] timed_high_onehot;
  idx_t                       timed_high_idx;
  logic                       timed_any_found;
  logic    [     Entries-1:0] timed_any_onehot;
  idx_t                       timed_any_idx;
  logic                       pick_timed_q;
  logic                       pick_valid_q;
  logic    [     Entries-1:0] pick_onehot_q;
  idx_t                       pick_idx_q;
  logic                       pick_update;
  logic                       pick_free;
  logic                       pick_rld;
  logic                       pick_poll;
  logic                       pick_wanted;
  logic                       bubble_taken;
  idx_t                       bubble_idx;
  dir_op_e                    bubble_rld_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_count_q <= '0;
    end else begin
      retry_count_q <= retry_count_q + 1'b1;
    end
  end

  // Keep the retry window open for two cycles, because an entry is picked a
  // cycle before it is served
  assign retry_tick  = &retry_count_q[RETRY_TICK_W-1:1];
  assign retry_pick  = retry_tick && !retry_count_q[0];
  assign tokens_left = tokens_any_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_bubble_update[e] = view.is_req[e] && (view.state_q[e] == ST_DONE) && !view.has_prev_q[e] &&
          view.release_line[e] && !view.final_invalid[e] && !view.updated_q[e];
      want_bubble_free[e] = view.valid_q[e] && (view.state_q[e] == ST_DONE) && !view.has_prev_q[e] &&
          !want_bubble_update[e];
      want_bubble_rld[e] = view.valid_q[e] && view.rld_todo_q[e] && !view.rld_pending_q[e] &&
          (view.state_q[e] != ST_WB_HOLD) &&
          (!view.full_retry_q[e] || retry_tick) &&
          ((view.kind_q[e] != KIND_REQ) || view.token_q[e] || tokens_left);
      want_bubble_poll[e] = view.valid_q[e] && (view.state_q[e] == ST_WB_HOLD) && !view.rld_pending_q[e] &&
          retry_tick && poll_clear[e];
    end
    bubble_any = want_bubble_update | want_bubble_free | want_bubble_rld | want_bubble_poll;
    bubble_timed = '0;
    for (int e = 0; e < Entries; e++) begin
      bubble_timed[e] = (want_bubble_rld[e] && view.full_retry_q[e]) || want_bubble_poll[e];
    end
    bubble_now = bubble_any & ~bubble_timed;
  end

  assign bubble_work = |(want_bubble_update | want_bubble_free | want_bubble_rld);

  // Writeback checks go ahead of every other bubble work, because a forward
  // that meets a writeback entry is retried until its check is answered.
  // There are at most WB_ENTRIES of them and each is issued once, so the
  // request entries' work behind them still drains.
  logic [WB_ENTRIES-1:0] want_check;
  logic                  check_found;
  logic [WB_ENTRIES-1:0] check_onehot;
  logic [    WbIdxW-1:0] check_slot;

  always_comb begin
    for (int w = 0; w < WB_ENTRIES; w++) begin
      want_check[w] = want_bubble_rld[WbBase+w] && (view.kind_q[WbBase+w] == KIND_WB) &&
          (view.state_q[WbBase+w] == ST_WB_CHECK) && !pick_onehot_q[WbBase+w];
    end
  end

  bnc_ffs #(
      .N(WB_ENTRIES)
  ) u_check_pick (
      .request(want_check),
      .found  (check_found),
      .onehot (check_onehot),
      .index  (check_slot)
  );

  // Pick the next entry a cycle ahead, past the one in hand
  bnc_ffs #(
      .N(Entries)
  ) u_bubble_pick (
      .request(bubble_now & ~pick_onehot_q),
      .found  (now_found),
      .onehot (now_onehot),
      .index  (now_idx)
  );

  // Retries and polls wait for the retry window, which serves one of them.
  // Take them in turn from the one last served, since the lowest waiting
  // entry would otherwise take every window, and a retry that keeps finding
  // its set full then holds off the polls whose writebacks free the pool.
  bnc_ffs #(
      .N(Entries)
  ) u_timed_high (
      .request(bubble_timed & timed_mask_q),
      .found  (timed_high_found),
      .onehot (timed_high_onehot),
      .index  (timed_high_idx)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_timed_any (
      .request(bubble_timed),
      .found  (timed_any_found),
      .onehot (timed_any_onehot),
      .index  (timed_any_idx)
  );

  // Offer a timed entry only in the first cycle of the window, so that it
  // is served in the second
  always_comb begin
    cand_found  = now_found;
    cand_onehot = now_onehot;
    cand_idx    = now_idx;
    if (check_found) begin
      cand_found  = 1'b1;
      cand_onehot = Entries'(check_onehot) << WbBase;
      cand_idx    = idx_t'(WbBase) + idx_t'(check_slot);
    end else if (!now_found && retry_pick) begin
      cand_found  = timed_any_found;
      cand_onehot = timed_high_found ? timed_high_onehot : timed_any_onehot;
      cand_idx    = timed_high_found ? timed_high_idx : timed_any_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_onehot_q <= '0;
      pick_idx_q    <= '0;
      pick_timed_q  <= 1'b0;
    end else if (!pick_valid_q || !pick_wanted || bubble_taken) begin
      pick_valid_q  <= cand_found;
      pick_onehot_q <= cand_onehot;
      pick_idx_q    <= cand_idx;
      pick_timed_q  <= !now_found && !check_found;
    end
  end

  // Move the turn past a timed entry once it is served
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed_mask_q <= '1;
    end else if (pick_timed_q && (bubble_rld || bubble_poll)) begin
      for (int e = 0; e < Entries; e++) begin
        timed_mask_q[e] <= (idx_t'(e) > pick_idx_q);
      end
    end
  end

  // Check the picked entry again against its state now
  always_comb begin
    pick_update = |(want_bubble_update & pick_onehot_q);
    pick_free   = |(want_bubble_free & pick_onehot_q);
    pick_rld    = |(want_bubble_rld & pick_onehot_q);
    pick_poll   = |(want_bubble_poll & pick_onehot_q);
  end

  assign pick_wanted   = pick_update || pick_free || pick_rld || pick_poll;
  assign bubble_idx    = pick_idx_q;
  assign bubble_onehot = pick_onehot_q;

  // A release may also take a resolve cycle whose item is on another line,
  // since only the resolving line's entries are linked or probed
  assign bubble        = !res_valid_q;
  assign release_slot  = bubble || !(|(res_match_q & pick_onehot_q));
  assign port_slot     = rld_free && !res_rld_op;

  always_comb begin
    bubble_free       = 1'b0;
    bubble_update     = 1'b0;
    bubble_rld        = 1'b0;
    bubble_poll       = 1'b0;
    bubble_rld_op     = 1'b0;
    bubble_rld_kind   = DIR_LOOKUP;
    bubble_ctx        = CTX_NONE;
    token_take_bubble = 1'b0;
    if (pick_update && release_slot) begin
      // The update writes the final permission and clears the busy mark, so
      // the entry is freed with it
      bubble_rld_kind = DIR_UPDATE;
      bubble_update   = port_slot;
      bubble_free     = port_slot;
    end else if (pick_free && release_slot) begin
      if (view.is_req[bubble_idx] && view.release_line[bubble_idx]) begin
        // A use-once entry removes only a line it installed itself, since an
        // earlier grant of the same line may still be held by the socket.
        // After an Inv it also removes a way taken over from an entry ahead,
        // because the Inv's snoop waited for that grant's CompAck and took it.
        bubble_rld_kind = (view.final_invalid[bubble_idx] &&
                           (view.installed_q[bubble_idx] || view.inv_q[bubble_idx])) ?
            DIR_CLEAR : DIR_UNMARK;
        bubble_free = port_slot;
        bubble_rld_op = port_slot;
      end else begin
        bubble_free = 1'b1;
      end
    end else if (pick_rld && bubble) begin
      bubble_rld = rld_free;
      if (view.kind_q[bubble_idx] == KIND_REQ) begin
        bubble_rld_kind   = DIR_ALLOCATE;
        bubble_ctx        = CTX_ALLOCATE;
        token_take_bubble = bubble_rld && !view.token_q[bubble_idx];
      end else if ((view.kind_q[bubble_idx] == KIND_WB) && (view.state_q[bubble_idx] == ST_WB_CHECK)) begin
        bubble_rld_kind = DIR_LOOKUP;
        bubble_ctx      = CTX_WB_CHECK;
      end else begin
        bubble_rld_kind = DIR_CLEAR;
      end
    end else if (pick_poll && bubble) begin
      bubble_rld_kind = DIR_LOOKUP;
      bubble_ctx      = CTX_POLL;
      bubble_poll     = rld_free;
    end
    if (bubble_update || bubble_rld || bubble_poll) begin
      bubble_rld_op = 1'b1;
    end
  end

  assign bubble_taken = bubble_free || bubble_update || bubble_rld || bubble_poll;

  assign token_return_free = bubble_free && (view.kind_q[bubble_idx] != KIND_REQ);

  // Promote the next entry of a freed entry's line. A request entry that
  // leaves the way to the next one sends no update, so the next one learns
  // whether the socket holds a grant from this entry or one ahead of it.
  assign promote_held = view.is_req[bubble_idx] &&
      (!view.final_invalid[bubble_idx] || view.held_q[bubble_idx]);

  always_comb begin
    promote_vec = '0;
    if (bubble_free && view.has_next_q[bubble_idx]) begin
      promote_vec[view.next_q[bubble_idx]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Remote-line directory requests
  // ---------------------------------------------------------------------

  rld_perm_e final_perm;
  assign final_perm = view.grant_m_q[bubble_idx] ? RLD_MODIFIED : RLD_SHARED;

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
      rld.req_line  = view.line_q[bubble_idx];
      rld.req_state = RLD_STATE_W'({view.home_q[bubble_idx], final_perm});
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
      rld.req_state = RLD_STATE_W'({view.home_q[bubble_idx], RLD_INVALID});
    end
  end

  // Give back the token once the way is known to be secured without a victim
  assign token_return_rld = rr_valid_q && !rr_victim_q &&
      (((rr_kind_q == CTX_ALLOCATE) && !rr_full_q) || (rr_kind_q == CTX_LOOK));


endmodule
