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

  // A snoop moved behind an eviction entry now waits behind that entry
  logic                         relink_valid;
  logic                         relink_snoop;
  logic                         relink_move;

  assign relink_valid = ev.res_valid && ev.res_victim && ev.res_head_found;
  assign relink_snoop = relink_valid && kind_q[ev.relink_index] inside {HK_SNP_INV, HK_SNP_DATA};
  assign relink_move  = relink_valid && snoop_behind_q[ev.relink_index];

  // A buffer taken early and then not needed (a GONE line, a refused read)
  // is a spare, freed before anything else uses the entry's buffer field
  logic early_read;
  logic decide_buffer_held;
  logic decide_need_reserve;
  logic decide_spare;

  assign early_read = !ev.res_tail_found && !ev.res_insert &&
      kind_q[ev.res_index] inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};
  assign decide_buffer_held = buf_held_q[ev.decide_index];
  assign decide_need_reserve = ev.plan.need_reserve && !has_reserve_q[ev.decide_index] &&
      !(ev.plan.need_buffer && decide_buffer_held);
  assign decide_spare = !ev.plan.need_buffer && decide_buffer_held &&
      kind_q[ev.decide_index] inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};

  // Entry contents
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
      // New line
      if (ev.cam_take) begin
        kind_q[ev.cam_index] <= ev.cam_kind;
        req_node_q[ev.cam_index] <= ev.req_pkt.hdr.req_node;
        req_txn_q[ev.cam_index] <= ev.req_pkt.hdr.req_txn;
        snp_tag_q[ev.cam_index] <= ev.snp_tag;
        buffer_q[ev.cam_index] <= ev.req_pkt.buffer;
        buf_held_q[ev.cam_index] <= !ev.cam_snoop && ev.cam_kind == HK_PUTM && ev.req_pkt.has_data;
        amap_wait_q[ev.cam_index] <= !ev.cam_snoop;
        refused_q[ev.cam_index] <= 1'b0;
        state_known_q[ev.cam_index] <= 1'b0;
        has_way_q[ev.cam_index] <= 1'b0;
        unknown_q[ev.cam_index] <= 1'b0;
        applied_q[ev.cam_index] <= 1'b0;
        own_answer_q[ev.cam_index] <= 1'b0;
        update_sent_q[ev.cam_index] <= 1'b0;
        update_wait_q[ev.cam_index] <= 1'b0;
        dir_clean_q[ev.cam_index] <= 1'b0;
        alloc_op_q[ev.cam_index] <= ev.cam_alloc;
        need_reserve_q[ev.cam_index] <= 1'b0;
        has_reserve_q[ev.cam_index] <= 1'b0;
        cancel_pend_q[ev.cam_index] <= 1'b0;
        need_buffer_q[ev.cam_index] <= 1'b0;
        spare_q[ev.cam_index] <= 1'b0;
        sock_pend_q[ev.cam_index] <= 1'b0;
        sock_wait_q[ev.cam_index] <= 1'b0;
        rsp_pend_q[ev.cam_index] <= 1'b0;
        fwd_pend_q[ev.cam_index] <= 1'b0;
        inv_mask_q[ev.cam_index] <= '0;
        acks_wait_q[ev.cam_index] <= '0;
        data_wait_q[ev.cam_index] <= 1'b0;
        snp_pend_q[ev.cam_index] <= 1'b0;
        free_pend_q[ev.cam_index] <= 1'b0;
        snoop_behind_q[ev.cam_index] <= 1'b0;
        side_q[ev.cam_index] <= 1'b0;
        pass_data_q[ev.cam_index] <= 1'b0;
      end

      // Victim
      if (ev.evict_claim) begin
        kind_q[ev.evict_index]         <= HK_EVICT;
        req_node_q[ev.evict_index]     <= node_id;
        req_txn_q[ev.evict_index]      <= txn_t'(ev.evict_index);
        buf_held_q[ev.evict_index]     <= 1'b0;
        amap_wait_q[ev.evict_index]    <= 1'b0;
        refused_q[ev.evict_index]      <= 1'b0;
        state_q[ev.evict_index]        <= ev.victim_state;
        state_known_q[ev.evict_index]  <= 1'b1;
        has_way_q[ev.evict_index]      <= 1'b0;
        unknown_q[ev.evict_index]      <= 1'b0;
        applied_q[ev.evict_index]      <= 1'b0;
        own_answer_q[ev.evict_index]   <= 1'b0;
        update_sent_q[ev.evict_index]  <= 1'b0;
        update_wait_q[ev.evict_index]  <= 1'b0;
        dir_clean_q[ev.evict_index]    <= 1'b0;
        alloc_op_q[ev.evict_index]     <= 1'b0;
        need_reserve_q[ev.evict_index] <= 1'b0;
        has_reserve_q[ev.evict_index]  <= 1'b0;
        cancel_pend_q[ev.evict_index]  <= 1'b0;
        need_buffer_q[ev.evict_index]  <= 1'b0;
        spare_q[ev.evict_index]        <= 1'b0;
        sock_pend_q[ev.evict_index]    <= 1'b0;
        sock_wait_q[ev.evict_index]    <= 1'b0;
        rsp_pend_q[ev.evict_index]     <= 1'b0;
        fwd_pend_q[ev.evict_index]     <= 1'b0;
        inv_mask_q[ev.evict_index]     <= '0;
        acks_wait_q[ev.evict_index]    <= '0;
        data_wait_q[ev.evict_index]    <= 1'b0;
        snp_pend_q[ev.evict_index]     <= 1'b0;
        free_pend_q[ev.evict_index]    <= 1'b0;
        snoop_behind_q[ev.evict_index] <= 1'b0;
        side_q[ev.evict_index]         <= 1'b0;
        pass_data_q[ev.evict_index]    <= 1'b0;
      end

      // Take a buffer for a new active read while its directory answer is
      // on the way, so the socket read can leave as soon as it is decided
      if (ev.res_valid && !ev.res_victim) begin
        need_reserve_q[ev.res_index] <= early_read;
        need_buffer_q[ev.res_index]  <= early_read;
      end

      // Address check result
      if (ev.check_valid) begin
        amap_wait_q[ev.check_index] <= 1'b0;
        refused_q[ev.check_index]   <= ev.check_bad;
      end

      // Directory answer: the way always, the state only for an active entry
      if (ev.rsp_mine) begin
        applied_q[ev.rsp_index] <= ev.rsp_applied;
        if (ev.rsp_gain && !side_q[ev.rsp_index]) begin
          has_way_q[ev.rsp_index] <= 1'b1;
          way_q[ev.rsp_index]     <= ev.dir_way;
        end
        if (ev.rsp_head) begin
          own_answer_q[ev.rsp_index] <= 1'b1;
        end
        if (ev.rsp_head && !state_known_q[ev.rsp_index]) begin
          state_q[ev.rsp_index]       <= ev.dir_hit ? exd_state_t'(ev.dir_state) : ht_home_state();
          state_known_q[ev.rsp_index] <= 1'b1;
          unknown_q[ev.rsp_index]     <= ev.dir_unknown;
        end
      end

      // Final update sent and answered
      if (ev.op_take) begin
        update_sent_q[ev.op_index] <= 1'b1;
        update_wait_q[ev.op_index] <= 1'b1;
      end
      if (ev.update_done) begin
        update_wait_q[ev.rsp_index] <= 1'b0;
      end

      // Evict the entry's own line
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ev.evict_self[entry]) begin
          kind_q[entry] <= HK_EVICT;
        end
      end

      // Mark the active entry that a snoop waits behind
      if (ev.res_insert) begin
        snoop_behind_q[ev.res_active_index] <= 1'b1;
      end
      if (relink_snoop || relink_move) begin
        snoop_behind_q[ev.res_index]    <= 1'b1;
        snoop_behind_q[ev.relink_index] <= 1'b0;
      end

      // Start a snoop beside its host from the state the host was decided on
      if (ev.side_start) begin
        snoop_behind_q[ev.side_host] <= 1'b0;
        side_q[ev.side_snoop]        <= 1'b1;
        state_q[ev.side_snoop]       <= base_state_q[ev.side_host];
        state_known_q[ev.side_snoop] <= 1'b1;
        has_way_q[ev.side_snoop]     <= 1'b0;
        unknown_q[ev.side_snoop]     <= 1'b0;
        applied_q[ev.side_snoop]     <= 1'b0;
      end

      // Apply a decision
      if (ev.decide_valid) begin
        base_state_q[ev.decide_index] <= ev.decide_state;
      end
      if (ev.decide_valid) begin
        state_q[ev.decide_index]        <= ev.plan.state;
        state_known_q[ev.decide_index]  <= 1'b1;
        dir_clean_q[ev.decide_index]    <= ev.plan.dir_clean;
        need_reserve_q[ev.decide_index] <= decide_need_reserve;
        cancel_pend_q[ev.decide_index]  <= !ev.plan.need_reserve && has_reserve_q[ev.decide_index];
        need_buffer_q[ev.decide_index]  <= ev.plan.need_buffer && !decide_buffer_held;
        spare_q[ev.decide_index]        <= decide_spare;
        sock_pend_q[ev.decide_index]    <= ev.plan.sock_pend;
        sock_op_q[ev.decide_index]      <= ev.plan.sock_op;
        rsp_pend_q[ev.decide_index]     <= ev.plan.rsp_pend;
        rsp_early_q[ev.decide_index]    <= ev.plan.rsp_early;
        rsp_op_q[ev.decide_index]       <= ev.plan.rsp_op;
        rsp_data_q[ev.decide_index]     <= ev.plan.rsp_data;
        rsp_stale_q[ev.decide_index]    <= ev.plan.rsp_stale;
        ack_cnt_q[ev.decide_index]      <= ev.plan.ack_cnt;
        fwd_pend_q[ev.decide_index]     <= ev.plan.fwd_pend;
        fwd_op_q[ev.decide_index]       <= ev.plan.fwd_op;
        fwd_dst_q[ev.decide_index]      <= ev.plan.fwd_dst;
        to_home_q[ev.decide_index]      <= ev.plan.to_home;
        inv_mask_q[ev.decide_index]     <= ev.plan.inv_mask;
        acks_wait_q[ev.decide_index]    <= ev.plan.acks_wait;
        data_wait_q[ev.decide_index]    <= ev.plan.data_wait;
        data_use_q[ev.decide_index]     <= ev.plan.data_use;
        snp_pend_q[ev.decide_index]     <= ev.plan.snp_pend;
        snp_state_q[ev.decide_index]    <= ev.plan.snp_state;
        free_pend_q[ev.decide_index]    <= ev.plan.free_pend;
      end
      // A snoop that invalidated the sharers leaves its host's request
      // without Invs, and an Upgrade then gets DataM
      if (ev.side_apply) begin
        base_state_q[ev.side_target] <= ev.plan.state;
      end
      if (ev.side_cleared) begin
        if (kind_q[ev.side_target] == HK_RD_SHARED) begin
          state_q[ev.side_target]     <= ht_fresh_state(req_node_q[ev.side_target]);
          dir_clean_q[ev.side_target] <= 1'b0;
        end else begin
          inv_mask_q[ev.side_target] <= '0;
          ack_cnt_q[ev.side_target]  <= '0;
          if (rsp_op_q[ev.side_target] == F_GRANT_M) begin
            rsp_op_q[ev.side_target]   <= F_DATA_M;
            rsp_data_q[ev.side_target] <= 1'b1;
          end
        end
      end

      // Drop a socket write for the snoop behind, which takes the data
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ev.drop_write[entry]) begin
          sock_pend_q[entry] <= 1'b0;
          free_pend_q[entry] <= 1'b0;
          pass_data_q[entry] <= 1'b1;
        end
      end

      if (ev.bypass) begin
        state_known_q[ev.rsp_index] <= 1'b1;
        unknown_q[ev.rsp_index]     <= ev.dir_unknown;
      end

      // An update to HOME frees the way
      if (ev.op_take && state_q[ev.op_index].kind == EXD_INVALID) begin
        has_way_q[ev.op_index] <= 1'b0;
      end

      // Pool
      if (ev.reserve_valid && ev.reserve_grant) begin
        need_reserve_q[ev.reserve_index] <= 1'b0;
        has_reserve_q[ev.reserve_index]  <= 1'b1;
      end
      if (ev.cancel_valid) begin
        cancel_pend_q[ev.cancel_index] <= 1'b0;
        has_reserve_q[ev.cancel_index] <= 1'b0;
      end
      if (ev.buffer_valid && ev.alloc_grant) begin
        has_reserve_q[ev.buffer_index] <= 1'b0;
        need_buffer_q[ev.buffer_index] <= 1'b0;
        buffer_q[ev.buffer_index]      <= ev.alloc_id;
        buf_held_q[ev.buffer_index]    <= 1'b1;
      end
      if (ev.free_valid) begin
        buf_held_q[ev.free_index] <= 1'b0;
        if (spare_q[ev.free_index]) begin
          spare_q[ev.free_index] <= 1'b0;
        end else begin
          free_pend_q[ev.free_index] <= 1'b0;
        end
      end

      // Socket requests and completions
      if (ev.sock_valid && ev.sock_ready) begin
        sock_pend_q[ev.sock_index] <= 1'b0;
        sock_wait_q[ev.sock_index] <= 1'b1;
      end
      if (ev.sock_rsp) begin
        sock_wait_q[ev.sock_rsp_index] <= 1'b0;
      end

      // Snoop answer, whose data buffer the link agent frees
      if (ev.snp_valid && ev.snp_ready) begin
        snp_pend_q[ev.snp_index] <= 1'b0;
        buf_held_q[ev.snp_index] <= 1'b0;
      end

      // Fabric packets. A line sent with the response now belongs to the
      // packet layer.
      if (ev.rsp_valid && ev.rsp_ready) begin
        rsp_pend_q[ev.rsp_pick] <= 1'b0;
        if (rsp_data_q[ev.rsp_pick]) begin
          buf_held_q[ev.rsp_pick]  <= 1'b0;
          free_pend_q[ev.rsp_pick] <= 1'b0;
        end
      end
      if (ev.fwd_valid && ev.fwd_ready) begin
        if (ev.fwd_inv) begin
          inv_mask_q[ev.fwd_pick] <= ev.fwd_mask & ~ev.inv_onehot;
        end else begin
          fwd_pend_q[ev.fwd_pick] <= 1'b0;
        end
      end

      // Responses addressed to the home
      if (ev.home_ack) begin
        acks_wait_q[ev.home_index] <= acks_wait_q[ev.home_index] - 1'b1;
      end
      if (ev.home_data) begin
        data_wait_q[ev.home_index]   <= 1'b0;
        has_reserve_q[ev.home_index] <= 1'b0;
        buffer_q[ev.home_index]    <= ev.home_buffer;
        buf_held_q[ev.home_index]  <= 1'b1;
        case (data_use_q[ev.home_index])
          HD_WRITE_S: begin
            sock_pend_q[ev.home_index] <= 1'b1;
            sock_op_q[ev.home_index]   <= SL_WB_MTOS;
          end
          HD_WRITE_I: begin
            sock_pend_q[ev.home_index] <= 1'b1;
            sock_op_q[ev.home_index]   <= SL_WB_MTOI;
          end
          default: begin
          end
        endcase
      end

      // Hand the line to the next entry
      if (ev.handover) begin
        if (pass_data_q[ev.release_index]) begin
          buffer_q[ev.handover_index]   <= buffer_q[ev.release_index];
          buf_held_q[ev.handover_index] <= 1'b1;
        end
        // The next entry keeps the way its own lookup found
        state_q[ev.handover_index]       <= state_q[ev.release_index];
        state_known_q[ev.handover_index] <= 1'b1;
        unknown_q[ev.handover_index]     <= unknown_q[ev.release_index];
        applied_q[ev.handover_index]     <= 1'b0;
        own_answer_q[ev.handover_index]  <= 1'b0;
      end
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
  assign ent.update_wait = update_wait_q;
  assign ent.dir_clean = dir_clean_q;
  assign ent.alloc_op = alloc_op_q;
  assign ent.need_reserve = need_reserve_q;
  assign ent.has_reserve = has_reserve_q;
  assign ent.cancel_pend = cancel_pend_q;
  assign ent.need_buffer = need_buffer_q;
  assign ent.spare = spare_q;
  assign ent.sock_pend = sock_pend_q;
  assign ent.sock_wait = sock_wait_q;
  assign ent.sock_op = sock_op_q;
  assign ent.rsp_pend = rsp_pend_q;
  assign ent.rsp_early = rsp_early_q;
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

endmodule
