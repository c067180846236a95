// Home tracker

module bnc_ht
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter int unsigned NUM_NODES = 32,
    parameter int unsigned EVICT_ENTRIES = 32
) (
    input logic                   clk,
    input logic                   rst_n,
          bnc_cfg_if.unit         cfg,
          bnc_pkt_if.dst          fab_req,
          bnc_pkt_if.dst          fab_rsp,
          bnc_pkt_if.src          fab_fwd_out,
          bnc_pkt_if.src          fab_rsp_out,
          bnc_dir_if.client       exd,
          bnc_amap_if.client      amap,
          bnc_sl_txn_if.initiator sock,
          bnc_sl_txn_if.target    sock_snp,
          bnc_lb_ctl_if.client    lb,
          bnc_err_if.source       err
);

  localparam int unsigned Entries = HT_ENTRIES + EVICT_ENTRIES;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned CountW = $clog2(EVICT_MAX_ENTRIES + 1) + 1;
  localparam int unsigned VictimDepth = 4;

  typedef logic [IndexW-1:0] index_t;

  // Victim handed back by an allocation
  typedef struct packed {
    line_addr_t line;
    exd_state_t state;
  } victim_t;

  if (NUM_NODES < 4 || NUM_NODES > MAX_NODES) begin : g_nodes_error
    $error("bnc_ht: NUM_NODES %0d is out of range", NUM_NODES);
  end
  if (EVICT_ENTRIES < 8 || EVICT_ENTRIES > EVICT_MAX_ENTRIES) begin : g_evict_error
    $error("bnc_ht: EVICT_ENTRIES %0d is out of range", EVICT_ENTRIES);
  end

  // Entry ranges
  logic [Entries-1:0] request_range;
  logic [Entries-1:0] snoop_range;
  logic [Entries-1:0] evict_range;
  logic [Entries-1:0] tracker_range;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      request_range[entry] = entry < REQ_ENTRIES;
      snoop_range[entry]   = entry >= SNOOP_BASE && entry < HT_ENTRIES;
      evict_range[entry]   = entry >= EVICT_BASE;
      tracker_range[entry] = entry < HT_ENTRIES;
    end
  end

  // ---------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------

  logic         [  Entries-1:0] valid_q;
  ht_phase_e                    phase_q        [Entries];
  ht_kind_e                     kind_q         [Entries];
  node_t                        req_node_q     [Entries];
  txn_t                         req_txn_q      [Entries];
  sl_tag_t                      snp_tag_q      [Entries];
  lb_id_t                       buffer_q       [Entries];
  logic         [  Entries-1:0] buf_held_q;
  logic         [  Entries-1:0] amap_wait_q;
  logic         [  Entries-1:0] refused_q;

  // Chain of entries for one line
  logic         [  Entries-1:0] linked_q;
  logic         [  Entries-1:0] tail_q;
  logic         [  Entries-1:0] next_valid_q;
  index_t                       next_q         [Entries];

  // Line state held while the line is busy
  exd_state_t                   state_q        [Entries];
  logic         [  Entries-1:0] state_known_q;
  logic         [  Entries-1:0] has_way_q;
  logic         [DIR_WAY_W-1:0] way_q          [Entries];
  logic         [  Entries-1:0] unknown_q;
  logic         [  Entries-1:0] own_alloc_q;
  logic         [  Entries-1:0] dir_clean_q;
  logic         [  Entries-1:0] dir_wait_q;
  logic         [  Entries-1:0] alloc_op_q;

  // Work still to do
  logic         [  Entries-1:0] need_reserve_q;
  logic         [  Entries-1:0] has_reserve_q;
  logic         [  Entries-1:0] cancel_pend_q;
  logic         [  Entries-1:0] need_buffer_q;
  logic         [  Entries-1:0] sock_pend_q;
  logic         [  Entries-1:0] sock_wait_q;
  sl_op_e                       sock_op_q      [Entries];
  logic         [  Entries-1:0] rsp_pend_q;
  logic         [  Entries-1:0] rsp_early_q;
  logic         [  Entries-1:0] rsp_data_q;
  logic         [  Entries-1:0] rsp_stale_q;
  fab_op_e                      rsp_op_q       [Entries];
  ack_cnt_t                     ack_cnt_q      [Entries];
  logic         [  Entries-1:0] fwd_pend_q;
  fab_op_e                      fwd_op_q       [Entries];
  node_t                        fwd_dst_q      [Entries];
  logic         [  Entries-1:0] to_home_q;
  node_mask_t                   inv_mask_q     [Entries];
  ack_cnt_t                     acks_wait_q    [Entries];
  logic         [  Entries-1:0] data_wait_q;
  ht_data_use_e                 data_use_q     [Entries];
  logic         [  Entries-1:0] snp_pend_q;
  mesi_e                        snp_state_q    [Entries];
  logic         [  Entries-1:0] free_pend_q;

  // Socket snoop race
  exd_state_t                   base_state_q   [Entries];
  logic         [  Entries-1:0] snoop_behind_q;
  logic         [  Entries-1:0] side_q;
  index_t                       host_q         [Entries];
  logic         [  Entries-1:0] pass_data_q;

  // Line of every entry, and the registered CAM match
  logic         [  Entries-1:0] match;
  line_addr_t   [  Entries-1:0] lines;

  logic                         up_q;
  logic                         live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Accept nothing in reset. The reset term is needed because the flops
  // clear only at the next edge.
  assign live = up_q && rst_n;

  // ---------------------------------------------------------------------
  // Free entries, picked a cycle ahead
  // ---------------------------------------------------------------------

  // A pick stays until it is claimed, so an offer that waits keeps its id

  logic                 req_free_valid_q;
  index_t               req_free_q;
  logic                 snp_free_valid_q;
  index_t               snp_free_q;
  logic                 evict_free_valid_q;
  index_t               evict_free_q;
  logic   [Entries-1:0] claim_vec;
  logic                 req_free_found;
  index_t               req_free_index;
  logic                 snp_free_found;
  index_t               snp_free_index;
  logic                 evict_free_found;
  index_t               evict_free_index;

  // verilator lint_off UNUSEDSIGNAL
  logic   [Entries-1:0] req_free_onehot;
  logic   [Entries-1:0] snp_free_onehot;
  logic   [Entries-1:0] evict_free_onehot;
  // verilator lint_on UNUSEDSIGNAL

  bnc_ffs #(
      .N(Entries)
  ) u_req_free (
      .request(~valid_q & ~claim_vec & request_range),
      .found  (req_free_found),
      .onehot (req_free_onehot),
      .index  (req_free_index)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_snp_free (
      .request(~valid_q & ~claim_vec & snoop_range),
      .found  (snp_free_found),
      .onehot (snp_free_onehot),
      .index  (snp_free_index)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_evict_free (
      .request(~valid_q & ~claim_vec & evict_range),
      .found  (evict_free_found),
      .onehot (evict_free_onehot),
      .index  (evict_free_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_free_valid_q   <= 1'b0;
      req_free_q         <= '0;
      snp_free_valid_q   <= 1'b0;
      snp_free_q         <= '0;
      evict_free_valid_q <= 1'b0;
      evict_free_q       <= '0;
    end else begin
      if (!req_free_valid_q || claim_vec[req_free_q]) begin
        req_free_valid_q <= req_free_found;
        req_free_q       <= req_free_index;
      end
      if (!snp_free_valid_q || claim_vec[snp_free_q]) begin
        snp_free_valid_q <= snp_free_found;
        snp_free_q       <= snp_free_index;
      end
      if (!evict_free_valid_q || claim_vec[evict_free_q]) begin
        evict_free_valid_q <= evict_free_found;
        evict_free_q       <= evict_free_index;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Eviction buffer credits and victim queue
  // ---------------------------------------------------------------------

  logic    [CountW-1:0] evict_used_q;
  logic    [CountW-1:0] alloc_out_q;
  logic    [       2:0] victim_count;
  logic                 credit_ok;
  logic                 victim_push;
  logic                 victim_in_ready;
  logic                 victim_valid;
  logic                 victim_take;
  victim_t              victim_head;
  logic                 alloc_issue;
  logic                 alloc_answer;
  logic                 evict_release;

  assign credit_ok = (evict_used_q + alloc_out_q + CountW'(victim_count)) < CountW'(EVICT_ENTRIES);
  assign victim_push = exd.rsp_valid && exd.rsp_victim_valid;

  bnc_fifo #(
      .WIDTH($bits(victim_t)),
      .DEPTH(VictimDepth)
  ) u_victims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (victim_push),
      .in_ready (victim_in_ready),
      .in_data  ({exd.rsp_victim_line, exd.rsp_victim_state}),
      .out_valid(victim_valid),
      .out_ready(victim_take),
      .out_data (victim_head),
      .count    (victim_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_used_q <= '0;
      alloc_out_q  <= '0;
    end else begin
      evict_used_q <= evict_used_q + CountW'(victim_take) - CountW'(evict_release);
      alloc_out_q  <= alloc_out_q + CountW'(alloc_issue) - CountW'(alloc_answer);
    end
  end

  // ---------------------------------------------------------------------
  // Directory port: entry operations first, then new lines
  // ---------------------------------------------------------------------

  logic       [Entries-1:0] res_block;
  logic       [Entries-1:0] want_op;
  logic                     op_valid;
  index_t                   op_index;
  logic                     op_take;
  dir_op_e                  op_code;
  exd_state_t               op_state;
  logic                     op_quiet;
  logic                     op_last;
  logic                     op_alloc;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      want_op[entry] = valid_q[entry] && !res_block[entry] && (
          (phase_q[entry] == HP_ALLOC && credit_ok) ||
          (phase_q[entry] == HP_RETIRE && !next_valid_q[entry] && has_way_q[entry] && !dir_wait_q[entry]) ||
          (phase_q[entry] == HP_UNMARK && !next_valid_q[entry]));
    end
  end

  bnc_ht_pick #(
      .N(Entries)
  ) u_op_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_op),
      .accept (op_take),
      .valid  (op_valid),
      .index  (op_index)
  );

  // Choose the operation of the picked entry
  always_comb begin
    op_code  = DIR_UNMARK;
    op_state = state_q[op_index];
    op_quiet = 1'b1;
    op_last  = 1'b1;
    op_alloc = 1'b0;
    case (phase_q[op_index])
      HP_ALLOC: begin
        op_code = DIR_ALLOCATE;
        op_state = kind_q[op_index] == HK_RD_SHARED ? ht_fresh_state(req_node_q[op_index]) :
            ht_gone_state(req_node_q[op_index]);
        op_quiet = 1'b0;
        op_last = 1'b0;
        op_alloc = 1'b1;
      end
      HP_RETIRE: begin
        if (state_q[op_index].kind == EXD_INVALID) begin
          op_code = DIR_UPDATE;
        end else if (!dir_clean_q[op_index]) begin
          op_code = DIR_UPDATE;
          op_last = 1'b0;
        end
      end
      default: begin
      end
    endcase
  end

  // New line from the fabric or from a socket snoop
  logic       cam_lock_q;
  logic       cam_lock_snoop_q;
  logic       write_offer_q;
  logic       write_block;
  logic       res_snoop_q;
  logic       snp_candidate;
  logic       req_candidate;
  logic       req_needs_alloc;
  logic       cam_offer;
  logic       cam_snoop;
  logic       cam_take;
  logic       sel_cam;
  index_t     cam_index;
  line_addr_t cam_line;
  dir_op_e    cam_op;
  exd_state_t cam_state;
  ht_kind_e   cam_kind;
  pkt_t       req_pkt;

  assign req_pkt = fab_req.pkt;
  assign req_needs_alloc = req_pkt.hdr.opcode != F_PUTM;
  assign snp_candidate = live && sock_snp.req_valid && snp_free_valid_q && !victim_valid &&
                         !write_offer_q;
  assign req_candidate = live && fab_req.valid && req_free_valid_q && !victim_valid &&
                         (!req_needs_alloc || credit_ok);

  // A new line is offered only when no entry operation waits, and an offer
  // that was not taken is offered again unchanged.
  assign sel_cam = cam_lock_q || !op_valid;
  assign cam_snoop = cam_lock_q ? cam_lock_snoop_q : snp_candidate;
  assign cam_offer = live && sel_cam && (cam_lock_q || snp_candidate || req_candidate);
  assign cam_take = cam_offer && exd.req_ready;
  assign op_take = !sel_cam && op_valid && exd.req_ready;
  assign cam_index = cam_snoop ? snp_free_q : req_free_q;
  assign cam_line = cam_snoop ? line_of(sock_snp.req_addr) : line_of(req_pkt.hdr.addr);

  always_comb begin
    cam_kind = HK_RD_SHARED;
    if (cam_snoop) begin
      cam_kind = sock_snp.req_opcode == SL_SNP_DATA ? HK_SNP_DATA : HK_SNP_INV;
    end else begin
      case (req_pkt.hdr.opcode)
        F_RD_OWN: cam_kind = HK_RD_OWN;
        F_UPGRADE: cam_kind = HK_UPGRADE;
        F_PUTM: cam_kind = HK_PUTM;
        default: cam_kind = HK_RD_SHARED;
      endcase
    end
  end

  // Reads allocate at once, placing the state they give a HOME line. A
  // snoop's mark carries a fixed state, because the fabric request beside
  // it can change while the snoop's offer waits.
  always_comb begin
    cam_op    = DIR_MARK;
    cam_state = ht_home_state();
    if (!cam_snoop) begin
      cam_state = ht_fresh_state(req_pkt.hdr.req_node);
    end
    if (!cam_snoop && req_needs_alloc) begin
      cam_op = DIR_ALLOCATE;
      if (cam_kind != HK_RD_SHARED) begin
        cam_state = ht_gone_state(req_pkt.hdr.req_node);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_lock_q       <= 1'b0;
      cam_lock_snoop_q <= 1'b0;
    end else begin
      cam_lock_q       <= cam_offer && !exd.req_ready;
      cam_lock_snoop_q <= cam_snoop;
    end
  end

  assign alloc_issue = (cam_take && cam_op == DIR_ALLOCATE) || (op_take && op_alloc);

  assign exd.req_valid = sel_cam ? cam_offer : op_valid;
  assign exd.req_op = sel_cam ? cam_op : op_code;
  assign exd.req_line = sel_cam ? cam_line : lines[op_index];
  assign exd.req_state = sel_cam ? cam_state : op_state;
  assign exd.req_way = sel_cam ? '0 : way_q[op_index];
  assign exd.req_id    = sel_cam ? TXN_W'(cam_index)
                                 : (TXN_W'(op_index) | (TXN_W'(op_quiet) << DIR_QUIET_BIT));

  assign fab_req.ready = cam_take && !cam_snoop;
  assign sock_snp.req_ready = cam_take && cam_snoop;

  // Victims use the CAM port in cycles without a new line
  logic   evict_claim;
  index_t evict_index;

  assign victim_take = victim_valid && !cam_take;
  assign evict_claim = victim_take;
  assign evict_index = evict_free_q;

  always_comb begin
    claim_vec = '0;
    if (cam_take) begin
      claim_vec[cam_index] = 1'b1;
    end
    if (evict_claim) begin
      claim_vec[evict_index] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Line CAM
  // ---------------------------------------------------------------------

  bnc_ht_cam #(
      .ENTRIES(Entries)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(cam_take || victim_take),
      .search_line (cam_take ? cam_line : victim_head.line),
      .entry_valid (valid_q),
      .write_valid (cam_take || victim_take),
      .write_index (cam_take ? cam_index : evict_index),
      .write_line  (cam_take ? cam_line : victim_head.line),
      .match       (match),
      .lines       (lines)
  );

  // ---------------------------------------------------------------------
  // Resolve: link behind the line's tail, or become its active entry
  // ---------------------------------------------------------------------

  logic                 res_valid_q;
  logic                 res_victim_q;
  index_t               res_index_q;
  logic   [Entries-1:0] res_tail_vec;
  logic                 res_tail_found;
  index_t               res_tail_index;
  logic   [Entries-1:0] res_head_vec;
  logic                 res_head_found;
  index_t               res_head_index;
  logic                 res_chain;
  logic   [Entries-1:0] res_active_vec;
  logic                 res_active_found;
  index_t               res_active_index;
  logic                 res_insert;

  // verilator lint_off UNUSEDSIGNAL
  logic   [Entries-1:0] res_tail_onehot;
  logic   [Entries-1:0] res_head_onehot;
  logic   [Entries-1:0] res_active_onehot;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q  <= 1'b0;
      res_victim_q <= 1'b0;
      res_snoop_q  <= 1'b0;
      res_index_q  <= '0;
    end else begin
      res_valid_q  <= cam_take || victim_take;
      res_victim_q <= !cam_take;
      res_snoop_q  <= cam_take && cam_snoop;
      res_index_q  <= cam_take ? cam_index : evict_index;
    end
  end

  assign res_tail_vec   = match & valid_q & tail_q;
  assign res_head_vec   = match & valid_q & ~linked_q & tracker_range;
  assign res_chain      = |(match & valid_q & tracker_range);

  // A socket snoop waits directly behind the line's active entry, ahead of
  // the requests linked there, because those may need the socket
  assign res_active_vec = match & valid_q & ~linked_q;
  assign res_insert     = res_snoop_q && res_active_found;

  bnc_ffs #(
      .N(Entries)
  ) u_res_active (
      .request(res_active_vec),
      .found  (res_active_found),
      .onehot (res_active_onehot),
      .index  (res_active_index)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_res_tail (
      .request(res_tail_vec),
      .found  (res_tail_found),
      .onehot (res_tail_onehot),
      .index  (res_tail_index)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_res_head (
      .request(res_head_vec),
      .found  (res_head_found),
      .onehot (res_head_onehot),
      .index  (res_head_index)
  );

  // Hold back the final steps of an entry that a new line is resolving against
  assign res_block = (res_valid_q && !res_victim_q) ? match : '0;

  // ---------------------------------------------------------------------
  // Address check
  // ---------------------------------------------------------------------

  logic   amap_p1_valid_q;
  index_t amap_p1_index_q;
  logic   amap_p2_valid_q;
  index_t amap_p2_index_q;
  node_t  amap_p1_node_q;
  node_t  amap_p2_node_q;
  logic   amap_bad;

  assign amap.lookup_valid = cam_take && !cam_snoop;
  assign amap.lookup_addr  = req_pkt.hdr.addr;
  assign amap.lookup_src   = req_pkt.hdr.src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amap_p1_valid_q <= 1'b0;
      amap_p2_valid_q <= 1'b0;
    end else begin
      amap_p1_valid_q <= cam_take && !cam_snoop;
      amap_p2_valid_q <= amap_p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    amap_p1_index_q <= cam_index;
    amap_p1_node_q  <= req_pkt.hdr.src;
    amap_p2_index_q <= amap_p1_index_q;
    amap_p2_node_q  <= amap_p1_node_q;
  end

  assign amap_bad = amap.result_status != AMAP_LOCAL;

  // Log a refused request
  logic                  err_valid_q;
  pa_t                   err_addr_q;
  logic [APB_DATA_W-1:0] err_detail_q;
  logic                  home_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      home_req_q  <= 1'b0;
    end else begin
      err_valid_q <= amap_p2_valid_q && amap_bad;
      home_req_q  <= cam_take && !cam_snoop;
    end
  end

  always_ff @(posedge clk) begin
    err_addr_q <= pa_of(lines[amap_p2_index_q]);
    err_detail_q <= (APB_DATA_W'(amap.result_status)) | (APB_DATA_W'(amap_p2_node_q) << 8) |
                    (APB_DATA_W'(1) << 16);
  end

  assign err.err_valid = err_valid_q;
  assign err.err_class = ERR_DECODE;
  assign err.err_addr = err_addr_q;
  assign err.err_detail = err_detail_q;

  // The export directory counts its own evictions
  assign err.event_pulse = EVENTS'(home_req_q) << EV_HOME_REQ;

  // ---------------------------------------------------------------------
  // Directory answers
  // ---------------------------------------------------------------------

  logic   rsp_mine;
  index_t rsp_index;
  logic   rsp_gain;
  logic   rsp_head;
  logic   rsp_alloc_op;
  logic   decide_block;
  index_t relink_index;

  assign rsp_index    = exd.rsp_id[IndexW-1:0];
  assign rsp_mine     = exd.rsp_valid && !exd.rsp_id[DIR_QUIET_BIT] && dir_wait_q[rsp_index];
  assign rsp_alloc_op = alloc_op_q[rsp_index];
  assign rsp_gain     = exd.rsp_hit || (rsp_alloc_op && !exd.rsp_full);
  assign rsp_head     = rsp_mine && phase_q[rsp_index] == HP_DIR;
  assign alloc_answer = rsp_mine && rsp_alloc_op;

  // Decisions wait while a victim is on its way into the eviction buffer,
  // so that an entry of the victim's line is linked behind it first.
  assign decide_block = victim_valid || (res_valid_q && res_victim_q);
  assign relink_index = res_head_index;

  // ---------------------------------------------------------------------
  // Decision, from a directory answer or a waiting entry
  // ---------------------------------------------------------------------

  logic       [Entries-1:0] want_decide;
  logic                     decide_pick_valid;
  index_t                   decide_pick;
  logic                     bypass;
  logic                     decide_valid;
  index_t                   decide_index;
  exd_state_t               decide_state;
  logic                     decide_has_way;
  logic                     decide_own_alloc;
  logic                     decide_unknown;
  ht_plan_t                 plan;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      want_decide[entry] = valid_q[entry] && phase_q[entry] == HP_DECIDE && !dir_wait_q[entry] &&
                           !amap_wait_q[entry] && !decide_block;
    end
  end

  assign bypass = rsp_head && !state_known_q[rsp_index] && !amap_wait_q[rsp_index] && !decide_block;

  bnc_ht_pick #(
      .N(Entries)
  ) u_decide_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_decide),
      .accept (!bypass),
      .valid  (decide_pick_valid),
      .index  (decide_pick)
  );

  assign decide_valid = bypass || decide_pick_valid;
  assign decide_index = bypass ? rsp_index : decide_pick;

  always_comb begin
    decide_state     = state_q[decide_index];
    decide_has_way   = has_way_q[decide_index];
    decide_own_alloc = own_alloc_q[decide_index];
    decide_unknown   = unknown_q[decide_index];
    if (bypass) begin
      decide_state     = exd.rsp_hit ? exd_state_t'(exd.rsp_state) : ht_home_state();
      decide_has_way   = rsp_gain;
      decide_own_alloc = rsp_alloc_op && !exd.rsp_hit && !exd.rsp_full;
      decide_unknown   = exd.rsp_unknown;
    end
  end

  bnc_ht_decide u_decide (
      .kind      (kind_q[decide_index]),
      .state     (decide_state),
      .has_way   (decide_has_way),
      .own_alloc (decide_own_alloc),
      .unknown   (decide_unknown),
      .refused   (refused_q[decide_index]),
      .requester (req_node_q[decide_index]),
      .home_node (cfg.node_id),
      .node_count(cfg.node_count),
      .plan      (plan)
  );

  // ---------------------------------------------------------------------
  // Work offered to the outputs
  // ---------------------------------------------------------------------

  logic [Entries-1:0] run;
  logic [Entries-1:0] socket_done;
  logic [Entries-1:0] want_reserve;
  logic [Entries-1:0] want_cancel;
  logic [Entries-1:0] want_buffer;
  logic [Entries-1:0] want_sock;
  logic [Entries-1:0] want_rsp;
  logic [Entries-1:0] want_fwd;
  logic [Entries-1:0] want_snp;
  logic [Entries-1:0] want_free;
  logic [Entries-1:0] work_done;
  logic [Entries-1:0] want_release;
  logic [Entries-1:0] sock_write;
  logic [Entries-1:0] sock_read;
  logic [Entries-1:0] drop_write;
  logic [Entries-1:0] want_side;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      run[entry] = valid_q[entry] && phase_q[entry] == HP_RUN;
      socket_done[entry] = !need_reserve_q[entry] && !need_buffer_q[entry] && !sock_pend_q[entry] &&
                           !sock_wait_q[entry];
      want_reserve[entry] = valid_q[entry] && need_reserve_q[entry] &&
                            (run[entry] || (phase_q[entry] == HP_DIR && !(rsp_mine && rsp_index == index_t'(entry))));
      want_cancel[entry] = valid_q[entry] && cancel_pend_q[entry];
      want_buffer[entry] = run[entry] && !need_reserve_q[entry] && need_buffer_q[entry];
      sock_write[entry] = sock_op_q[entry] inside {SL_WB_MTOI, SL_WB_MTOS};
      sock_read[entry] = sock_op_q[entry] inside {SL_RD_SHARED, SL_RD_OWN};
      want_sock[entry] = run[entry] && sock_pend_q[entry] && !need_reserve_q[entry] &&
                         !need_buffer_q[entry] &&
                         !(sock_write[entry] && (write_block || snoop_behind_q[entry]));
      drop_write[entry] = run[entry] && sock_pend_q[entry] && sock_write[entry] &&
                          snoop_behind_q[entry];
      want_side[entry] = run[entry] && snoop_behind_q[entry] && sock_read[entry] &&
                         (sock_pend_q[entry] || sock_wait_q[entry]);
      want_rsp[entry] = run[entry] && rsp_pend_q[entry] && (rsp_early_q[entry] || socket_done[entry]);
      want_fwd[entry] = run[entry] && !need_reserve_q[entry] &&
                        (fwd_pend_q[entry] || (|inv_mask_q[entry] && socket_done[entry]));
      want_snp[entry] = run[entry] && snp_pend_q[entry] && acks_wait_q[entry] == '0 &&
                        !data_wait_q[entry] && !need_reserve_q[entry];
      want_free[entry] = run[entry] && free_pend_q[entry] && buf_held_q[entry] && socket_done[entry] &&
                         !(rsp_pend_q[entry] && rsp_data_q[entry]) && !data_wait_q[entry] &&
                         !snp_pend_q[entry];
      work_done[entry] = run[entry] && socket_done[entry] && !rsp_pend_q[entry] && !fwd_pend_q[entry] &&
                         inv_mask_q[entry] == '0 && acks_wait_q[entry] == '0 && !data_wait_q[entry] &&
                         !snp_pend_q[entry] && (!buf_held_q[entry] || pass_data_q[entry]) &&
                         !dir_wait_q[entry] &&
                         !cancel_pend_q[entry] && !has_reserve_q[entry];
      want_release[entry] = valid_q[entry] && !res_block[entry] && (
          (phase_q[entry] == HP_RETIRE && !dir_wait_q[entry] && (next_valid_q[entry] || !has_way_q[entry])) ||
          (phase_q[entry] == HP_UNMARK && next_valid_q[entry]));
    end
  end

  // Output picks and packets
  logic       reserve_valid;
  index_t     reserve_index;
  logic       buffer_valid;
  index_t     buffer_index;
  logic       free_valid;
  index_t     free_index;
  logic       cancel_valid;
  index_t     cancel_index;
  logic       sock_valid;
  index_t     sock_index;
  logic       snp_valid;
  index_t     snp_index;
  logic       rsp_valid;
  index_t     rsp_pick;
  logic       fwd_valid;
  index_t     fwd_pick;
  logic       fwd_inv;
  node_mask_t fwd_mask;
  node_mask_t inv_onehot;

  bnc_ht_send #(
      .ENTRIES(Entries)
  ) u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .node_id      (cfg.node_id),
      .want_reserve (want_reserve),
      .want_buffer  (want_buffer),
      .want_free    (want_free),
      .want_cancel  (want_cancel),
      .want_sock    (want_sock),
      .want_snp     (want_snp),
      .want_rsp     (want_rsp),
      .want_fwd     (want_fwd),
      .lines        (lines),
      .buffer       (buffer_q),
      .buf_held     (buf_held_q),
      .sock_op      (sock_op_q),
      .snp_state    (snp_state_q),
      .snp_tag      (snp_tag_q),
      .rsp_op       (rsp_op_q),
      .req_node     (req_node_q),
      .req_txn      (req_txn_q),
      .ack_cnt      (ack_cnt_q),
      .rsp_stale    (rsp_stale_q),
      .rsp_data     (rsp_data_q),
      .fwd_pend     (fwd_pend_q),
      .fwd_op       (fwd_op_q),
      .fwd_dst      (fwd_dst_q),
      .to_home      (to_home_q),
      .inv_mask     (inv_mask_q),
      .reserve_valid(reserve_valid),
      .reserve_index(reserve_index),
      .buffer_valid (buffer_valid),
      .buffer_index (buffer_index),
      .free_valid   (free_valid),
      .free_index   (free_index),
      .cancel_valid (cancel_valid),
      .cancel_index (cancel_index),
      .sock_valid   (sock_valid),
      .sock_index   (sock_index),
      .snp_valid    (snp_valid),
      .snp_index    (snp_index),
      .rsp_valid    (rsp_valid),
      .rsp_pick     (rsp_pick),
      .fwd_valid    (fwd_valid),
      .fwd_pick     (fwd_pick),
      .fwd_inv      (fwd_inv),
      .fwd_mask     (fwd_mask),
      .inv_onehot   (inv_onehot),
      .lb           (lb),
      .sock         (sock),
      .sock_snp     (sock_snp),
      .fab_rsp_out  (fab_rsp_out),
      .fab_fwd_out  (fab_fwd_out)
  );

  // Entry release without a directory write
  logic   release_valid;
  index_t release_index;
  index_t handover_index;
  logic   handover;

  bnc_ht_pick #(
      .N(Entries)
  ) u_release_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(want_release),
      .accept (1'b1),
      .valid  (release_valid),
      .index  (release_index)
  );

  assign handover = release_valid && next_valid_q[release_index];

  // Keep socket writes away from a socket snoop. A write that is already
  // offered holds the snoop back, and no new write is offered while a snoop
  // waits at the input or resolves, so no write is issued after a snoop of
  // its line has reached the tracker.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_offer_q <= 1'b0;
    end else begin
      write_offer_q <= sock_valid && sock.req_has_data && !sock.req_ready;
    end
  end

  assign write_block = !write_offer_q && (sock_snp.req_valid || res_snoop_q);

  // Serve a waiting snoop beside an active entry that waits on the socket
  logic side_found;
  index_t side_host;
  index_t side_snoop;
  logic side_start;

  // verilator lint_off UNUSEDSIGNAL
  logic [Entries-1:0] side_onehot;
  // verilator lint_on UNUSEDSIGNAL

  bnc_ffs #(
      .N(Entries)
  ) u_side (
      .request(want_side),
      .found  (side_found),
      .onehot (side_onehot),
      .index  (side_host)
  );

  // The chain is left alone while a new line resolves against it
  assign side_start = side_found && !res_valid_q;
  assign side_snoop = next_q[side_host];

  // A side snoop's state change reaches its host entry
  logic   side_apply;
  index_t side_target;
  logic   side_cleared;

  assign side_target = host_q[decide_index];
  assign side_apply = decide_valid && side_q[decide_index];
  assign side_cleared = side_apply && plan.state.kind == EXD_INVALID && decide_state.kind != EXD_INVALID;
  assign handover_index = next_q[release_index];
  assign evict_release  = (release_valid && evict_range[release_index]) ||
                          (op_take && op_last && evict_range[op_index]);

  // ---------------------------------------------------------------------
  // Responses to the home
  // ---------------------------------------------------------------------

  index_t home_index;
  logic   home_ack;
  logic   home_data;

  assign fab_rsp.ready = live;
  assign home_index    = fab_rsp.pkt.hdr.home_txn[IndexW-1:0];
  assign home_ack      = fab_rsp.valid && fab_rsp.ready && fab_rsp.pkt.hdr.opcode == F_INV_ACK;
  assign home_data     = fab_rsp.valid && fab_rsp.ready && fab_rsp.pkt.hdr.opcode == F_HOME_DATA;

  index_t sock_rsp_index;
  logic   sock_rsp;

  assign sock_rsp_index = sock.rsp_tag[IndexW-1:0];
  assign sock_rsp       = sock.rsp_valid && sock.rsp_ready;

  // ---------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q      <= '0;
      linked_q     <= '0;
      tail_q       <= '0;
      next_valid_q <= '0;
      dir_wait_q   <= '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        phase_q[entry] <= HP_IDLE;
      end
    end else begin
      // Claim a new line's entry
      if (cam_take) begin
        valid_q[cam_index]      <= 1'b1;
        phase_q[cam_index]      <= HP_RES;
        linked_q[cam_index]     <= 1'b0;
        tail_q[cam_index]       <= 1'b0;
        next_valid_q[cam_index] <= 1'b0;
        dir_wait_q[cam_index]   <= 1'b1;
      end

      // Claim an eviction entry for a victim
      if (evict_claim) begin
        valid_q[evict_index]      <= 1'b1;
        phase_q[evict_index]      <= HP_RES;
        linked_q[evict_index]     <= 1'b0;
        tail_q[evict_index]       <= 1'b0;
        next_valid_q[evict_index] <= 1'b0;
        dir_wait_q[evict_index]   <= 1'b0;
      end

      // Directory answer
      if (rsp_mine) begin
        dir_wait_q[rsp_index] <= 1'b0;
        if (rsp_head) begin
          phase_q[rsp_index] <= HP_DECIDE;
        end
      end

      // Resolve a new line
      if (res_insert) begin
        linked_q[res_index_q]          <= 1'b1;
        phase_q[res_index_q]           <= HP_LINK;
        next_valid_q[res_index_q]      <= next_valid_q[res_active_index];
        tail_q[res_index_q]            <= tail_q[res_active_index];
        next_valid_q[res_active_index] <= 1'b1;
        tail_q[res_active_index]       <= 1'b0;
      end else if (res_valid_q && !res_victim_q) begin
        tail_q[res_index_q] <= 1'b1;
        if (res_tail_found) begin
          linked_q[res_index_q]        <= 1'b1;
          phase_q[res_index_q]         <= HP_LINK;
          next_valid_q[res_tail_index] <= 1'b1;
          tail_q[res_tail_index]       <= 1'b0;
        end else begin
          phase_q[res_index_q] <= HP_DIR;
        end
      end

      // Resolve a victim ahead of any entry of its line
      if (res_valid_q && res_victim_q) begin
        phase_q[res_index_q] <= HP_DECIDE;
        tail_q[res_index_q]  <= !res_chain;
        if (res_head_found) begin
          next_valid_q[res_index_q] <= 1'b1;
          linked_q[relink_index]    <= 1'b1;
          phase_q[relink_index]     <= HP_LINK;
        end
      end

      // Take a waiting snoop out of the chain to serve it beside its host
      if (side_start) begin
        next_valid_q[side_host]  <= next_valid_q[side_snoop];
        tail_q[side_host]        <= tail_q[side_snoop];
        next_valid_q[side_snoop] <= 1'b0;
        tail_q[side_snoop]       <= 1'b0;
        phase_q[side_snoop]      <= HP_DECIDE;
      end

      // Apply a decision
      if (decide_valid) begin
        phase_q[decide_index] <= plan.need_way ? HP_ALLOC : HP_RUN;
      end

      // Issue a directory operation
      if (op_take) begin
        if (op_alloc) begin
          phase_q[op_index]    <= HP_DIR;
          dir_wait_q[op_index] <= 1'b1;
        end else if (op_last) begin
          valid_q[op_index] <= 1'b0;
          phase_q[op_index] <= HP_IDLE;
        end else begin
          phase_q[op_index] <= HP_UNMARK;
        end
      end

      // Finish the work
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (work_done[entry]) begin
          phase_q[entry] <= HP_RETIRE;
        end
      end

      // Release an entry and pass the line to the next one
      if (release_valid) begin
        valid_q[release_index] <= 1'b0;
        phase_q[release_index] <= HP_IDLE;
        if (handover) begin
          linked_q[handover_index] <= 1'b0;
          phase_q[handover_index]  <= HP_DECIDE;
        end
      end
    end
  end

  // Entry contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_held_q     <= '0;
      amap_wait_q    <= '0;
      refused_q      <= '0;
      state_known_q  <= '0;
      has_way_q      <= '0;
      unknown_q      <= '0;
      own_alloc_q    <= '0;
      dir_clean_q    <= '0;
      alloc_op_q     <= '0;
      need_reserve_q <= '0;
      has_reserve_q  <= '0;
      cancel_pend_q  <= '0;
      need_buffer_q  <= '0;
      sock_pend_q    <= '0;
      sock_wait_q    <= '0;
      rsp_pend_q     <= '0;
      rsp_early_q    <= '0;
      rsp_data_q     <= '0;
      rsp_stale_q    <= '0;
      fwd_pend_q     <= '0;
      to_home_q      <= '0;
      data_wait_q    <= '0;
      snp_pend_q     <= '0;
      free_pend_q    <= '0;
      snoop_behind_q <= '0;
      side_q         <= '0;
      pass_data_q    <= '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        inv_mask_q[entry]  <= '0;
        acks_wait_q[entry] <= '0;
      end
    end else begin
      // New line
      if (cam_take) begin
        kind_q[cam_index]         <= cam_kind;
        req_node_q[cam_index]     <= req_pkt.hdr.req_node;
        req_txn_q[cam_index]      <= req_pkt.hdr.req_txn;
        snp_tag_q[cam_index]      <= sock_snp.req_tag;
        buffer_q[cam_index]       <= req_pkt.buffer;
        buf_held_q[cam_index]     <= !cam_snoop && cam_kind == HK_PUTM && req_pkt.has_data;
        amap_wait_q[cam_index]    <= !cam_snoop;
        refused_q[cam_index]      <= 1'b0;
        state_known_q[cam_index]  <= 1'b0;
        has_way_q[cam_index]      <= 1'b0;
        unknown_q[cam_index]      <= 1'b0;
        own_alloc_q[cam_index]    <= 1'b0;
        dir_clean_q[cam_index]    <= 1'b0;
        alloc_op_q[cam_index]     <= cam_op == DIR_ALLOCATE;
        need_reserve_q[cam_index] <= 1'b0;
        has_reserve_q[cam_index]  <= 1'b0;
        cancel_pend_q[cam_index]  <= 1'b0;
        need_buffer_q[cam_index]  <= 1'b0;
        sock_pend_q[cam_index]    <= 1'b0;
        sock_wait_q[cam_index]    <= 1'b0;
        rsp_pend_q[cam_index]     <= 1'b0;
        fwd_pend_q[cam_index]     <= 1'b0;
        inv_mask_q[cam_index]     <= '0;
        acks_wait_q[cam_index]    <= '0;
        data_wait_q[cam_index]    <= 1'b0;
        snp_pend_q[cam_index]     <= 1'b0;
        free_pend_q[cam_index]    <= 1'b0;
        snoop_behind_q[cam_index] <= 1'b0;
        side_q[cam_index]         <= 1'b0;
        pass_data_q[cam_index]    <= 1'b0;
      end

      // Victim
      if (evict_claim) begin
        kind_q[evict_index]         <= HK_EVICT;
        req_node_q[evict_index]     <= cfg.node_id;
        req_txn_q[evict_index]      <= txn_t'(evict_index);
        buf_held_q[evict_index]     <= 1'b0;
        amap_wait_q[evict_index]    <= 1'b0;
        refused_q[evict_index]      <= 1'b0;
        state_q[evict_index]        <= victim_head.state;
        state_known_q[evict_index]  <= 1'b1;
        has_way_q[evict_index]      <= 1'b0;
        unknown_q[evict_index]      <= 1'b0;
        own_alloc_q[evict_index]    <= 1'b0;
        dir_clean_q[evict_index]    <= 1'b0;
        alloc_op_q[evict_index]     <= 1'b0;
        need_reserve_q[evict_index] <= 1'b0;
        has_reserve_q[evict_index]  <= 1'b0;
        cancel_pend_q[evict_index]  <= 1'b0;
        need_buffer_q[evict_index]  <= 1'b0;
        sock_pend_q[evict_index]    <= 1'b0;
        sock_wait_q[evict_index]    <= 1'b0;
        rsp_pend_q[evict_index]     <= 1'b0;
        fwd_pend_q[evict_index]     <= 1'b0;
        inv_mask_q[evict_index]     <= '0;
        acks_wait_q[evict_index]    <= '0;
        data_wait_q[evict_index]    <= 1'b0;
        snp_pend_q[evict_index]     <= 1'b0;
        free_pend_q[evict_index]    <= 1'b0;
        snoop_behind_q[evict_index] <= 1'b0;
        side_q[evict_index]         <= 1'b0;
        pass_data_q[evict_index]    <= 1'b0;
      end

      // Reserve a buffer for a new active read while its directory answer is
      // on the way, so the socket read can leave as soon as it is decided
      if (res_valid_q && !res_victim_q) begin
        need_reserve_q[res_index_q] <= !res_tail_found && !res_insert &&
            kind_q[res_index_q] inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};
      end

      // Address check result
      if (amap_p2_valid_q) begin
        amap_wait_q[amap_p2_index_q] <= 1'b0;
        refused_q[amap_p2_index_q]   <= amap_bad;
      end

      // Directory answer: the way always, the state only for an active entry
      if (rsp_mine) begin
        if (rsp_gain && !side_q[rsp_index]) begin
          has_way_q[rsp_index] <= 1'b1;
          way_q[rsp_index]     <= exd.rsp_way;
        end
        if (rsp_head && !state_known_q[rsp_index]) begin
          state_q[rsp_index]       <= exd.rsp_hit ? exd_state_t'(exd.rsp_state) : ht_home_state();
          state_known_q[rsp_index] <= 1'b1;
          unknown_q[rsp_index]     <= exd.rsp_unknown;
          own_alloc_q[rsp_index]   <= rsp_alloc_op && !exd.rsp_hit && !exd.rsp_full;
        end else if (rsp_head) begin
          own_alloc_q[rsp_index] <= rsp_alloc_op && !exd.rsp_hit && !exd.rsp_full;
        end
      end

      // Mark the active entry that a snoop waits behind
      if (res_insert) begin
        snoop_behind_q[res_active_index] <= 1'b1;
      end

      // Start a snoop beside its host from the state the host was decided on
      if (side_start) begin
        snoop_behind_q[side_host] <= 1'b0;
        side_q[side_snoop]        <= 1'b1;
        state_q[side_snoop]       <= base_state_q[side_host];
        state_known_q[side_snoop] <= 1'b1;
        has_way_q[side_snoop]     <= 1'b0;
        unknown_q[side_snoop]     <= 1'b0;
        own_alloc_q[side_snoop]   <= 1'b0;
      end

      // Apply a decision
      if (decide_valid) begin
        base_state_q[decide_index] <= decide_state;
      end
      if (decide_valid && !plan.need_way) begin
        state_q[decide_index]        <= plan.state;
        state_known_q[decide_index]  <= 1'b1;
        dir_clean_q[decide_index]    <= plan.dir_clean;
        need_reserve_q[decide_index] <= plan.need_reserve && !has_reserve_q[decide_index];
        cancel_pend_q[decide_index]  <= !plan.need_reserve && has_reserve_q[decide_index];
        need_buffer_q[decide_index]  <= plan.need_buffer;
        sock_pend_q[decide_index]    <= plan.sock_pend;
        sock_op_q[decide_index]      <= plan.sock_op;
        rsp_pend_q[decide_index]     <= plan.rsp_pend;
        rsp_early_q[decide_index]    <= plan.rsp_early;
        rsp_op_q[decide_index]       <= plan.rsp_op;
        rsp_data_q[decide_index]     <= plan.rsp_data;
        rsp_stale_q[decide_index]    <= plan.rsp_stale;
        ack_cnt_q[decide_index]      <= plan.ack_cnt;
        fwd_pend_q[decide_index]     <= plan.fwd_pend;
        fwd_op_q[decide_index]       <= plan.fwd_op;
        fwd_dst_q[decide_index]      <= plan.fwd_dst;
        to_home_q[decide_index]      <= plan.to_home;
        inv_mask_q[decide_index]     <= plan.inv_mask;
        acks_wait_q[decide_index]    <= plan.acks_wait;
        data_wait_q[decide_index]    <= plan.data_wait;
        data_use_q[decide_index]     <= plan.data_use;
        snp_pend_q[decide_index]     <= plan.snp_pend;
        snp_state_q[decide_index]    <= plan.snp_state;
        free_pend_q[decide_index]    <= plan.free_pend;
      end
      // A snoop that invalidated the sharers leaves its host's request
      // without Invs, and an Upgrade then gets DataM
      if (side_apply) begin
        base_state_q[side_target] <= plan.state;
      end
      if (side_cleared) begin
        if (kind_q[side_target] == HK_RD_SHARED) begin
          state_q[side_target] <= ht_fresh_state(req_node_q[side_target]);
        end else begin
          inv_mask_q[side_target] <= '0;
          ack_cnt_q[side_target]  <= '0;
          if (rsp_op_q[side_target] == F_GRANT_M) begin
            rsp_op_q[side_target]   <= F_DATA_M;
            rsp_data_q[side_target] <= 1'b1;
          end
        end
      end

      // Drop a socket write for the snoop behind, which takes the data
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (drop_write[entry]) begin
          sock_pend_q[entry] <= 1'b0;
          free_pend_q[entry] <= 1'b0;
          pass_data_q[entry] <= 1'b1;
        end
      end

      if (bypass) begin
        state_known_q[rsp_index] <= 1'b1;
        unknown_q[rsp_index]     <= exd.rsp_unknown;
        own_alloc_q[rsp_index]   <= rsp_alloc_op && !exd.rsp_hit && !exd.rsp_full;
        if (plan.need_way) begin
          state_q[rsp_index] <= decide_state;
        end
      end

      // Directory operation issued
      if (op_take && op_alloc) begin
        alloc_op_q[op_index] <= 1'b1;
      end
      if (op_take && !op_alloc && state_q[op_index].kind == EXD_INVALID) begin
        has_way_q[op_index] <= 1'b0;
      end

      // Pool
      if (reserve_valid && lb.reserve_grant) begin
        need_reserve_q[reserve_index] <= 1'b0;
        has_reserve_q[reserve_index]  <= 1'b1;
      end
      if (cancel_valid) begin
        cancel_pend_q[cancel_index] <= 1'b0;
        has_reserve_q[cancel_index] <= 1'b0;
      end
      if (buffer_valid && lb.alloc_grant) begin
        has_reserve_q[buffer_index] <= 1'b0;
        need_buffer_q[buffer_index] <= 1'b0;
        buffer_q[buffer_index]      <= lb.alloc_id;
        buf_held_q[buffer_index]    <= 1'b1;
      end
      if (free_valid) begin
        buf_held_q[free_index]  <= 1'b0;
        free_pend_q[free_index] <= 1'b0;
      end

      // Socket requests and completions
      if (sock_valid && sock.req_ready) begin
        sock_pend_q[sock_index] <= 1'b0;
        sock_wait_q[sock_index] <= 1'b1;
      end
      if (sock_rsp) begin
        sock_wait_q[sock_rsp_index] <= 1'b0;
      end

      // Snoop answer, whose data buffer the link agent frees
      if (snp_valid && sock_snp.rsp_ready) begin
        snp_pend_q[snp_index] <= 1'b0;
        buf_held_q[snp_index] <= 1'b0;
      end

      // Fabric packets. A line sent with the response now belongs to the
      // packet layer.
      if (rsp_valid && fab_rsp_out.ready) begin
        rsp_pend_q[rsp_pick] <= 1'b0;
        if (rsp_data_q[rsp_pick]) begin
          buf_held_q[rsp_pick]  <= 1'b0;
          free_pend_q[rsp_pick] <= 1'b0;
        end
      end
      if (fwd_valid && fab_fwd_out.ready) begin
        if (fwd_inv) begin
          inv_mask_q[fwd_pick] <= fwd_mask & ~inv_onehot;
        end else begin
          fwd_pend_q[fwd_pick] <= 1'b0;
        end
      end

      // Responses addressed to the home
      if (home_ack) begin
        acks_wait_q[home_index] <= acks_wait_q[home_index] - 1'b1;
      end
      if (home_data) begin
        data_wait_q[home_index]   <= 1'b0;
        has_reserve_q[home_index] <= 1'b0;
        buffer_q[home_index]    <= fab_rsp.pkt.buffer;
        buf_held_q[home_index]  <= 1'b1;
        case (data_use_q[home_index])
          HD_WRITE_S: begin
            sock_pend_q[home_index] <= 1'b1;
            sock_op_q[home_index]   <= SL_WB_MTOS;
          end
          HD_WRITE_I: begin
            sock_pend_q[home_index] <= 1'b1;
            sock_op_q[home_index]   <= SL_WB_MTOI;
          end
          default: begin
          end
        endcase
      end

      // Hand the line to the next entry
      if (handover) begin
        if (pass_data_q[release_index]) begin
          buffer_q[handover_index]   <= buffer_q[release_index];
          buf_held_q[handover_index] <= 1'b1;
        end
        state_q[handover_index]       <= state_q[release_index];
        state_known_q[handover_index] <= 1'b1;
        unknown_q[handover_index]     <= unknown_q[release_index];
        own_alloc_q[handover_index]   <= 1'b0;
        if (has_way_q[release_index]) begin
          has_way_q[handover_index] <= 1'b1;
          way_q[handover_index]     <= way_q[release_index];
        end
      end
    end
  end

  // Chain pointers
  always_ff @(posedge clk) begin
    if (side_start) begin
      next_q[side_host]  <= next_q[side_snoop];
      host_q[side_snoop] <= side_host;
    end
    if (res_insert) begin
      next_q[res_index_q]      <= next_q[res_active_index];
      next_q[res_active_index] <= res_index_q;
    end else if (res_valid_q && !res_victim_q && res_tail_found) begin
      next_q[res_tail_index] <= res_index_q;
    end
    if (res_valid_q && res_victim_q && res_head_found) begin
      next_q[res_index_q] <= relink_index;
    end
  end

  // Ports read only in part
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ports;
  assign unused_ports = ^{cfg.enable, cfg.route, cfg.replay_timeout, cfg.replay_limit, cfg.running,
                          exd.rsp_marked, amap.result_valid, amap.result_home, amap.result_uncached,
                          sock.rsp_opcode, sock.rsp_state, sock.rsp_has_data, sock.rsp_poison,
                          sock.rsp_buffer, sock.rsp_addr, sock_snp.req_has_data, sock_snp.req_buffer, victim_in_ready,
                          fab_rsp.pkt, req_pkt, victim_count, res_tail_onehot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
