// Home tracker entry work fields

module bnc_ht_pending
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter int unsigned ENTRIES = 96
) (
    input logic                   clk,
    input logic                   rst_n,
          bnc_ht_entry_if.pending ent,
          bnc_ht_event_if.store   ev
);

  // Pool
  lb_id_t                     buffer_q            [ENTRIES];
  logic         [ENTRIES-1:0] buf_held_q;
  logic         [ENTRIES-1:0] need_reserve_q;
  logic         [ENTRIES-1:0] has_reserve_q;
  logic         [ENTRIES-1:0] cancel_pend_q;
  logic         [ENTRIES-1:0] need_buffer_q;
  logic         [ENTRIES-1:0] spare_q;
  logic         [ENTRIES-1:0] pass_data_q;

  // Socket and fabric work
  logic         [ENTRIES-1:0] sock_pend_q;
  logic         [ENTRIES-1:0] sock_wait_q;
  sl_op_e                     sock_op_q           [ENTRIES];
  logic         [ENTRIES-1:0] rsp_pend_q;
  logic         [ENTRIES-1:0] rsp_early_q;
  logic         [ENTRIES-1:0] rsp_data_q;
  logic         [ENTRIES-1:0] rsp_stale_q;
  fab_op_e                    rsp_op_q            [ENTRIES];
  ack_cnt_t                   ack_cnt_q           [ENTRIES];
  logic         [ENTRIES-1:0] fwd_pend_q;
  fab_op_e                    fwd_op_q            [ENTRIES];
  node_t                      fwd_dst_q           [ENTRIES];
  logic         [ENTRIES-1:0] to_home_q;
  node_mask_t                 inv_mask_q          [ENTRIES];
  ack_cnt_t                   acks_wait_q         [ENTRIES];
  logic         [ENTRIES-1:0] data_wait_q;
  ht_data_use_e               data_use_q          [ENTRIES];
  logic         [ENTRIES-1:0] snp_pend_q;
  mesi_e                      snp_state_q         [ENTRIES];
  logic         [ENTRIES-1:0] free_pend_q;

  // Next entry contents
  lb_id_t                     buffer_d            [ENTRIES];
  logic         [ENTRIES-1:0] buf_held_d;
  logic         [ENTRIES-1:0] need_reserve_d;
  logic         [ENTRIES-1:0] has_reserve_d;
  logic         [ENTRIES-1:0] cancel_pend_d;
  logic         [ENTRIES-1:0] need_buffer_d;
  logic         [ENTRIES-1:0] spare_d;
  logic         [ENTRIES-1:0] pass_data_d;
  logic         [ENTRIES-1:0] sock_pend_d;
  logic         [ENTRIES-1:0] sock_wait_d;
  sl_op_e                     sock_op_d           [ENTRIES];
  logic         [ENTRIES-1:0] rsp_pend_d;
  logic         [ENTRIES-1:0] rsp_early_d;
  logic         [ENTRIES-1:0] rsp_data_d;
  logic         [ENTRIES-1:0] rsp_stale_d;
  fab_op_e                    rsp_op_d            [ENTRIES];
  ack_cnt_t                   ack_cnt_d           [ENTRIES];
  logic         [ENTRIES-1:0] fwd_pend_d;
  fab_op_e                    fwd_op_d            [ENTRIES];
  node_t                      fwd_dst_d           [ENTRIES];
  logic         [ENTRIES-1:0] to_home_d;
  node_mask_t                 inv_mask_d          [ENTRIES];
  ack_cnt_t                   acks_wait_d         [ENTRIES];
  logic         [ENTRIES-1:0] data_wait_d;
  ht_data_use_e               data_use_d          [ENTRIES];
  logic         [ENTRIES-1:0] snp_pend_d;
  mesi_e                      snp_state_d         [ENTRIES];
  logic         [ENTRIES-1:0] free_pend_d;

  // A buffer taken early and then not needed (a GONE line, a refused read)
  // is a spare, freed before anything else uses the entry's buffer field
  logic                       early_read;
  logic                       decide_buffer_held;
  logic                       decide_need_reserve;
  logic                       decide_spare;

  assign early_read = !ev.lnk_tail_found && !ev.lnk_insert &&
      ent.kind[ev.lnk_index] inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};

  assign decide_buffer_held = buf_held_q[ev.decide_index];
  assign decide_need_reserve = ev.plan.need_reserve && !has_reserve_q[ev.decide_index] &&
      !(ev.plan.need_buffer && decide_buffer_held);
  assign decide_spare = !ev.plan.need_buffer && decide_buffer_held &&
      ent.kind[ev.decide_index] inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};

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

  // Next contents of every entry
  always_comb begin
    buffer_d = buffer_q;
    buf_held_d = buf_held_q;
    need_reserve_d = need_reserve_q;
    has_reserve_d = has_reserve_q;
    cancel_pend_d = cancel_pend_q;
    need_buffer_d = need_buffer_q;
    spare_d = spare_q;
    pass_data_d = pass_data_q;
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

    // Victim
    if (ev.evict_claim) begin
      buf_held_d[ev.evict_index]     = 1'b0;
      need_reserve_d[ev.evict_index] = 1'b0;
      has_reserve_d[ev.evict_index]  = 1'b0;
      cancel_pend_d[ev.evict_index]  = 1'b0;
      need_buffer_d[ev.evict_index]  = 1'b0;
      spare_d[ev.evict_index]        = 1'b0;
      pass_data_d[ev.evict_index]    = 1'b0;
      sock_pend_d[ev.evict_index]    = 1'b0;
      sock_wait_d[ev.evict_index]    = 1'b0;
      rsp_pend_d[ev.evict_index]     = 1'b0;
      fwd_pend_d[ev.evict_index]     = 1'b0;
      inv_mask_d[ev.evict_index]     = '0;
      acks_wait_d[ev.evict_index]    = '0;
      data_wait_d[ev.evict_index]    = 1'b0;
      snp_pend_d[ev.evict_index]     = 1'b0;
      free_pend_d[ev.evict_index]    = 1'b0;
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

    // Apply a decision
    if (ev.decide_valid) begin
      need_reserve_d[ev.decide_index] = decide_need_reserve;
      cancel_pend_d[ev.decide_index] = !ev.plan.need_reserve && has_reserve_q[ev.decide_index];
      need_buffer_d[ev.decide_index] = ev.plan.need_buffer && !decide_buffer_held;
      spare_d[ev.decide_index] = decide_spare;
      sock_pend_d[ev.decide_index] = ev.plan.sock_pend;
      sock_op_d[ev.decide_index] = ev.plan.sock_op;
      rsp_pend_d[ev.decide_index] = ev.plan.rsp_pend;
      rsp_early_d[ev.decide_index] = ev.plan.rsp_early;
      rsp_op_d[ev.decide_index] = ev.plan.rsp_op;
      rsp_data_d[ev.decide_index] = ev.plan.rsp_data;
      rsp_stale_d[ev.decide_index] = ev.plan.rsp_stale;
      ack_cnt_d[ev.decide_index] = ev.plan.ack_cnt;
      fwd_pend_d[ev.decide_index] = ev.plan.fwd_pend;
      fwd_op_d[ev.decide_index] = ev.plan.fwd_op;
      fwd_dst_d[ev.decide_index]      = decide_inv_found && !ev.plan.fwd_pend ? decide_inv_first :
                                                                                ev.plan.fwd_dst;
      to_home_d[ev.decide_index] = ev.plan.to_home;
      inv_mask_d[ev.decide_index] = ev.plan.inv_mask;
      acks_wait_d[ev.decide_index] = ev.plan.acks_wait;
      data_wait_d[ev.decide_index] = ev.plan.data_wait;
      data_use_d[ev.decide_index] = ev.plan.data_use;
      snp_pend_d[ev.decide_index] = ev.plan.snp_pend;
      snp_state_d[ev.decide_index] = ev.plan.snp_state;
      free_pend_d[ev.decide_index] = ev.plan.free_pend;
    end

    // A snoop that invalidated the sharers leaves its host's request
    // without Invs, and an Upgrade then gets DataM
    if (ev.side_cleared && ent.kind[ev.side_target] != HK_RD_SHARED) begin
      inv_mask_d[ev.side_target] = '0;
      ack_cnt_d[ev.side_target]  = '0;
      if (rsp_op_q[ev.side_target] == F_GRANT_M) begin
        rsp_op_d[ev.side_target]   = F_DATA_M;
        rsp_data_d[ev.side_target] = 1'b1;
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

    // Hand the held line to the next entry
    if (ev.handover && pass_data_q[ev.release_index]) begin
      buffer_d[ev.handover_index]   = buffer_q[ev.release_index];
      buf_held_d[ev.handover_index] = 1'b1;
    end
  end

  // Clear the socket request the port takes last, unless a write's data
  // asks again in the same cycle. The socket pick reads the requests
  // without the clear, which keeps the port's ready off its launched flags.
  logic [ENTRIES-1:0] sock_taken;
  logic [ENTRIES-1:0] sock_pend_left;

  always_comb begin
    sock_taken = '0;
    if (ev.sock_valid && ev.sock_ready) begin
      sock_taken[ev.sock_index] = 1'b1;
    end
    if (ev.home_data && data_use_q[ev.home_index] inside {HD_WRITE_S, HD_WRITE_I}) begin
      sock_taken[ev.home_index] = 1'b0;
    end
  end

  assign sock_pend_left = sock_pend_d & ~sock_taken;

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_held_q     <= '0;
      need_reserve_q <= '0;
      has_reserve_q  <= '0;
      cancel_pend_q  <= '0;
      need_buffer_q  <= '0;
      spare_q        <= '0;
      pass_data_q    <= '0;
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
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        inv_mask_q[entry]  <= '0;
        acks_wait_q[entry] <= '0;
      end
    end else begin
      buffer_q       <= buffer_d;
      buf_held_q     <= buf_held_d;
      need_reserve_q <= need_reserve_d;
      has_reserve_q  <= has_reserve_d;
      cancel_pend_q  <= cancel_pend_d;
      need_buffer_q  <= need_buffer_d;
      spare_q        <= spare_d;
      pass_data_q    <= pass_data_d;
      sock_pend_q    <= sock_pend_left;
      sock_wait_q    <= sock_wait_d;
      sock_op_q      <= sock_op_d;
      rsp_pend_q     <= rsp_pend_d;
      rsp_early_q    <= rsp_early_d;
      rsp_data_q     <= rsp_data_d;
      rsp_stale_q    <= rsp_stale_d;
      rsp_op_q       <= rsp_op_d;
      ack_cnt_q      <= ack_cnt_d;
      fwd_pend_q     <= fwd_pend_d;
      fwd_op_q       <= fwd_op_d;
      fwd_dst_q      <= fwd_dst_d;
      to_home_q      <= to_home_d;
      inv_mask_q     <= inv_mask_d;
      acks_wait_q    <= acks_wait_d;
      data_wait_q    <= data_wait_d;
      data_use_q     <= data_use_d;
      snp_pend_q     <= snp_pend_d;
      snp_state_q    <= snp_state_d;
      free_pend_q    <= free_pend_d;

      // Claim a new line's entry. Every fabric read asks for its reservation
      // as it enters the line CAM, because a grant asked for in LNK would
      // reach the socket request a cycle too late for the home path. LNK
      // gives it back if the read waits.
      if (ev.cam_take) begin
        buffer_q[ev.cam_index]       <= ev.req_pkt.buffer;
        buf_held_q[ev.cam_index]     <= !ev.cam_snoop && ev.cam_kind == HK_PUTM && ev.req_pkt.has_data;
        need_reserve_q[ev.cam_index] <= ev.cam_read;
        has_reserve_q[ev.cam_index]  <= 1'b0;
        cancel_pend_q[ev.cam_index]  <= 1'b0;
        need_buffer_q[ev.cam_index]  <= 1'b0;
        spare_q[ev.cam_index]        <= 1'b0;
        pass_data_q[ev.cam_index]    <= 1'b0;
        sock_pend_q[ev.cam_index]    <= 1'b0;
        sock_wait_q[ev.cam_index]    <= 1'b0;
        rsp_pend_q[ev.cam_index]     <= 1'b0;
        fwd_pend_q[ev.cam_index]     <= 1'b0;
        inv_mask_q[ev.cam_index]     <= '0;
        acks_wait_q[ev.cam_index]    <= '0;
        data_wait_q[ev.cam_index]    <= 1'b0;
        snp_pend_q[ev.cam_index]     <= 1'b0;
        free_pend_q[ev.cam_index]    <= 1'b0;
      end
    end
  end

  // Entry fields seen by the other stages
  assign ent.buffer            = buffer_q;
  assign ent.buf_held          = buf_held_q;
  assign ent.need_reserve      = need_reserve_q;
  assign ent.has_reserve       = has_reserve_q;
  assign ent.cancel_pend       = cancel_pend_q;
  assign ent.need_buffer       = need_buffer_q;
  assign ent.pass_data         = pass_data_q;
  assign ent.sock_pend         = sock_pend_q;
  assign ent.sock_wait         = sock_wait_q;
  assign ent.sock_op           = sock_op_q;
  assign ent.rsp_pend          = rsp_pend_q;
  assign ent.rsp_data          = rsp_data_q;
  assign ent.rsp_stale         = rsp_stale_q;
  assign ent.rsp_op            = rsp_op_q;
  assign ent.ack_cnt           = ack_cnt_q;
  assign ent.fwd_pend          = fwd_pend_q;
  assign ent.fwd_op            = fwd_op_q;
  assign ent.fwd_dst           = fwd_dst_q;
  assign ent.to_home           = to_home_q;
  assign ent.inv_mask          = inv_mask_q;
  assign ent.acks_wait         = acks_wait_q;
  assign ent.data_wait         = data_wait_q;
  assign ent.snp_pend          = snp_pend_q;
  assign ent.snp_state         = snp_state_q;
  assign ent.free_pend         = free_pend_q;

  // Next state for the request flops, without a new line's entry
  assign ent.need_reserve_next = need_reserve_d;
  assign ent.need_buffer_next  = need_buffer_d;
  assign ent.cancel_pend_next  = cancel_pend_d;
  assign ent.sock_pend_next    = sock_pend_left;
  assign ent.sock_pend_kept    = sock_pend_d;
  assign ent.sock_wait_next    = sock_wait_d;
  assign ent.rsp_pend_next     = rsp_pend_d;
  assign ent.rsp_early_next    = rsp_early_d;
  assign ent.rsp_data_next     = rsp_data_d;
  assign ent.fwd_pend_next     = fwd_pend_d;
  assign ent.spare_next        = spare_d;
  assign ent.snp_pend_next     = snp_pend_d;
  assign ent.data_wait_next    = data_wait_d;
  assign ent.buf_held_next     = buf_held_d;
  assign ent.free_pend_next    = free_pend_d;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ent.sock_write_next[entry] = sock_op_d[entry] inside {SL_WB_MTOI, SL_WB_MTOS};
      ent.sock_read_next[entry]  = sock_op_d[entry] inside {SL_RD_SHARED, SL_RD_OWN};
      ent.inv_any_next[entry]    = |inv_mask_d[entry];
      ent.acks_none_next[entry]  = acks_wait_d[entry] == '0;
    end
  end

endmodule
