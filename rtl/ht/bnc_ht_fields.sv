// Home tracker entry fields

module bnc_ht_fields
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter int unsigned ENTRIES = 96
) (
    input logic                  clk,
    input logic                  rst_n,
    input node_t                 node_id,
          bnc_ht_entry_if.fields ent,
          bnc_ht_event_if.store  ev
);

  ht_kind_e                     kind_q         [ENTRIES];
  node_t                        req_node_q     [ENTRIES];
  txn_t                         req_txn_q      [ENTRIES];
  sl_tag_t                      snp_tag_q      [ENTRIES];
  lb_id_t                       buffer_q       [ENTRIES];
  logic         [  ENTRIES-1:0] buf_held_q;
  logic         [  ENTRIES-1:0] amap_wait_q;
  logic         [  ENTRIES-1:0] refused_q;

  // Line state held while the line is busy
  exd_state_t                   state_q        [ENTRIES];
  logic         [  ENTRIES-1:0] state_known_q;
  logic         [  ENTRIES-1:0] has_way_q;
  logic         [DIR_WAY_W-1:0] way_q          [ENTRIES];
  logic         [  ENTRIES-1:0] unknown_q;
  logic         [  ENTRIES-1:0] applied_q;
  logic         [  ENTRIES-1:0] own_answer_q;
  logic         [  ENTRIES-1:0] update_sent_q;
  logic         [  ENTRIES-1:0] update_wait_q;
  logic         [  ENTRIES-1:0] dir_clean_q;
  logic         [  ENTRIES-1:0] alloc_op_q;

  // Work still to do
  logic         [  ENTRIES-1:0] need_reserve_q;
  logic         [  ENTRIES-1:0] has_reserve_q;
  logic         [  ENTRIES-1:0] cancel_pend_q;
  logic         [  ENTRIES-1:0] need_buffer_q;
  logic         [  ENTRIES-1:0] spare_q;
  logic         [  ENTRIES-1:0] sock_pend_q;
  logic         [  ENTRIES-1:0] sock_wait_q;
  sl_op_e                       sock_op_q      [ENTRIES];
  logic         [  ENTRIES-1:0] rsp_pend_q;
  logic         [  ENTRIES-1:0] rsp_early_q;
  logic         [  ENTRIES-1:0] rsp_data_q;
  logic         [  ENTRIES-1:0] rsp_stale_q;
  fab_op_e                      rsp_op_q       [ENTRIES];
  ack_cnt_t                     ack_cnt_q      [ENTRIES];
  logic         [  ENTRIES-1:0] fwd_pend_q;
  fab_op_e                      fwd_op_q       [ENTRIES];
  node_t                        fwd_dst_q      [ENTRIES];
  logic         [  ENTRIES-1:0] to_home_q;
  node_mask_t                   inv_mask_q     [ENTRIES];
  ack_cnt_t                     acks_wait_q    [ENTRIES];
  logic         [  ENTRIES-1:0] data_wait_q;
  ht_data_use_e                 data_use_q     [ENTRIES];
  logic         [  ENTRIES-1:0] snp_pend_q;
  mesi_e                        snp_state_q    [ENTRIES];
  logic         [  ENTRIES-1:0] free_pend_q;

  // Socket snoop race
  exd_state_t                   base_state_q   [ENTRIES];
  logic         [  ENTRIES-1:0] snoop_behind_q;
  logic         [  ENTRIES-1:0] side_q;
  logic         [  ENTRIES-1:0] pass_data_q;

  // Next entry contents
  ht_kind_e                     kind_d         [ENTRIES];
  node_t                        req_node_d     [ENTRIES];
  txn_t                         req_txn_d      [ENTRIES];
  sl_tag_t                      snp_tag_d      [ENTRIES];
  lb_id_t                       buffer_d       [ENTRIES];
  logic         [  ENTRIES-1:0] buf_held_d;
  logic         [  ENTRIES-1:0] amap_wait_d;
  logic         [  ENTRIES-1:0] refused_d;
  exd_state_t                   state_d        [ENTRIES];
  logic         [  ENTRIES-1:0] state_known_d;
  logic         [  ENTRIES-1:0] has_way_d;
  logic         [DIR_WAY_W-1:0] way_d          [ENTRIES];
  logic         [  ENTRIES-1:0] unknown_d;
  logic         [  ENTRIES-1:0] applied_d;
  logic         [  ENTRIES-1:0] own_answer_d;
  logic         [  ENTRIES-1:0] update_sent_d;
  logic         [  ENTRIES-1:0] update_wait_d;
  logic         [  ENTRIES-1:0] dir_clean_d;
  logic         [  ENTRIES-1:0] alloc_op_d;
  logic         [  ENTRIES-1:0] need_reserve_d;
  logic         [  ENTRIES-1:0] has_reserve_d;
  logic         [  ENTRIES-1:0] cancel_pend_d;
  logic         [  ENTRIES-1:0] need_buffer_d;
  logic         [  ENTRIES-1:0] spare_d;
  logic         [  ENTRIES-1:0] sock_pend_d;
  logic         [  ENTRIES-1:0] sock_wait_d;
  sl_op_e                       sock_op_d      [ENTRIES];
  logic         [  ENTRIES-1:0] rsp_pend_d;
  logic         [  ENTRIES-1:0] rsp_early_d;
  logic         [  ENTRIES-1:0] rsp_data_d;
  logic         [  ENTRIES-1:0] rsp_stale_d;
  fab_op_e                      rsp_op_d       [ENTRIES];
  ack_cnt_t                     ack_cnt_d      [ENTRIES];
  logic         [  ENTRIES-1:0] fwd_pend_d;
  fab_op_e                      fwd_op_d       [ENTRIES];
  node_t                        fwd_dst_d      [ENTRIES];
  logic         [  ENTRIES-1:0] to_home_d;
  node_mask_t                   inv_mask_d     [ENTRIES];
  ack_cnt_t                     acks_wait_d    [ENTRIES];
  logic         [  ENTRIES-1:0] data_wait_d;
  ht_data_use_e                 data_use_d     [ENTRIES];
  logic         [  ENTRIES-1:0] snp_pend_d;
  mesi_e                        snp_state_d    [ENTRIES];
  logic         [  ENTRIES-1:0] free_pend_d;
  exd_state_t                   base_state_d   [ENTRIES];
  logic         [  ENTRIES-1:0] snoop_behind_d;
  logic         [  ENTRIES-1:0] side_d;
  logic         [  ENTRIES-1:0] pass_data_d;

  // A snoop moved behind an eviction entry now waits behind that entry
  logic                         relink_valid;
  logic                         relink_snoop;
  logic                         relink_move;

  assign relink_valid = ev.lnk_valid && ev.lnk_victim && ev.lnk_head_found;
  assign relink_snoop = relink_valid && kind_q[ev.lnk_head] inside {HK_SNP_INV, HK_SNP_DATA};
  assign relink_move  = relink_valid && snoop_behind_q[ev.lnk_head];

  // A buffer taken early and then not needed (a GONE line, a refused read)
  // is a spare, freed before anything else uses the entry's buffer field
  logic early_read;
  logic decide_buffer_held;
  logic decide_need_reserve;
  logic decide_spare;
  exd_state_t side_base_state;

  assign early_read = !ev.lnk_tail_found && !ev.lnk_insert &&
      kind_q[ev.lnk_index] inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};

  // Every fabric read asks for its reservation as it enters the line CAM,
  // because a grant asked for in LNK would reach the socket request a cycle
  // too late for the home path. LNK gives it back if the read waits.
  logic cam_read;

  assign cam_read = !ev.cam_snoop && ev.cam_kind inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};
  assign decide_buffer_held = buf_held_q[ev.decide_index];
  assign decide_need_reserve = ev.plan.need_reserve && !has_reserve_q[ev.decide_index] &&
      !(ev.plan.need_buffer && decide_buffer_held);
  assign decide_spare = !ev.plan.need_buffer && decide_buffer_held &&
      kind_q[ev.decide_index] inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};

  // Need of the entry that a reservation answer reaches, after this
  // cycle's link and decision. A new line or victim claims a free entry,
  // which has no reservation under way, so those writes are left out to
  // keep the fabric request off the cancel path.
  logic reserve_kept;

  always_comb begin
    reserve_kept = need_reserve_q[ev.reserve_index];
    if (ev.lnk_valid && !ev.lnk_victim && ev.lnk_index == ev.reserve_index) begin
      reserve_kept = early_read && need_reserve_q[ev.reserve_index];
    end
    if (ev.decide_valid && ev.decide_index == ev.reserve_index) begin
      reserve_kept = decide_need_reserve;
    end
  end

  // First Inv target of a decision, kept in fwd_dst
  logic       decide_inv_found;
  node_t      decide_inv_first;

  // verilator lint_off UNUSEDSIGNAL
  node_mask_t decide_inv_onehot;
  // verilator lint_on UNUSEDSIGNAL

  bnc_ffs #(
      .N(MAX_NODES)
  ) u_decide_inv (
      .request(ev.plan.inv_mask),
      .found  (decide_inv_found),
      .onehot (decide_inv_onehot),
      .index  (decide_inv_first)
  );

  // A snoop started beside a host whose state a side decision writes in
  // the same cycle takes the new state
  assign side_base_state = ev.side_apply && ev.side_target == ev.side_host ? ev.plan.state :
                                                                             base_state_q[ev.side_host];

  // Next contents of every entry
  always_comb begin
    kind_d = kind_q;
    req_node_d = req_node_q;
    req_txn_d = req_txn_q;
    snp_tag_d = snp_tag_q;
    buffer_d = buffer_q;
    buf_held_d = buf_held_q;
    amap_wait_d = amap_wait_q;
    refused_d = refused_q;
    state_d = state_q;
    state_known_d = state_known_q;
    has_way_d = has_way_q;
    way_d = way_q;
    unknown_d = unknown_q;
    applied_d = applied_q;
    own_answer_d = own_answer_q;
    update_sent_d = update_sent_q;
    update_wait_d = update_wait_q;
    dir_clean_d = dir_clean_q;
    alloc_op_d = alloc_op_q;
    need_reserve_d = need_reserve_q;
    has_reserve_d = has_reserve_q;
    cancel_pend_d = cancel_pend_q;
    need_buffer_d = need_buffer_q;
    spare_d = spare_q;
    sock_pend_d = sock_pend_q;
    sock_wait_d = sock_wait_q;
    sock_op_d = sock_op_q;
    rsp_pend_d = rsp_pend_q;
    rsp_early_d = rsp_early_q;
    rsp_data_d = rsp_data_q;
    rsp_stale_d = rsp_stale_q;
    rsp_op_d = rsp_op_q;
    ack_cnt_d = ack_cnt_q;
    fwd_pend_d = fwd_pend_q;
    fwd_op_d = fwd_op_q;
    fwd_dst_d = fwd_dst_q;
    to_home_d = to_home_q;
    inv_mask_d = inv_mask_q;
    acks_wait_d = acks_wait_q;
    data_wait_d = data_wait_q;
    data_use_d = data_use_q;
    snp_pend_d = snp_pend_q;
    snp_state_d = snp_state_q;
    free_pend_d = free_pend_q;
    base_state_d = base_state_q;
    snoop_behind_d = snoop_behind_q;
    side_d = side_q;
    pass_data_d = pass_data_q;

    // New line
    if (ev.cam_take) begin
      kind_d[ev.cam_index] = ev.cam_kind;
      req_node_d[ev.cam_index] = ev.req_pkt.hdr.req_node;
      req_txn_d[ev.cam_index] = ev.req_pkt.hdr.req_txn;
      snp_tag_d[ev.cam_index] = ev.snp_tag;
      buffer_d[ev.cam_index] = ev.req_pkt.buffer;
      buf_held_d[ev.cam_index] = !ev.cam_snoop && ev.cam_kind == HK_PUTM && ev.req_pkt.has_data;
      amap_wait_d[ev.cam_index] = !ev.cam_snoop;
      refused_d[ev.cam_index] = 1'b0;
      state_known_d[ev.cam_index] = 1'b0;
      has_way_d[ev.cam_index] = 1'b0;
      unknown_d[ev.cam_index] = 1'b0;
      applied_d[ev.cam_index] = 1'b0;
      own_answer_d[ev.cam_index] = 1'b0;
      update_sent_d[ev.cam_index] = 1'b0;
      update_wait_d[ev.cam_index] = 1'b0;
      dir_clean_d[ev.cam_index] = 1'b0;
      alloc_op_d[ev.cam_index] = ev.cam_alloc;
      need_reserve_d[ev.cam_index] = cam_read;
      has_reserve_d[ev.cam_index] = 1'b0;
      cancel_pend_d[ev.cam_index] = 1'b0;
      need_buffer_d[ev.cam_index] = 1'b0;
      spare_d[ev.cam_index] = 1'b0;
      sock_pend_d[ev.cam_index] = 1'b0;
      sock_wait_d[ev.cam_index] = 1'b0;
      rsp_pend_d[ev.cam_index] = 1'b0;
      fwd_pend_d[ev.cam_index] = 1'b0;
      inv_mask_d[ev.cam_index] = '0;
      acks_wait_d[ev.cam_index] = '0;
      data_wait_d[ev.cam_index] = 1'b0;
      snp_pend_d[ev.cam_index] = 1'b0;
      free_pend_d[ev.cam_index] = 1'b0;
      snoop_behind_d[ev.cam_index] = 1'b0;
      side_d[ev.cam_index] = 1'b0;
      pass_data_d[ev.cam_index] = 1'b0;
    end

    // Victim
    if (ev.evict_claim) begin
      kind_d[ev.evict_index]         = HK_EVICT;
      req_node_d[ev.evict_index]     = node_id;
      req_txn_d[ev.evict_index]      = txn_t'(ev.evict_index);
      buf_held_d[ev.evict_index]     = 1'b0;
      amap_wait_d[ev.evict_index]    = 1'b0;
      refused_d[ev.evict_index]      = 1'b0;
      state_d[ev.evict_index]        = ev.victim_state;
      state_known_d[ev.evict_index]  = 1'b1;
      has_way_d[ev.evict_index]      = 1'b0;
      unknown_d[ev.evict_index]      = 1'b0;
      applied_d[ev.evict_index]      = 1'b0;
      own_answer_d[ev.evict_index]   = 1'b0;
      update_sent_d[ev.evict_index]  = 1'b0;
      update_wait_d[ev.evict_index]  = 1'b0;
      dir_clean_d[ev.evict_index]    = 1'b0;
      alloc_op_d[ev.evict_index]     = 1'b0;
      need_reserve_d[ev.evict_index] = 1'b0;
      has_reserve_d[ev.evict_index]  = 1'b0;
      cancel_pend_d[ev.evict_index]  = 1'b0;
      need_buffer_d[ev.evict_index]  = 1'b0;
      spare_d[ev.evict_index]        = 1'b0;
      sock_pend_d[ev.evict_index]    = 1'b0;
      sock_wait_d[ev.evict_index]    = 1'b0;
      rsp_pend_d[ev.evict_index]     = 1'b0;
      fwd_pend_d[ev.evict_index]     = 1'b0;
      inv_mask_d[ev.evict_index]     = '0;
      acks_wait_d[ev.evict_index]    = '0;
      data_wait_d[ev.evict_index]    = 1'b0;
      snp_pend_d[ev.evict_index]     = 1'b0;
      free_pend_d[ev.evict_index]    = 1'b0;
      snoop_behind_d[ev.evict_index] = 1'b0;
      side_d[ev.evict_index]         = 1'b0;
      pass_data_d[ev.evict_index]    = 1'b0;
    end

    // Take a buffer for a new active read while its directory answer is
    // on the way, so the socket read can leave as soon as it is decided.
    // A read linked behind its line gives its reservation back.
    if (ev.lnk_valid && !ev.lnk_victim) begin
      need_reserve_d[ev.lnk_index] = early_read && need_reserve_q[ev.lnk_index];
      need_buffer_d[ev.lnk_index]  = early_read;
      if (!early_read && has_reserve_q[ev.lnk_index]) begin
        cancel_pend_d[ev.lnk_index] = 1'b1;
      end
    end

    // Address check result
    if (ev.check_valid) begin
      amap_wait_d[ev.check_index] = 1'b0;
      refused_d[ev.check_index]   = ev.check_bad;
    end

    // Directory answer: the way always, the state only for an active entry
    if (ev.rsp_mine) begin
      applied_d[ev.rsp_index] = ev.rsp_applied;
      if (ev.rsp_gain && !side_q[ev.rsp_index]) begin
        has_way_d[ev.rsp_index] = 1'b1;
        way_d[ev.rsp_index]     = ev.dir_way;
      end
      if (ev.rsp_head) begin
        own_answer_d[ev.rsp_index] = 1'b1;
      end
      if (ev.rsp_head && !state_known_q[ev.rsp_index]) begin
        state_d[ev.rsp_index]       = ev.dir_hit ? exd_state_t'(ev.dir_state) : ht_home_state();
        state_known_d[ev.rsp_index] = 1'b1;
        unknown_d[ev.rsp_index]     = ev.dir_unknown;
      end
    end

    // Final update sent and answered
    if (ev.op_take) begin
      update_sent_d[ev.op_index] = 1'b1;
      update_wait_d[ev.op_index] = 1'b1;
    end
    if (ev.update_done) begin
      update_wait_d[ev.rsp_index] = 1'b0;
    end

    // Evict the entry's own line
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ev.evict_self[entry]) begin
        kind_d[entry] = HK_EVICT;
      end
    end

    // Mark the active entry that a snoop waits behind
    if (ev.res_snoop) begin
      snoop_behind_d = snoop_behind_d | ev.res_link_vec;
    end
    if (relink_snoop || relink_move) begin
      snoop_behind_d[ev.lnk_index] = 1'b1;
      snoop_behind_d[ev.lnk_head]  = 1'b0;
    end

    // Start a snoop beside its host from the state the host was decided on
    if (ev.side_start) begin
      snoop_behind_d[ev.side_host] = 1'b0;
      side_d[ev.side_snoop]        = 1'b1;
      state_d[ev.side_snoop]       = side_base_state;
      state_known_d[ev.side_snoop] = 1'b1;
      has_way_d[ev.side_snoop]     = 1'b0;
      unknown_d[ev.side_snoop]     = 1'b0;
      applied_d[ev.side_snoop]     = 1'b0;
    end

    // Apply a decision
    if (ev.decide_valid) begin
      base_state_d[ev.decide_index] = ev.decide_state;
    end
    if (ev.decide_valid) begin
      state_d[ev.decide_index]        = ev.plan.state;
      state_known_d[ev.decide_index]  = 1'b1;
      dir_clean_d[ev.decide_index]    = ev.plan.dir_clean;
      need_reserve_d[ev.decide_index] = decide_need_reserve;
      cancel_pend_d[ev.decide_index]  = !ev.plan.need_reserve && has_reserve_q[ev.decide_index];
      need_buffer_d[ev.decide_index]  = ev.plan.need_buffer && !decide_buffer_held;
      spare_d[ev.decide_index]        = decide_spare;
      sock_pend_d[ev.decide_index]    = ev.plan.sock_pend;
      sock_op_d[ev.decide_index]      = ev.plan.sock_op;
      rsp_pend_d[ev.decide_index]     = ev.plan.rsp_pend;
      rsp_early_d[ev.decide_index]    = ev.plan.rsp_early;
      rsp_op_d[ev.decide_index]       = ev.plan.rsp_op;
      rsp_data_d[ev.decide_index]     = ev.plan.rsp_data;
      rsp_stale_d[ev.decide_index]    = ev.plan.rsp_stale;
      ack_cnt_d[ev.decide_index]      = ev.plan.ack_cnt;
      fwd_pend_d[ev.decide_index]     = ev.plan.fwd_pend;
      fwd_op_d[ev.decide_index]       = ev.plan.fwd_op;
      fwd_dst_d[ev.decide_index]      = decide_inv_found && !ev.plan.fwd_pend ? decide_inv_first :
                                                                                ev.plan.fwd_dst;
      to_home_d[ev.decide_index]      = ev.plan.to_home;
      inv_mask_d[ev.decide_index]     = ev.plan.inv_mask;
      acks_wait_d[ev.decide_index]    = ev.plan.acks_wait;
      data_wait_d[ev.decide_index]    = ev.plan.data_wait;
      data_use_d[ev.decide_index]     = ev.plan.data_use;
      snp_pend_d[ev.decide_index]     = ev.plan.snp_pend;
      snp_state_d[ev.decide_index]    = ev.plan.snp_state;
      free_pend_d[ev.decide_index]    = ev.plan.free_pend;
    end
    // A snoop that invalidated the sharers leaves its host's request
    // without Invs, and an Upgrade then gets DataM
    if (ev.side_apply) begin
      base_state_d[ev.side_target] = ev.plan.state;
    end
    if (ev.side_cleared) begin
      if (kind_q[ev.side_target] == HK_RD_SHARED) begin
        state_d[ev.side_target]     = ht_fresh_state(req_node_q[ev.side_target]);
        dir_clean_d[ev.side_target] = 1'b0;
      end else begin
        inv_mask_d[ev.side_target] = '0;
        ack_cnt_d[ev.side_target]  = '0;
        if (rsp_op_q[ev.side_target] == F_GRANT_M) begin
          rsp_op_d[ev.side_target]   = F_DATA_M;
          rsp_data_d[ev.side_target] = 1'b1;
        end
      end
    end

    // Drop a socket write for the snoop behind, which takes the data
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ev.drop_write[entry]) begin
        sock_pend_d[entry] = 1'b0;
        free_pend_d[entry] = 1'b0;
        pass_data_d[entry] = 1'b1;
      end
    end

    // Decision made from a directory answer in its own cycle
    if (ev.bypass) begin
      state_known_d[ev.decide_index] = 1'b1;
      unknown_d[ev.decide_index]     = ev.decide_unknown;
    end

    // An update to HOME frees the way
    if (ev.op_take && state_q[ev.op_index].kind == EXD_INVALID) begin
      has_way_d[ev.op_index] = 1'b0;
    end

    // Pool
    // A grant answers a request of two cycles ago. Give it back if the
    // entry's decision has dropped the need for it since.
    if (ev.reserve_valid && ev.reserve_grant) begin
      if (!reserve_kept) begin
        cancel_pend_d[ev.reserve_index] = 1'b1;
      end
      need_reserve_d[ev.reserve_index] = 1'b0;
      has_reserve_d[ev.reserve_index]  = 1'b1;
    end
    if (ev.cancel_valid) begin
      cancel_pend_d[ev.cancel_index] = 1'b0;
      has_reserve_d[ev.cancel_index] = 1'b0;
    end
    if (ev.buffer_valid && ev.alloc_grant) begin
      has_reserve_d[ev.buffer_index] = 1'b0;
      need_buffer_d[ev.buffer_index] = 1'b0;
      buffer_d[ev.buffer_index]      = ev.alloc_id;
      buf_held_d[ev.buffer_index]    = 1'b1;
    end
    if (ev.free_valid) begin
      buf_held_d[ev.free_index] = 1'b0;
      if (spare_q[ev.free_index]) begin
        spare_d[ev.free_index] = 1'b0;
      end else begin
        free_pend_d[ev.free_index] = 1'b0;
      end
    end

    // Socket requests and completions
    if (ev.sock_valid && ev.sock_ready) begin
      sock_pend_d[ev.sock_index] = 1'b0;
      sock_wait_d[ev.sock_index] = 1'b1;
    end
    if (ev.sock_rsp) begin
      sock_wait_d[ev.sock_rsp_index] = 1'b0;
    end

    // Snoop answer, whose data buffer the link agent frees
    if (ev.snp_valid && ev.snp_ready) begin
      snp_pend_d[ev.snp_index] = 1'b0;
      buf_held_d[ev.snp_index] = 1'b0;
    end

    // Fabric packets. A line sent with the response now belongs to the
    // packet layer.
    if (ev.rsp_valid && ev.rsp_ready) begin
      rsp_pend_d[ev.rsp_pick] = 1'b0;
      if (rsp_data_q[ev.rsp_pick]) begin
        buf_held_d[ev.rsp_pick]  = 1'b0;
        free_pend_d[ev.rsp_pick] = 1'b0;
      end
    end
    if (ev.fwd_valid && ev.fwd_ready) begin
      if (ev.fwd_inv) begin
        inv_mask_d[ev.fwd_pick] = ev.fwd_mask & ~ev.inv_onehot;
        fwd_dst_d[ev.fwd_pick]  = ev.inv_next;
      end else begin
        fwd_pend_d[ev.fwd_pick] = 1'b0;
      end
    end

    // Responses addressed to the home
    if (ev.home_ack) begin
      acks_wait_d[ev.home_index] = acks_wait_q[ev.home_index] - 1'b1;
    end
    if (ev.home_data) begin
      data_wait_d[ev.home_index]   = 1'b0;
      has_reserve_d[ev.home_index] = 1'b0;
      buffer_d[ev.home_index]      = ev.home_buffer;
      buf_held_d[ev.home_index]    = 1'b1;
      case (data_use_q[ev.home_index])
        HD_WRITE_S: begin
          sock_pend_d[ev.home_index] = 1'b1;
          sock_op_d[ev.home_index]   = SL_WB_MTOS;
        end
        HD_WRITE_I: begin
          sock_pend_d[ev.home_index] = 1'b1;
          sock_op_d[ev.home_index]   = SL_WB_MTOI;
        end
        default: begin
        end
      endcase
    end

    // Hand the line to the next entry
    if (ev.handover) begin
      if (pass_data_q[ev.release_index]) begin
        buffer_d[ev.handover_index]   = buffer_q[ev.release_index];
        buf_held_d[ev.handover_index] = 1'b1;
      end
      // The next entry keeps the way its own lookup found
      state_d[ev.handover_index]       = state_q[ev.release_index];
      state_known_d[ev.handover_index] = 1'b1;
      unknown_d[ev.handover_index]     = unknown_q[ev.release_index];
      applied_d[ev.handover_index]     = 1'b0;
      own_answer_d[ev.handover_index]  = 1'b0;
    end
  end

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_held_q     <= '0;
      amap_wait_q    <= '0;
      refused_q      <= '0;
      state_known_q  <= '0;
      has_way_q      <= '0;
      unknown_q      <= '0;
      applied_q      <= '0;
      own_answer_q   <= '0;
      update_sent_q  <= '0;
      update_wait_q  <= '0;
      dir_clean_q    <= '0;
      alloc_op_q     <= '0;
      need_reserve_q <= '0;
      has_reserve_q  <= '0;
      cancel_pend_q  <= '0;
      need_buffer_q  <= '0;
      spare_q        <= '0;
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
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        inv_mask_q[entry]  <= '0;
        acks_wait_q[entry] <= '0;
      end
    end else begin
      kind_q <= kind_d;
      req_node_q <= req_node_d;
      req_txn_q <= req_txn_d;
      snp_tag_q <= snp_tag_d;
      buffer_q <= buffer_d;
      buf_held_q <= buf_held_d;
      amap_wait_q <= amap_wait_d;
      refused_q <= refused_d;
      state_q <= state_d;
      state_known_q <= state_known_d;
      has_way_q <= has_way_d;
      way_q <= way_d;
      unknown_q <= unknown_d;
      applied_q <= applied_d;
      own_answer_q <= own_answer_d;
      update_sent_q <= update_sent_d;
      update_wait_q <= update_wait_d;
      dir_clean_q <= dir_clean_d;
      alloc_op_q <= alloc_op_d;
      need_reserve_q <= need_reserve_d;
      has_reserve_q <= has_reserve_d;
      cancel_pend_q <= cancel_pend_d;
      need_buffer_q <= need_buffer_d;
      spare_q <= spare_d;
      sock_pend_q <= sock_pend_d;
      sock_wait_q <= sock_wait_d;
      sock_op_q <= sock_op_d;
      rsp_pend_q <= rsp_pend_d;
      rsp_early_q <= rsp_early_d;
      rsp_data_q <= rsp_data_d;
      rsp_stale_q <= rsp_stale_d;
      rsp_op_q <= rsp_op_d;
      ack_cnt_q <= ack_cnt_d;
      fwd_pend_q <= fwd_pend_d;
      fwd_op_q <= fwd_op_d;
      fwd_dst_q <= fwd_dst_d;
      to_home_q <= to_home_d;
      inv_mask_q <= inv_mask_d;
      acks_wait_q <= acks_wait_d;
      data_wait_q <= data_wait_d;
      data_use_q <= data_use_d;
      snp_pend_q <= snp_pend_d;
      snp_state_q <= snp_state_d;
      free_pend_q <= free_pend_d;
      base_state_q <= base_state_d;
      snoop_behind_q <= snoop_behind_d;
      side_q <= side_d;
      pass_data_q <= pass_data_d;
    end
  end

  // Entry fields seen by the other stages
  assign ent.kind = kind_q;
  assign ent.req_node = req_node_q;
  assign ent.req_txn = req_txn_q;
  assign ent.snp_tag = snp_tag_q;
  assign ent.buffer = buffer_q;
  assign ent.buf_held = buf_held_q;
  assign ent.amap_wait = amap_wait_q;
  assign ent.refused = refused_q;
  assign ent.state = state_q;
  assign ent.state_known = state_known_q;
  assign ent.has_way = has_way_q;
  assign ent.way = way_q;
  assign ent.unknown = unknown_q;
  assign ent.applied = applied_q;
  assign ent.own_answer = own_answer_q;
  assign ent.update_sent = update_sent_q;
  assign ent.dir_clean = dir_clean_q;
  assign ent.alloc_op = alloc_op_q;
  assign ent.need_reserve = need_reserve_q;
  assign ent.has_reserve = has_reserve_q;
  assign ent.cancel_pend = cancel_pend_q;
  assign ent.need_buffer = need_buffer_q;
  assign ent.sock_pend = sock_pend_q;
  assign ent.sock_wait = sock_wait_q;
  assign ent.sock_op = sock_op_q;
  assign ent.rsp_pend = rsp_pend_q;
  assign ent.rsp_data = rsp_data_q;
  assign ent.rsp_stale = rsp_stale_q;
  assign ent.rsp_op = rsp_op_q;
  assign ent.ack_cnt = ack_cnt_q;
  assign ent.fwd_pend = fwd_pend_q;
  assign ent.fwd_op = fwd_op_q;
  assign ent.fwd_dst = fwd_dst_q;
  assign ent.to_home = to_home_q;
  assign ent.inv_mask = inv_mask_q;
  assign ent.acks_wait = acks_wait_q;
  assign ent.data_wait = data_wait_q;
  assign ent.snp_pend = snp_pend_q;
  assign ent.snp_state = snp_state_q;
  assign ent.free_pend = free_pend_q;
  assign ent.snoop_behind = snoop_behind_q;
  assign ent.side = side_q;
  assign ent.pass_data = pass_data_q;

  // Next state for the request flops
  assign ent.need_reserve_next = need_reserve_d;
  assign ent.need_buffer_next = need_buffer_d;
  assign ent.cancel_pend_next = cancel_pend_d;
  assign ent.sock_pend_next = sock_pend_d;
  assign ent.sock_wait_next = sock_wait_d;
  assign ent.snoop_behind_next = snoop_behind_d;
  assign ent.rsp_pend_next = rsp_pend_d;
  assign ent.rsp_early_next = rsp_early_d;
  assign ent.rsp_data_next = rsp_data_d;
  assign ent.fwd_pend_next = fwd_pend_d;
  assign ent.spare_next = spare_d;
  assign ent.snp_pend_next = snp_pend_d;
  assign ent.data_wait_next = data_wait_d;
  assign ent.buf_held_next = buf_held_d;
  assign ent.free_pend_next = free_pend_d;
  assign ent.has_way_next = has_way_d;
  assign ent.amap_wait_next = amap_wait_d;
  assign ent.update_sent_next = update_sent_d;
  assign ent.update_wait_next = update_wait_d;
  assign ent.dir_clean_next = dir_clean_d;
  assign ent.side_next = side_d;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ent.sock_write_next[entry] = sock_op_d[entry] inside {SL_WB_MTOI, SL_WB_MTOS};
      ent.sock_read_next[entry]  = sock_op_d[entry] inside {SL_RD_SHARED, SL_RD_OWN};
      ent.inv_any_next[entry]    = |inv_mask_d[entry];
      ent.acks_none_next[entry]  = acks_wait_d[entry] == '0;
      ent.home_next[entry]       = state_d[entry].kind == EXD_INVALID;
    end
  end

endmodule
