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
          bnc_wb_token_if.tracker  wb_token,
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
  localparam int unsigned VictimW = LINE_ADDR_W + NODE_W + 1;

  typedef logic [IdxW-1:0] idx_t;

  // Entry state, owned by the table and read by the stages
  bnc_rrt_view_if #(
      .ENTRIES(Entries),
      .IDX_W  (IdxW)
  ) view ();

  // Stage events for the table
  bnc_rrt_event_if #(
      .ENTRIES(Entries),
      .IDX_W  (IdxW)
  ) ev ();

  // Name the entry state that the bound checkers read
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  Entries-1:0] valid_q;
  entry_state_e                 state_q       [Entries];
  req_op_e                      op_q          [Entries];
  line_addr_t                   line_q        [Entries];
  logic         [  Entries-1:0] is_req;
  logic         [  Entries-1:0] has_prev_q;
  logic         [  Entries-1:0] token_q;
  logic         [  Entries-1:0] way_ok_q;
  logic         [  Entries-1:0] rld_pending_q;
  logic         [  Entries-1:0] inv_q;
  logic         [  Entries-1:0] buf_held_q;
  logic         [  Entries-1:0] park_q;
  logic         [CMP_OUT_W-1:0] cmp_out_q     [Entries];
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_q       = view.valid_q;
  assign state_q       = view.state_q;
  assign op_q          = view.op_q;
  assign line_q        = view.line_q;
  assign is_req        = view.is_req;
  assign has_prev_q    = view.has_prev_q;
  assign token_q       = view.token_q;
  assign way_ok_q      = view.way_ok_q;
  assign rld_pending_q = view.rld_pending_q;
  assign inv_q         = view.inv_q;
  assign buf_held_q    = view.buf_held_q;
  assign park_q        = view.park_q;
  assign cmp_out_q     = view.cmp_out_q;

  // Signals between the stages
  logic                       bubble_free;
  logic     [    Entries-1:0] bubble_onehot;
  logic     [    Entries-1:0] entry_freed;
  logic                       bubble_poll;
  logic                       bubble_work;
  logic     [       CtxW-1:0] ctx_out_data;
  logic                       ctx_out_valid;
  logic     [ LOOK_SLOTS-1:0] look_bound;
  idx_t                       look_entry          [LOOK_SLOTS];
  logic                       look_done;
  logic                       look_find;
  logic                       look_hit;
  logic                       look_ok;
  item_t                      res_item_q;
  logic                       res_valid_q;
  logic     [    Entries-1:0] res_match_q;
  logic                       res_new;
  idx_t                       res_new_idx;
  logic                       res_link;
  logic                       res_merge;
  logic                       res_fast;
  logic                       res_req;
  logic                       res_is_wb;
  logic                       res_rld_op;
  dir_op_e                    res_rld_kind;
  logic                       rld_free;
  rld_ctx_e                   rr_kind_q;
  logic     [    Entries-1:0] rr_vec;
  logic     [    VictimW-1:0] victim_data;
  logic                       victim_pop;
  logic                       victim_push;
  logic                       victim_valid;
  logic                       pkt_load_ok;
  logic                       pkt_valid_q;
  idx_t                       probe_idx;
  logic                       probe_park;
  idx_t                       tail_idx;
  logic                       event_read_q;
  logic                       send_fire;
  logic     [    Entries-1:0] send_onehot;
  logic                       cmp_fire;
  logic     [    WAITERS-1:0] waiter_valid_q;

  // ---------------------------------------------------------------------
  // Free entry, writeback slot and waiter picks, made a cycle early
  // ---------------------------------------------------------------------

  logic     [RRT_ENTRIES-1:0] req_avail;
  logic                       req_cand_found;
  // Picks use the index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [RRT_ENTRIES-1:0] req_cand_onehot;
  logic     [    ReqIdxW-1:0] req_cand_index;
  logic                       req_pick_valid_q;
  logic     [    ReqIdxW-1:0] req_pick_q;
  logic                       req_room_q;
  logic                       req_claim;

  logic     [ WB_ENTRIES-1:0] wb_avail;
  logic                       wb_cand_found;
  logic     [ WB_ENTRIES-1:0] wb_cand_onehot;
  logic     [     WbIdxW-1:0] wb_cand_index;
  logic                       wb_pick_valid_q;
  logic     [     WbIdxW-1:0] wb_pick_q;

  logic     [    WAITERS-1:0] waiter_avail;
  logic                       waiter_cand_found;
  logic     [    WAITERS-1:0] waiter_cand_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [   WAITER_W-1:0] waiter_cand_index;
  logic                       waiter_pick_valid_q;
  logic     [   WAITER_W-1:0] waiter_pick_q;

  logic                       res_take_wb;

  // Skip the current pick while a request in the resolve stage may be taking
  // it now
  always_comb begin
    for (int e = 0; e < RRT_ENTRIES; e++) begin
      req_avail[e] = !valid_q[e] &&
          !(res_req && req_pick_valid_q && (req_pick_q == ReqIdxW'(e)));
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

  // Register the picks, and whether a read taken next cycle will find a
  // free entry. A request taken or held now claims the pick made now, so a
  // second free entry must lie past it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pick_valid_q    <= 1'b0;
      req_pick_q          <= '0;
      req_room_q          <= RRT_ENTRIES >= 2;
      wb_pick_valid_q     <= 1'b0;
      wb_pick_q           <= '0;
      waiter_pick_valid_q <= 1'b0;
      waiter_pick_q       <= '0;
    end else begin
      req_pick_valid_q    <= req_cand_found;
      req_pick_q          <= req_cand_index;
      req_room_q          <= req_claim ? |(req_avail & ~req_cand_onehot) : req_cand_found;
      wb_pick_valid_q     <= wb_cand_found || (wb_pick_valid_q && !res_take_wb);
      wb_pick_q           <= (wb_pick_valid_q && !res_take_wb) ? wb_pick_q : wb_cand_index;
      waiter_pick_valid_q <= waiter_cand_found;
      waiter_pick_q       <= waiter_cand_index;
    end
  end

  // ---------------------------------------------------------------------
  // Recall tokens: free writeback slots not yet promised. Tokens reserved
  // by the link agent are promised to its WbMtoIs.
  // ---------------------------------------------------------------------

  logic [TokenW-1:0] tokens_q;
  logic              token_take_res;
  logic              token_take_bubble;
  logic              token_take_wb;
  logic              token_take_look;
  logic              token_return_rld;
  logic              token_return_free;
  logic              token_return_victim;

  logic [TokenW-1:0] tokens_d;
  logic              tokens_any_q;
  logic              tokens_two_q;
  logic              tokens_three_q;

  logic [TokenW-1:0] reserved_q;
  logic [TokenW-1:0] reserved_d;
  logic              reserved_any_q;
  logic              token_reserve;

  // Grant a reservation only while two tokens are free, which keeps one for
  // recalls
  assign wb_token.grant = rst_n && tokens_two_q;
  assign token_reserve = wb_token.ask && wb_token.grant;

  assign tokens_d = tokens_q + TokenW'(token_return_rld) + TokenW'(token_return_free) +
      TokenW'(token_return_victim) + TokenW'(wb_token.give_back) - TokenW'(token_take_res) -
      TokenW'(token_take_bubble) - TokenW'(token_reserve) - TokenW'(token_take_look);
  assign reserved_d = reserved_q + TokenW'(token_reserve) - TokenW'(wb_token.give_back) -
      TokenW'(token_take_wb);

  // Compare the count before the flop, because the flags gate the RLD
  // request late in the cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_q       <= TokenW'(WB_ENTRIES);
      tokens_any_q   <= 1'b1;
      tokens_two_q   <= WB_ENTRIES >= 2;
      tokens_three_q <= WB_ENTRIES >= 3;
      reserved_q     <= '0;
      reserved_any_q <= 1'b0;
    end else begin
      tokens_q       <= tokens_d;
      tokens_any_q   <= tokens_d != '0;
      tokens_two_q   <= tokens_d >= TokenW'(2);
      tokens_three_q <= tokens_d >= TokenW'(3);
      reserved_q     <= reserved_d;
      reserved_any_q <= reserved_d != '0;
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
      .bubble_ctx(ev.bubble_ctx),
      .bubble_free(bubble_free),
      .bubble_onehot(bubble_onehot),
      .bubble_poll(bubble_poll),
      .bubble_rld(ev.bubble_rld),
      .bubble_update(ev.bubble_update),
      .bubble_work(bubble_work),
      .ctx_out_data(ctx_out_data),
      .ctx_out_valid(ctx_out_valid),
      .look_bound(look_bound),
      .look_done(look_done),
      .look_entry(look_entry),
      .look_find(look_find),
      .look_hit(look_hit),
      .look_installed(ev.look_installed),
      .look_ok(look_ok),
      .look_open(ev.look_open),
      .promote_vec(ev.promote_vec),
      .promote_held(ev.promote_held),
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
      .rr_full_q(ev.rr_full),
      .rr_hit_q(ev.rr_hit),
      .rr_kind_q(rr_kind_q),
      .rr_marked_q(ev.rr_marked),
      .rr_empty_q(ev.rr_empty),
      .rr_unknown_q(ev.rr_unknown),
      .rr_vec(rr_vec),
      .token_return_free(token_return_free),
      .token_return_rld(token_return_rld),
      .token_take_bubble(token_take_bubble),
      .token_take_look(token_take_look),
      .tokens_any_q(tokens_any_q),
      .tokens_three_q(tokens_three_q),
      .victim_data(victim_data),
      .victim_pop(victim_pop),
      .victim_push(victim_push),
      .victim_valid(victim_valid)
  );

  // Register whether the answered way is empty, beside the port's own result
  always_ff @(posedge clk) begin
    ev.rr_empty <= rld.rsp_state[$bits(rld_perm_e)-1:0] == RLD_INVALID;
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
      .probe_inv(ev.probe_inv),
      .probe_lend(ev.probe_lend),
      .free_vec(ev.free_vec),
      .probe_park(probe_park),
      .probe_parked(ev.probe_parked),
      .req_cand_found(req_cand_found),
      .req_room_q(req_room_q),
      .req_claim(req_claim),
      .req_chain(ev.req_chain),
      .req_pick_q(req_pick_q),
      .res_created(ev.res_created),
      .res_fast(res_fast),
      .res_is_evict(ev.res_is_evict),
      .res_is_wb(res_is_wb),
      .res_item_q(res_item_q),
      .res_link(res_link),
      .res_match_q(res_match_q),
      .res_merge(res_merge),
      .res_new(res_new),
      .res_new_idx(res_new_idx),
      .res_probe(ev.res_probe),
      .res_req(res_req),
      .res_rld_kind(res_rld_kind),
      .res_rld_op(res_rld_op),
      .res_take_wb(res_take_wb),
      .res_valid_q(res_valid_q),
      .res_victim_flag(ev.res_victim_flag),
      .res_victim_live(ev.res_victim_live),
      .res_victim_new(ev.res_victim_new),
      .rld_free(rld_free),
      .stock_q(stock_q),
      .tail_idx(tail_idx),
      .tail_vec(ev.tail_vec),
      .token_return_victim(token_return_victim),
      .token_take_res(token_take_res),
      .token_take_wb(token_take_wb),
      .tokens_any_q(tokens_any_q),
      .wb_reserved_q(reserved_any_q),
      .wb_ready(wb_token.spend_ready),
      .victim_data(victim_data),
      .victim_pop(victim_pop),
      .victim_push(victim_push),
      .victim_valid(victim_valid),
      .waiter_pick_valid_q(waiter_pick_valid_q),
      .wb_match(ev.wb_match),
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
      .fast_idx(ev.fast_idx),
      .look_bound(look_bound),
      .look_entry(look_entry),
      .look_hit(look_hit),
      .pkt_load_ok(pkt_load_ok),
      .pkt_valid_q(pkt_valid_q),
      .res_fast(res_fast),
      .res_item_q(res_item_q),
      .res_new_idx(res_new_idx),
      .res_req(res_req),
      .rsp_fast(ev.rsp_fast),
      .rsp_data(ev.rsp_data),
      .rsp_vec(ev.rsp_vec),
      .send_fire(send_fire),
      .send_onehot(send_onehot),
      .stock_q(stock_q),
      .stock_use(stock_use)
  );

  // Socket completions and merged reads
  assign entry_freed = bubble_free ? bubble_onehot : '0;

  // Entries an Inv marks this cycle, for the offered completion
  logic [Entries-1:0] inv_marks;

  assign inv_marks = (ev.res_probe && ev.probe_inv) ? ev.req_chain : '0;

  bnc_rrt_cmp #(
      .ENTRIES(Entries),
      .IDX_W  (IdxW)
  ) u_cmp (
      .clk           (clk),
      .rst_n         (rst_n),
      .view          (view),
      .res_merge     (res_merge),
      .waiter_pick_q (waiter_pick_q),
      .merge_tag     (res_item_q.tag),
      .tail_idx      (tail_idx),
      .entry_freed   (entry_freed),
      .recall_sent   (probe.recall_sent_valid),
      .recall_tag    (probe.recall_sent_tag),
      .inv_marks     (inv_marks),
      .cmp           (cmp),
      .cmp_fire      (cmp_fire),
      .cmp_onehot    (ev.cmp_onehot),
      .sent_vec      (ev.sent_vec),
      .held_vec      (ev.held_vec),
      .waiter_valid_q(waiter_valid_q),
      .waiter_next_q (ev.waiter_next)
  );

  // Side ports: parked release, recalls, pool and timeout
  bnc_rrt_side #(
      .ENTRIES(Entries),
      .WB_BASE(WbBase),
      .IDX_W  (IdxW)
  ) u_side (
      .clk           (clk),
      .rst_n         (rst_n),
      .node_id       (cfg.node_id),
      .view          (view),
      .stock_q       (stock_q),
      .release_valid (probe.release_valid),
      .release_ready (probe.release_ready),
      .release_hdr   (probe.release_hdr),
      .served_valid  (probe.served_valid),
      .served_line   (probe.served_line),
      .recall        (recall),
      .lb            (lb),
      .err           (err),
      .release_fire  (ev.release_fire),
      .release_onehot(ev.release_onehot),
      .served_vec    (ev.served_vec),
      .rc_reserve_vec(ev.rc_reserve_vec),
      .rc_alloc_vec  (ev.rc_alloc_vec),
      .rc_snoop_vec  (ev.rc_snoop_vec),
      .rc_held_vec   (ev.rc_held_vec),
      .rc_rsp_vec    (ev.rc_rsp_vec),
      .free_vec      (ev.free_vec),
      .stock_refill  (stock_refill),
      .age_tick      (ev.age_tick),
      .timeout_found (ev.timeout_found),
      .timeout_onehot(ev.timeout_onehot)
  );

  always_comb begin
    err.event_pulse = '0;
    err.event_pulse[int'(EV_REMOTE_READ)] = event_read_q;
  end

  // Pass the shared stage signals to the table
  assign ev.res_item       = res_item_q;
  assign ev.res_new_idx    = res_new_idx;
  assign ev.res_new        = res_new;
  assign ev.res_link       = res_link;
  assign ev.res_merge      = res_merge;
  assign ev.res_fast       = res_fast;
  assign ev.res_is_wb      = res_is_wb;
  assign ev.res_rld_op     = res_rld_op;
  assign ev.res_rld_kind   = res_rld_kind;
  assign ev.token_take_res = token_take_res;
  assign ev.waiter_pick    = waiter_pick_q;
  assign ev.look_find      = look_find;
  assign ev.look_done      = look_done;
  assign ev.look_ok        = look_ok;
  assign ev.look_hit       = look_hit;
  assign ev.probe_park     = probe_park;
  assign ev.probe_idx      = probe_idx;
  assign ev.bubble_onehot  = bubble_onehot;
  assign ev.bubble_poll    = bubble_poll;
  assign ev.bubble_free    = bubble_free;
  assign ev.rr_vec         = rr_vec;
  assign ev.rr_kind        = rr_kind_q;
  assign ev.send_fire      = send_fire;
  assign ev.send_onehot    = send_onehot;
  assign ev.cmp_fire       = cmp_fire;
  assign ev.alloc_id       = lb.alloc_id;
  assign ev.rc_rsp_data    = recall.rsp_has_data;

  // Entry table
  bnc_rrt_table #(
      .RRT_ENTRIES(RRT_ENTRIES),
      .IDX_W      (IdxW)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .view (view),
      .ev   (ev)
  );

endmodule
