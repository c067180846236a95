// Home tracker entry line fields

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

  // Request
  ht_kind_e                   kind_q         [ENTRIES];
  node_t                      req_node_q     [ENTRIES];
  txn_t                       req_txn_q      [ENTRIES];
  sl_tag_t                    snp_tag_q      [ENTRIES];
  logic       [  ENTRIES-1:0] amap_wait_q;
  logic       [  ENTRIES-1:0] refused_q;

  // Line state held while the line is busy
  exd_state_t                 state_q        [ENTRIES];
  logic       [  ENTRIES-1:0] state_known_q;
  logic       [  ENTRIES-1:0] has_way_q;
  logic       [DIR_WAY_W-1:0] way_q          [ENTRIES];
  logic       [  ENTRIES-1:0] unknown_q;
  logic       [  ENTRIES-1:0] applied_q;
  logic       [  ENTRIES-1:0] own_answer_q;
  logic       [  ENTRIES-1:0] update_sent_q;
  logic       [  ENTRIES-1:0] update_wait_q;
  logic       [  ENTRIES-1:0] dir_clean_q;
  logic       [  ENTRIES-1:0] alloc_op_q;

  // Socket snoop race
  exd_state_t                 base_state_q   [ENTRIES];
  logic       [  ENTRIES-1:0] snoop_behind_q;
  logic       [  ENTRIES-1:0] side_q;

  // Next entry contents
  ht_kind_e                   kind_d         [ENTRIES];
  node_t                      req_node_d     [ENTRIES];
  txn_t                       req_txn_d      [ENTRIES];
  sl_tag_t                    snp_tag_d      [ENTRIES];
  logic       [  ENTRIES-1:0] amap_wait_d;
  logic       [  ENTRIES-1:0] refused_d;
  exd_state_t                 state_d        [ENTRIES];
  logic       [  ENTRIES-1:0] state_known_d;
  logic       [  ENTRIES-1:0] has_way_d;
  logic       [DIR_WAY_W-1:0] way_d          [ENTRIES];
  logic       [  ENTRIES-1:0] unknown_d;
  logic       [  ENTRIES-1:0] applied_d;
  logic       [  ENTRIES-1:0] own_answer_d;
  logic       [  ENTRIES-1:0] update_sent_d;
  logic       [  ENTRIES-1:0] update_wait_d;
  logic       [  ENTRIES-1:0] dir_clean_d;
  logic       [  ENTRIES-1:0] alloc_op_d;
  exd_state_t                 base_state_d   [ENTRIES];
  logic       [  ENTRIES-1:0] snoop_behind_d;
  logic       [  ENTRIES-1:0] side_d;

  // A snoop moved behind an eviction entry now waits behind that entry
  logic                       relink_valid;
  logic                       relink_snoop;
  logic                       relink_move;

  assign relink_valid = ev.lnk_valid && ev.lnk_victim && ev.lnk_head_found;
  assign relink_snoop = relink_valid && kind_q[ev.lnk_head] inside {HK_SNP_INV, HK_SNP_DATA};
  assign relink_move  = relink_valid && snoop_behind_q[ev.lnk_head];

  // A snoop started beside a host whose state a side decision writes in
  // the same cycle takes the new state
  exd_state_t side_base_state;

  assign side_base_state = ev.side_apply && ev.side_target == ev.side_host ? ev.plan.state :
                                                                             base_state_q[ev.side_host];

  // Next contents of every entry
  always_comb begin
    kind_d = kind_q;
    req_node_d = req_node_q;
    req_txn_d = req_txn_q;
    snp_tag_d = snp_tag_q;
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
    base_state_d = base_state_q;
    snoop_behind_d = snoop_behind_q;
    side_d = side_q;

    // Victim
    if (ev.evict_claim) begin
      kind_d[ev.evict_index]         = HK_EVICT;
      req_node_d[ev.evict_index]     = node_id;
      req_txn_d[ev.evict_index]      = txn_t'(ev.evict_index);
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
      snoop_behind_d[ev.evict_index] = 1'b0;
      side_d[ev.evict_index]         = 1'b0;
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
      base_state_d[ev.decide_index]  = ev.decide_state;
      state_d[ev.decide_index]       = ev.plan.state;
      state_known_d[ev.decide_index] = 1'b1;
      dir_clean_d[ev.decide_index]   = ev.plan.dir_clean;
    end

    // A snoop that invalidated the sharers leaves a read's host FRESH
    if (ev.side_apply) begin
      base_state_d[ev.side_target] = ev.plan.state;
    end
    if (ev.side_cleared && kind_q[ev.side_target] == HK_RD_SHARED) begin
      state_d[ev.side_target]     = ht_fresh_state(req_node_q[ev.side_target]);
      dir_clean_d[ev.side_target] = 1'b0;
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

    // Hand the line to the next entry, which keeps the way its own lookup
    // found
    if (ev.handover) begin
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
      snoop_behind_q <= '0;
      side_q         <= '0;
    end else begin
      amap_wait_q    <= amap_wait_d;
      refused_q      <= refused_d;
      state_known_q  <= state_known_d;
      has_way_q      <= has_way_d;
      unknown_q      <= unknown_d;
      applied_q      <= applied_d;
      own_answer_q   <= own_answer_d;
      update_sent_q  <= update_sent_d;
      update_wait_q  <= update_wait_d;
      dir_clean_q    <= dir_clean_d;
      alloc_op_q     <= alloc_op_d;
      snoop_behind_q <= snoop_behind_d;
      side_q         <= side_d;
      kind_q         <= kind_d;
      req_node_q     <= req_node_d;
      req_txn_q      <= req_txn_d;
      snp_tag_q      <= snp_tag_d;
      state_q        <= state_d;
      way_q          <= way_d;
      base_state_q   <= base_state_d;

      // Claim a new line's entry
      if (ev.cam_take) begin
        kind_q[ev.cam_index]         <= ev.cam_kind;
        req_node_q[ev.cam_index]     <= ev.req_pkt.hdr.req_node;
        req_txn_q[ev.cam_index]      <= ev.req_pkt.hdr.req_txn;
        snp_tag_q[ev.cam_index]      <= ev.snp_tag;
        amap_wait_q[ev.cam_index]    <= !ev.cam_snoop;
        refused_q[ev.cam_index]      <= 1'b0;
        state_known_q[ev.cam_index]  <= 1'b0;
        has_way_q[ev.cam_index]      <= 1'b0;
        unknown_q[ev.cam_index]      <= 1'b0;
        applied_q[ev.cam_index]      <= 1'b0;
        own_answer_q[ev.cam_index]   <= 1'b0;
        update_sent_q[ev.cam_index]  <= 1'b0;
        update_wait_q[ev.cam_index]  <= 1'b0;
        dir_clean_q[ev.cam_index]    <= 1'b0;
        alloc_op_q[ev.cam_index]     <= ev.cam_alloc;
        snoop_behind_q[ev.cam_index] <= 1'b0;
        side_q[ev.cam_index]         <= 1'b0;
      end
    end
  end

  // Entry fields seen by the other stages
  assign ent.kind              = kind_q;
  assign ent.req_node          = req_node_q;
  assign ent.req_txn           = req_txn_q;
  assign ent.snp_tag           = snp_tag_q;
  assign ent.amap_wait         = amap_wait_q;
  assign ent.refused           = refused_q;
  assign ent.state             = state_q;
  assign ent.state_known       = state_known_q;
  assign ent.has_way           = has_way_q;
  assign ent.way               = way_q;
  assign ent.unknown           = unknown_q;
  assign ent.applied           = applied_q;
  assign ent.own_answer        = own_answer_q;
  assign ent.update_sent       = update_sent_q;
  assign ent.dir_clean         = dir_clean_q;
  assign ent.alloc_op          = alloc_op_q;
  assign ent.snoop_behind      = snoop_behind_q;
  assign ent.side              = side_q;

  // Next state for the request flops, without a new line's entry
  assign ent.snoop_behind_next = snoop_behind_d;
  assign ent.has_way_next      = has_way_d;
  assign ent.amap_wait_next    = amap_wait_d;
  assign ent.update_sent_next  = update_sent_d;
  assign ent.update_wait_next  = update_wait_d;
  assign ent.dir_clean_next    = dir_clean_d;
  assign ent.side_next         = side_d;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ent.home_next[entry] = state_d[entry].kind == EXD_INVALID;
    end
  end

endmodule
