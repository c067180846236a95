// Tracker entry table

module bnc_rrt_table
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 128,
    parameter int unsigned IDX_W = 8,
    localparam int unsigned Entries = RRT_ENTRIES + WB_ENTRIES,
    localparam int unsigned WbBase = RRT_ENTRIES
) (
    input logic                    clk,
    input logic                    rst_n,
          bnc_rrt_view_if.tracker  view,
          bnc_rrt_event_if.entries ev
);

  typedef logic [IDX_W-1:0] idx_t;

  logic         [  Entries-1:0] valid_q;
  entry_state_e                 state_q       [Entries];
  entry_kind_e                  kind_q        [Entries];
  req_op_e                      op_q          [Entries];
  line_addr_t                   line_q        [Entries];
  node_t                        home_q        [Entries];
  sl_tag_t                      tag_q         [Entries];
  idx_t                         next_q        [Entries];
  logic         [  Entries-1:0] has_prev_q;
  logic         [  Entries-1:0] has_next_q;
  logic         [  Entries-1:0] next_req_q;
  logic         [  Entries-1:0] token_q;
  logic         [  Entries-1:0] rld_todo_q;
  logic         [  Entries-1:0] rld_pending_q;
  logic         [  Entries-1:0] full_retry_q;
  logic         [  Entries-1:0] way_ok_q;
  logic         [  Entries-1:0] rld_hit_q;
  logic         [  Entries-1:0] installed_q;
  logic         [  Entries-1:0] held_q;
  logic         [  Entries-1:0] inv_q;
  logic         [  Entries-1:0] grant_m_q;
  logic         [  Entries-1:0] error_q;
  logic         [  Entries-1:0] buf_held_q;
  lb_id_t                       buffer_q      [Entries];
  logic         [  Entries-1:0] own_done_q;
  logic         [  Entries-1:0] wl_any_q;
  logic         [ WAITER_W-1:0] wl_head_q     [Entries];
  logic         [ WAITER_W-1:0] wl_tail_q     [Entries];
  logic         [CMP_OUT_W-1:0] cmp_out_q     [Entries];
  logic         [  Entries-1:0] park_q;
  parked_t                      parked_q      [Entries];
  logic         [  Entries-1:0] served_q;
  logic         [  Entries-1:0] wb_cmp_q;
  logic         [  Entries-1:0] lent_q;
  logic         [  Entries-1:0] updated_q;
  logic         [  Entries-1:0] rc_data_q;
  logic         [  Entries-1:0] rc_dropped_q;
  logic         [    AGE_W-1:0] age_q         [Entries];
  logic         [  Entries-1:0] timed_out_q;
  logic         [  Entries-1:0] cmp_last;

  // Derive the per-entry flags that the stages read
  logic         [  Entries-1:0] is_req;
  logic         [  Entries-1:0] final_invalid;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      view.is_wb_range[e] = (e >= WbBase);
      is_req[e] = valid_q[e] && (kind_q[e] == KIND_REQ);
      // The busy mark stays only for a request entry that follows on the line
      view.release_line[e] = !has_next_q[e] || !next_req_q[e];
      // A refused read or Upgrade leaves the socket the S of an entry ahead
      // that passed it the way, so that grant is written with its release.
      // An Inv ahead of the refusal has taken that copy.
      final_invalid[e] = (inv_q[e] && (op_q[e] == REQ_RD_SHARED)) ||
          (error_q[e] && !(held_q[e] && !inv_q[e] && (op_q[e] inside {REQ_RD_SHARED, REQ_UPGRADE})));
      view.mergeable[e] = is_req[e] && (op_q[e] == REQ_RD_SHARED) && !inv_q[e] &&
          (state_q[e] inside {ST_WAIT, ST_SEND, ST_GRANT});
    end
  end

  // Show the entry state
  assign view.valid_q       = valid_q;
  assign view.state_q       = state_q;
  assign view.kind_q        = kind_q;
  assign view.op_q          = op_q;
  assign view.line_q        = line_q;
  assign view.home_q        = home_q;
  assign view.tag_q         = tag_q;
  assign view.next_q        = next_q;
  assign view.has_prev_q    = has_prev_q;
  assign view.has_next_q    = has_next_q;
  assign view.token_q       = token_q;
  assign view.rld_todo_q    = rld_todo_q;
  assign view.rld_pending_q = rld_pending_q;
  assign view.full_retry_q  = full_retry_q;
  assign view.way_ok_q      = way_ok_q;
  assign view.rld_hit_q     = rld_hit_q;
  assign view.installed_q   = installed_q;
  assign view.held_q        = held_q;
  assign view.inv_q         = inv_q;
  assign view.grant_m_q     = grant_m_q;
  assign view.error_q       = error_q;
  assign view.buf_held_q    = buf_held_q;
  assign view.buffer_q      = buffer_q;
  assign view.own_done_q    = own_done_q;
  assign view.wl_any_q      = wl_any_q;
  assign view.wl_head_q     = wl_head_q;
  assign view.wl_tail_q     = wl_tail_q;
  assign view.cmp_last      = cmp_last;
  assign view.cmp_out_q     = cmp_out_q;
  assign view.park_q        = park_q;
  assign view.parked_q      = parked_q;
  assign view.served_q      = served_q;
  assign view.rc_data_q     = rc_data_q;
  assign view.rc_dropped_q  = rc_dropped_q;
  assign view.wb_cmp_q      = wb_cmp_q;
  assign view.lent_q        = lent_q;
  assign view.updated_q     = updated_q;
  assign view.age_q         = age_q;
  assign view.timed_out_q   = timed_out_q;
  assign view.is_req        = is_req;
  assign view.final_invalid = final_invalid;

  // ---------------------------------------------------------------------
  // New entry contents
  // ---------------------------------------------------------------------

  entry_open_t               open_data;

  // A writeback that finds a recall of its line is completed at once and
  // follows the recall, because the recall's snoop may already be past the
  // socket's writeback. A recall whose snoop has already come back without
  // data cannot have crossed it, so the socket's copy came from a later grant
  // and is checked like any writeback, to find the mark of a forward that may
  // have taken it from the socket.
  logic                      follow_recall;
  logic                      recall_answered;
  logic        [Entries-1:0] follow_vec;
  logic        [Entries-1:0] recall_vec;
  logic        [Entries-1:0] answered_vec;
  logic        [Entries-1:0] crossed_vec;

  // Read the tail's flags by its one-hot vector
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      recall_vec[e]   = kind_q[e] == KIND_RECALL;
      answered_vec[e] = ev.rc_rsp_vec[e] && (state_q[e] == ST_RC_RSP);
      crossed_vec[e]  = rc_data_q[e] ||
          (state_q[e] inside {ST_RC_RESERVE, ST_RC_ALLOC, ST_RC_SNOOP, ST_RC_RSP});
    end
  end

  assign follow_recall = ev.res_new && ev.res_is_wb && ev.res_link &&
      |(ev.tail_vec & recall_vec & crossed_vec);

  // An Evict that finds a recall of its line is completed at once, because
  // the victim has already left the directory. A recall that has not
  // snooped yet is dropped, and one that has is answered with RspI.
  logic               evict_after_recall;
  logic [Entries-1:0] unsnooped_vec;

  assign evict_after_recall = ev.res_new && ev.res_is_evict && ev.res_link &&
      |(ev.tail_vec & recall_vec);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      unsnooped_vec[e] = state_q[e] inside {ST_RC_RESERVE, ST_RC_ALLOC, ST_RC_SNOOP};
    end
  end
  assign recall_answered = |(ev.tail_vec & answered_vec);

  // Pass a recall's answer to the writeback that follows it
  always_comb begin
    follow_vec = '0;
    for (int e = 0; e < Entries; e++) begin
      if (ev.rc_rsp_vec[e] && (state_q[e] == ST_RC_RSP) && has_next_q[e]) begin
        follow_vec[next_q[e]] = 1'b1;
      end
    end
  end

  // Build the contents of a new entry
  logic look_taken;

  assign look_taken = ev.look_open && ev.look_find;

  always_comb begin
    open_data = '0;
    open_data.line = ev.res_item.line;
    open_data.home = ev.res_item.home;
    open_data.tag = ev.res_item.tag;
    open_data.buffer = ev.res_item.buffer;
    open_data.has_prev = ev.res_link;
    open_data.token = ev.token_take_res;
    open_data.rld_pending = (ev.res_rld_op && ((ev.res_rld_kind == DIR_ALLOCATE) || ev.res_is_wb)) ||
        (look_taken && !ev.look_done);
    open_data.way_ok = look_taken && ev.look_done && ev.look_ok;
    open_data.rld_hit = look_taken && ev.look_done && ev.look_hit;
    open_data.installed = look_taken && ev.look_done && ev.look_installed;
    open_data.buf_held = ev.res_new && ev.res_is_wb;
    open_data.follow = follow_recall || evict_after_recall;
    open_data.follow_data = recall_answered ? ev.rc_rsp_data : |(ev.tail_vec & rc_data_q);
    if (ev.res_victim_new) begin
      open_data.kind  = KIND_RECALL;
      open_data.state = ST_RC_RESERVE;
      open_data.op    = REQ_RD_OWN;
    end else begin
      case (ev.res_item.opcode)
        SL_RD_SHARED: open_data.op = REQ_RD_SHARED;
        SL_UPGRADE:   open_data.op = REQ_UPGRADE;
        default:      open_data.op = REQ_RD_OWN;
      endcase
      if (ev.res_is_wb) begin
        open_data.kind = KIND_WB;
      end else if (ev.res_is_evict) begin
        open_data.kind = KIND_EVICT;
      end else begin
        open_data.kind = KIND_REQ;
      end
      if (ev.res_link) begin
        open_data.state = ST_WAIT;
      end else begin
        open_data.rld_todo = look_taken ? (ev.look_done && !ev.look_ok) : !ev.res_rld_op;
        if (ev.res_is_wb) begin
          open_data.state = ST_WB_CHECK;
        end else if (ev.res_is_evict) begin
          open_data.state = ST_EVICT;
        end else begin
          open_data.state = ev.res_fast ? ST_GRANT : ST_SEND;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    bnc_rrt_entry #(
        .IDX_W(IDX_W)
    ) u_entry (
        .clk(clk),
        .rst_n(rst_n),
        .open(ev.res_created && (ev.res_new_idx == idx_t'(e))),
        .open_data(open_data),
        .link(ev.res_link && ev.tail_vec[e]),
        .link_idx(ev.res_new_idx),
        .link_req(ev.res_new),
        .merge(ev.res_merge && ev.tail_vec[e]),
        .waiter_pick(ev.waiter_pick),
        .promote(ev.promote_vec[e]),
        .promote_held(ev.promote_held),
        .mark_inv(ev.res_probe && ev.probe_inv && ev.req_chain[e]),
        .park(ev.probe_park && (ev.probe_idx == idx_t'(e))),
        .parked(ev.probe_parked),
        .lend(ev.probe_lend && (ev.probe_idx == idx_t'(e))),
        .victimize(ev.res_victim_flag && ev.wb_match[e] && (kind_q[e] == KIND_WB) &&
                   (ev.res_victim_live || held_q[e])),
        .bubble(ev.bubble_onehot[e]),
        .bubble_update(ev.bubble_update),
        .bubble_rld(ev.bubble_rld),
        .bubble_rld_result(ev.bubble_ctx != CTX_NONE),
        .bubble_poll(ev.bubble_poll),
        .bubble_free(ev.bubble_free),
        .rr(ev.rr_vec[e]),
        .rr_kind(ev.rr_kind),
        .rr_full(ev.rr_full),
        .rr_hit(ev.rr_hit),
        .rr_unknown(ev.rr_unknown),
        .rr_marked(ev.rr_marked),
        .rr_empty(ev.rr_empty),
        .rsp(ev.rsp_vec[e]),
        .rsp_data(ev.rsp_data),
        .served(ev.served_vec[e]),
        .send((ev.send_fire && ev.send_onehot[e]) || (ev.rsp_fast && (ev.fast_idx == idx_t'(e)))),
        .cmp_issue(ev.cmp_fire && ev.cmp_onehot[e]),
        .cmp_held(ev.held_vec[e]),
        .waiter_next(ev.waiter_next[wl_head_q[e]]),
        .sent(ev.sent_vec[e]),
        .rc_reserved(ev.rc_reserve_vec[e]),
        .rc_alloc(ev.rc_alloc_vec[e]),
        .alloc_id(ev.alloc_id),
        .rc_snooped(ev.rc_snoop_vec[e]),
        .rc_held(ev.rc_held_vec[e]),
        .rc_drop(evict_after_recall && ev.tail_vec[e] && recall_vec[e] && unsnooped_vec[e]),
        .rc_rsp(ev.rc_rsp_vec[e]),
        .rc_rsp_data(ev.rc_rsp_data),
        .follow_set(follow_vec[e]),
        .follow_set_data(ev.rc_rsp_data),
        .buf_freed(ev.free_vec[e]),
        .released(ev.release_fire && ev.release_onehot[e]),
        .age_tick(ev.age_tick),
        .timeout_logged(ev.timeout_found && ev.timeout_onehot[e]),
        .valid_q(valid_q[e]),
        .state_q(state_q[e]),
        .kind_q(kind_q[e]),
        .op_q(op_q[e]),
        .line_q(line_q[e]),
        .home_q(home_q[e]),
        .tag_q(tag_q[e]),
        .next_q(next_q[e]),
        .has_prev_q(has_prev_q[e]),
        .has_next_q(has_next_q[e]),
        .next_req_q(next_req_q[e]),
        .token_q(token_q[e]),
        .rld_todo_q(rld_todo_q[e]),
        .rld_pending_q(rld_pending_q[e]),
        .full_retry_q(full_retry_q[e]),
        .way_ok_q(way_ok_q[e]),
        .rld_hit_q(rld_hit_q[e]),
        .installed_q(installed_q[e]),
        .held_q(held_q[e]),
        .inv_q(inv_q[e]),
        .grant_m_q(grant_m_q[e]),
        .error_q(error_q[e]),
        .buf_held_q(buf_held_q[e]),
        .buffer_q(buffer_q[e]),
        .own_done_q(own_done_q[e]),
        .wl_any_q(wl_any_q[e]),
        .wl_head_q(wl_head_q[e]),
        .wl_tail_q(wl_tail_q[e]),
        .cmp_out_q(cmp_out_q[e]),
        .park_q(park_q[e]),
        .parked_q(parked_q[e]),
        .served_q(served_q[e]),
        .wb_cmp_q(wb_cmp_q[e]),
        .lent_q(lent_q[e]),
        .updated_q(updated_q[e]),
        .age_q(age_q[e]),
        .timed_out_q(timed_out_q[e]),
        .rc_data_q(rc_data_q[e]),
        .rc_dropped_q(rc_dropped_q[e]),
        .cmp_last(cmp_last[e])
    );
  end

endmodule
