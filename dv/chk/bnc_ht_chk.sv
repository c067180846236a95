// Home tracker checker

module bnc_ht_chk
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter int unsigned ENTRIES = 96,
    parameter int unsigned LIFE_BOUND = 20000,
    localparam int unsigned IndexW = $clog2(ENTRIES)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic       [   ENTRIES-1:0] valid,
    input logic       [   ENTRIES-1:0] linked,
    input logic       [   ENTRIES-1:0] tail,
    input logic       [   ENTRIES-1:0] next_valid,
    input logic       [   ENTRIES-1:0] side,
    input logic       [    IndexW-1:0] next            [ENTRIES],
    input ht_phase_e                   phase           [ENTRIES],
    input line_addr_t [   ENTRIES-1:0] lines,
    input logic       [   ENTRIES-1:0] has_way,
    input exd_state_t                  state           [ENTRIES],
    input logic                        res_valid,
    input logic                        res_victim,
    input logic       [    IndexW-1:0] res_index,
    input logic                        lnk_valid,
    input logic                        lnk_victim,
    input logic       [    IndexW-1:0] lnk_index,
    input logic                        snp_held,
    input logic                        snp_take,
    input line_addr_t                  snp_held_line,
    input logic                        snp_arriving,
    input logic                        sock_req_has_data,
    input logic       [   ENTRIES-1:0] fwd_pend,
    input node_mask_t                  inv_mask        [ENTRIES],
    input node_t                       fwd_dst         [ENTRIES],
    input logic       [   ENTRIES-1:0] res_tail_vec,
    input logic       [   ENTRIES-1:0] res_head_vec,
    input logic                        victim_take,
    input logic                        evict_free_valid,
    input logic                        victim_in_ready,
    input logic                        exd_req_valid,
    input logic                        exd_req_ready,
    input dir_op_e                     exd_req_op,
    input line_addr_t                  exd_req_line,
    input logic       [     TXN_W-1:0] exd_req_id,
    input exd_apply_e                  exd_req_apply,
    input logic       [HT_ENTRIES-1:0] clear_mask,
    input logic                        release_valid,
    input logic       [    IndexW-1:0] release_index,
    input logic                        fwd_valid,
    input logic                        fwd_ready,
    input pkt_t                        fwd_pkt,
    input logic                        rsp_valid,
    input logic                        rsp_ready,
    input pkt_t                        rsp_pkt,
    input logic                        sock_req_valid,
    input logic                        sock_req_ready,
    input sl_op_e                      sock_req_opcode,
    input sl_tag_t                     sock_req_tag,
    input pa_t                         sock_req_addr,
    input logic                        snp_rsp_valid,
    input logic                        snp_rsp_ready,
    input sl_tag_t                     snp_rsp_tag,
    input pa_t                         snp_rsp_addr,
    input logic                        home_ack,
    input logic                        home_data,
    input logic       [    IndexW-1:0] home_index,
    input ack_cnt_t                    acks_wait       [ENTRIES],
    input logic       [   ENTRIES-1:0] data_wait,
    input logic                        fab_req_ready,
    input logic                        snp_req_ready,
    input logic                        fab_rsp_ready,
    input logic                        lb_free_valid,
    input lb_id_t                      lb_free_id,
    input logic                        lb_alloc_take,
    input lb_id_t                      lb_alloc_id,
    input logic                        fab_req_take,
    input lb_id_t                      fab_req_buffer,
    input lb_id_t                      home_buffer,
    input logic                        res_snoop,
    input logic                        snp_req_valid,
    input logic                        pick_rsp_take,
    input logic                        fab_rsp_take,
    input fab_op_e                     fab_rsp_opcode,
    input logic       [    IndexW-1:0] fab_rsp_index,
    input logic                        write_waiting,
    input logic                        write_offered,
    input logic                        answer_hold,
    input logic                        fab_req_valid,
    input fab_op_e                     fab_req_opcode,
    input logic                        fab_req_has_data
);

  // One active entry per line, and a well-formed chain behind it
  logic               two_active;
  logic               bad_next;
  logic               bad_linked;
  logic               two_tails;
  logic [ENTRIES-1:0] pointed;
  logic [ENTRIES-1:0] active;
  logic [ENTRIES-1:0] resolving;

  logic               pointed_twice;

  always_comb begin
    two_active = 1'b0;
    bad_next   = 1'b0;
    two_tails  = 1'b0;
    pointed_twice = 1'b0;
    pointed    = '0;
    resolving  = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      active[entry] = valid[entry] && !linked[entry] && phase[entry] != HP_RES;
      if (valid[entry] && next_valid[entry]) begin
        if (pointed[next[entry]]) pointed_twice = 1'b1;
        pointed[next[entry]] = 1'b1;
        if (!valid[next[entry]] || (!linked[next[entry]] && phase[next[entry]] != HP_RES) ||
            lines[next[entry]] != lines[entry]) begin
          bad_next = 1'b1;
        end
      end
    end
    for (int unsigned first = 0; first < ENTRIES; first++) begin
      for (int unsigned second = first + 1; second < ENTRIES; second++) begin
        if (active[first] && active[second] && lines[first] == lines[second]) begin
          two_active = 1'b1;
        end
        if (valid[first] && valid[second] && tail[first] && tail[second] &&
            lines[first] == lines[second]) begin
          two_tails = 1'b1;
        end
        if (valid[first] && valid[second] && lines[first] == lines[second]) begin
          if (phase[first] == HP_RES) resolving[second] = 1'b1;
          if (phase[second] == HP_RES) resolving[first] = 1'b1;
        end
      end
    end
    // A snoop served beside its line's active entry has left the chain. A
    // snoop placed behind the active entry takes over the active entry's
    // pointer only in LNK, so an entry of a line with an entry between RES
    // and LNK may have no pointer for that cycle.
    bad_linked = |(valid & linked & ~side & ~pointed & ~resolving);
  end

  one_active_per_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) !two_active);
  next_names_linked_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_next);
  linked_entry_has_prev_a :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_linked);
  one_tail_per_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) !two_tails);
  entry_named_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !pointed_twice);

  // An entry is in HP_RES exactly while it is in RES or LNK, and LNK holds
  // what RES held a cycle before
  logic [ENTRIES-1:0] in_res;
  logic [ENTRIES-1:0] in_stages;

  always_comb begin
    in_stages = '0;
    if (res_valid) begin
      in_stages[res_index] = 1'b1;
    end
    if (lnk_valid) begin
      in_stages[lnk_index] = 1'b1;
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      in_res[entry] = valid[entry] && phase[entry] == HP_RES;
    end
  end

  res_stages_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_res == in_stages);
  lnk_follows_res_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_valid == $past(res_valid) && (!lnk_valid || lnk_index == $past(res_index)));

  // No new line resolves while a victim's LNK relinks its line
  victim_lnk_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_valid && lnk_victim |-> !res_valid || res_victim);

  // A held socket snoop stays unchanged until the CAM takes it, and the
  // link agent gets no ready while one is held
  snoop_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_held && !snp_take |=> snp_held && $stable(snp_held_line));
  snoop_held_not_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) snp_held |-> !snp_req_ready);
  snoop_take_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) snp_take |-> snp_held);

  // No socket write is first offered while a snoop is held or was flagged
  // in the link agent's input flop
  logic offer_held_q;
  logic write_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held_q <= 1'b0;
    end else begin
      offer_held_q <= sock_req_valid && !sock_req_ready;
    end
  end

  assign write_first = sock_req_valid && sock_req_has_data && !offer_held_q;

  write_not_after_snoop_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_first |-> !snp_held && !snp_arriving);

  // Nor while a snoop waits at the tracker's input or resolves in RES. In
  // LNK the line's active entry no longer asks, so only a write of another
  // line may be first offered then.
  logic lnk_snoop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lnk_snoop_q <= 1'b0;
    end else begin
      lnk_snoop_q <= res_valid && res_snoop;
    end
  end

  write_not_after_snoop_input_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_first |-> !snp_req_valid);
  write_not_after_snoop_res_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_first |-> !(res_valid && res_snoop));
  write_not_after_snoop_lnk_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_first && lnk_valid && lnk_snoop_q |-> line_of(sock_req_addr) != lines[lnk_index]);

  // No new snoop answer is offered while they are held back for a waiting
  // write, and the hold ends once a write is offered
  answer_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) answer_hold |-> !snp_rsp_valid);
  answer_hold_ends_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_offered |=> !answer_hold);

  // A snoop of a line is never answered while a socket write of that line
  // waits at the port, so the answer leaves behind the write
  answer_behind_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && sock_req_valid && sock_req_has_data && !sock_req_ready |->
      line_of(snp_rsp_addr) != line_of(sock_req_addr));

  // A snoop enters its entry while a socket write waits at the port
  snoop_beside_offer_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      snp_take && sock_req_valid && sock_req_has_data && !sock_req_ready);
  // The request intake tells a PutM by its data flag
  putm_has_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_req_valid |-> fab_req_has_data == (fab_req_opcode == F_PUTM));
  answer_hold_c :
  cover property (@(posedge clk) disable iff (!rst_n) write_waiting && answer_hold);

  // The destination of an entry's next Inv is the lowest node of its mask
  logic bad_inv_dst;

  always_comb begin
    bad_inv_dst = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (valid[entry] && !fwd_pend[entry] && inv_mask[entry] != '0) begin
        for (int unsigned node = 0; node < MAX_NODES; node++) begin
          if (inv_mask[entry][node] && node < fwd_dst[entry]) begin
            bad_inv_dst = 1'b1;
          end
        end
        if (!inv_mask[entry][fwd_dst[entry]]) begin
          bad_inv_dst = 1'b1;
        end
      end
    end
  end

  inv_dst_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_inv_dst);

  // The tail is the last of its chain
  tail_has_no_next_a :
  assert property (@(posedge clk) disable iff (!rst_n) (valid & tail & next_valid) == '0);

  // Resolve finds at most one tail, and a victim at most one active entry
  one_tail_found_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_victim |-> $onehot0(
      res_tail_vec
  ));
  one_victim_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res_victim |-> $onehot0(
      res_head_vec
  ));

  // A victim line's own entries had not yet learned its state. The head
  // may still be in LNK.
  logic victim_head_fresh;
  always_comb begin
    victim_head_fresh = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (res_head_vec[entry] && !(phase[entry] inside {HP_RES, HP_DIR, HP_DECIDE})) begin
        victim_head_fresh = 1'b0;
      end
    end
  end

  victim_before_decision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_victim |-> victim_head_fresh);

  // Victims always find a free eviction entry and room in the queue
  victim_has_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) victim_take |-> evict_free_valid);
  victim_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) victim_in_ready);

  // The last entry frees a line it holds without a way only in HOME. A
  // line left in another state is evicted by the entry first.
  exported_line_has_way_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !next_valid[release_index] && !side[release_index] && !has_way[release_index]
      |-> state[release_index].kind == EXD_INVALID);

  // A lookup leaves only with a free entry of its class already picked,
  // and names that entry's line once it is claimed
  logic              lookup_take;
  logic [IndexW-1:0] lookup_entry;
  logic              lookup_snoop;
  logic [IndexW-1:0] update_entry;

  assign lookup_take  = exd_req_valid && exd_req_ready && exd_req_op == DIR_APPLY;
  assign lookup_entry = exd_req_id[IndexW-1:0];
  assign lookup_snoop = exd_req_apply inside {EXD_APPLY_SNP_INV, EXD_APPLY_SNP_DATA};
  assign update_entry = exd_req_id[IndexW-1:0];

  lookup_free_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      exd_req_valid && exd_req_op == DIR_APPLY |-> !valid[lookup_entry] &&
      (lookup_snoop ? (lookup_entry >= IndexW'(SNOOP_BASE) && lookup_entry < IndexW'(HT_ENTRIES))
                    : lookup_entry < IndexW'(SNOOP_BASE)));
  lookup_live_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_take |=> valid[$past(
      lookup_entry
  )] && lines[$past(
      lookup_entry
  )] == $past(
      exd_req_line
  ));

  // Only the last entry on a line writes the directory, and never a snoop
  // served beside an active entry
  update_last_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      exd_req_valid && exd_req_op == DIR_UPDATE |-> valid[update_entry] &&
      !next_valid[update_entry] && !side[update_entry] && update_entry < IndexW'(HT_ENTRIES));

  // Each bit of the clear mask names a tracker entry freed in this cycle
  logic [HT_ENTRIES-1:0] freed;

  always_comb begin
    freed = '0;
    if (release_valid && release_index < IndexW'(HT_ENTRIES)) begin
      freed[release_index[$clog2(HT_ENTRIES)-1:0]] = 1'b1;
    end
  end

  clear_mask_freed_a :
  assert property (@(posedge clk) disable iff (!rst_n) clear_mask == freed);
  clear_mask_c :
  cover property (@(posedge clk) disable iff (!rst_n) |clear_mask);

  // Responses to the home find an entry waiting for them
  home_ack_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_ack |-> valid[home_index] && acks_wait[home_index] != '0);
  home_data_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_data |-> valid[home_index] && data_wait[home_index]);

  // Handshakes hold their offer until taken
  exd_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      exd_req_valid && !exd_req_ready |=> exd_req_valid && $stable(
      {exd_req_op, exd_req_line, exd_req_id}
  ));
  fwd_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid && !fwd_ready |=> fwd_valid && $stable(
      fwd_pkt
  ));
  rsp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_pkt
  ));

  // The response register holds exactly the responses taken from the
  // entries and not yet sent
  logic [1:0] rsp_stage_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_stage_q <= '0;
    end else begin
      rsp_stage_q <= rsp_stage_q + 2'(pick_rsp_take) - 2'(rsp_valid && rsp_ready);
    end
  end

  rsp_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_stage_q == 2'(rsp_valid));

  // Each response the port takes reaches its entry in the next cycle
  home_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_rsp_take |=> (home_ack == ($past(fab_rsp_opcode) == F_INV_ACK)) &&
      (home_data == ($past(fab_rsp_opcode) == F_HOME_DATA)) && home_index == $past(fab_rsp_index));
  home_stage_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !fab_rsp_take |=> !home_ack && !home_data);
  sock_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sock_req_valid && !sock_req_ready |=> sock_req_valid &&
      $stable(
      {sock_req_opcode, sock_req_tag, sock_req_addr}
  ));
  snp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && !snp_rsp_ready |=> snp_rsp_valid && $stable(
      snp_rsp_tag
  ));
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {exd_req_valid, fwd_valid, rsp_valid, sock_req_valid, snp_rsp_valid}
  ));

  // No transfer is accepted in reset
  quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !fab_req_ready && !snp_req_ready && !fab_rsp_ready);

  // Every entry is freed within the bound
  localparam int unsigned AgeW = $clog2(LIFE_BOUND + 1);

  logic [AgeW-1:0] age_q[ENTRIES];

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (!rst_n || !valid[entry]) begin
        age_q[entry] <= '0;
      end else if (age_q[entry] != AgeW'(LIFE_BOUND)) begin
        age_q[entry] <= age_q[entry] + 1'b1;
      end
    end
  end

  logic too_old;
  always_comb begin
    too_old = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (age_q[entry] == AgeW'(LIFE_BOUND)) begin
        too_old = 1'b1;
      end
    end
  end

  entry_freed_in_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) !too_old);

  // A line sent with its response is handed to the packet layer, which
  // frees it, so the tracker never frees it itself
  logic [LB_MAX_ENTRIES-1:0] released_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= '0;
    end else begin
      if (rsp_valid && rsp_ready && rsp_pkt.release_buffer) begin
        released_q[rsp_pkt.buffer] <= 1'b1;
      end
      if (lb_alloc_take) begin
        released_q[lb_alloc_id] <= 1'b0;
      end
      if (fab_req_take) begin
        released_q[fab_req_buffer] <= 1'b0;
      end
      if (home_data) begin
        released_q[home_buffer] <= 1'b0;
      end
    end
  end

  response_release_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> (rsp_pkt.release_buffer == rsp_pkt.has_data) &&
      (!rsp_pkt.release_buffer || (rsp_pkt.buffer_class == LB_CLS_HT)));
  forward_keeps_a :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid |-> !fwd_pkt.release_buffer);
  released_not_freed_a :
  assert property (@(posedge clk) disable iff (!rst_n) lb_free_valid |-> !released_q[lb_free_id]);
  release_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready && rsp_pkt.release_buffer);

  // ---------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------

  cp_home_wb_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |bnc_ht.ev.drop_write);

  cp_snoop_before_own :
  cover property (@(posedge clk) disable iff (!rst_n) bnc_ht.ev.side_start);

  // A GONE victim is recalled, a FRESH one back-invalidated
  cp_exd_evict_recall :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.ev.victim_take && (bnc_ht.ev.victim_state.kind == EXD_GONE));

  cp_exd_evict_inv :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.ev.victim_take &&
      (bnc_ht.ev.victim_state.kind inside {EXD_FRESH_PTR, EXD_FRESH_VEC}));

  // An invalidation from the pair vector leaves out a node that the vector names
  cp_vector_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.u_work.now_valid && (bnc_ht.u_work.u_decide.state.kind == EXD_FRESH_VEC) &&
      (bnc_ht.u_work.u_decide.kind inside {HK_RD_OWN, HK_UPGRADE}) &&
      (|(bnc_ht.u_work.u_decide.u_sharers.holders & ~bnc_ht.u_work.u_decide.u_sharers.inv_targets)));

  // Keep an entry whose reservation is at the pool or answered now
  reserve_in_flight_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (bnc_ht.u_work.reserve_busy & ~valid) == '0);

  // Apply every reservation grant to its entry
  reserve_grant_applied_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.ev.reserve_valid && bnc_ht.ev.reserve_grant |=>
      bnc_ht.ent.has_reserve[$past(bnc_ht.ev.reserve_index)]);

  // Give back the reservation of a read that LNK places behind its line
  reserve_linked_cancel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_valid && !lnk_victim && (bnc_ht.ev.lnk_tail_found || bnc_ht.ev.lnk_insert) |=>
      !bnc_ht.ent.need_reserve[$past(lnk_index)] &&
      (!bnc_ht.ent.has_reserve[$past(lnk_index)] || bnc_ht.ent.cancel_pend[$past(lnk_index)]));

  // Keep a victim queue place for every allocation in flight, and take
  // victims only from allocation answers
  victim_places_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_ht.u_intake.alloc_out_q) + int'(bnc_ht.u_intake.victim_count) <=
      int'(bnc_ht.u_intake.VictimDepth));
  victim_of_allocation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.ev.victim_push |-> bnc_ht.u_intake.alloc_answer);

  cp_evict_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.fab_req.valid && bnc_ht.u_intake.req_free_valid_q && !bnc_ht.u_intake.victim_valid &&
      bnc_ht.u_intake.req_needs_alloc && !bnc_ht.u_intake.credit_ok &&
      (bnc_ht.u_intake.evict_used_q != '0));

  // Keep the PutMs held in entries below their limit
  putm_held_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_ht.u_intake.putm_held) <= int'(bnc_ht.u_intake.PutmLimit));

  // Hold one reservation request per entry at a time
  reserve_one_per_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.u_work.u_send.reserve_sent_valid && bnc_ht.u_work.u_send.reserve_valid |->
      bnc_ht.u_work.u_send.reserve_sent_index != bnc_ht.u_work.u_send.reserve_index);

  // Claim no entry whose reservation is answered now, because the grant
  // check leaves out the writes of a claim
  reserve_answer_not_claimed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.ev.reserve_valid |->
      !(bnc_ht.ev.cam_take && bnc_ht.ev.cam_index == bnc_ht.ev.reserve_index) &&
      !(bnc_ht.ev.evict_claim && bnc_ht.ev.evict_index == bnc_ht.ev.reserve_index));

  // Leave a claimed entry free in the next state that the request flops
  // read, because the claim is written past it
  claim_next_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.ev.cam_take |-> !bnc_ht.ent.valid_next[bnc_ht.ev.cam_index] &&
      bnc_ht.ent.phase_next[bnc_ht.ev.cam_index] == HP_IDLE);

  // Take a victim exactly when no new line is offered
  victim_take_no_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.ev.victim_take == (bnc_ht.u_intake.victim_valid && !bnc_ht.u_intake.cam_offer));

  // Keep the launched picks' flags equal to their entries' requests
  sock_pick_asks_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.u_work.u_send.u_sock_pick.valid == (bnc_ht.u_work.u_send.u_sock_pick.pick_valid_q &&
      bnc_ht.u_work.u_send.want_sock[bnc_ht.u_work.u_send.sock_index]));

  sock_pick_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.u_work.u_send.u_sock_pick.pick_valid_q |->
      bnc_ht.u_work.u_send.sock_pick_write == bnc_ht.ent.want_sock_write[bnc_ht.u_work.u_send.sock_index]);

  // Load no socket request into the pick for the entry the port takes,
  // because the pick reads that entry's request without the take
  sock_load_not_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.u_work.u_send.sock_valid && bnc_ht.u_work.u_send.sock.req_ready &&
      bnc_ht.u_work.u_send.sock_next_valid |->
      bnc_ht.u_work.u_send.sock_next_index != bnc_ht.u_work.u_send.sock_index);

  snp_pick_asks_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ht.u_work.u_send.u_snp_pick.valid == (bnc_ht.u_work.u_send.u_snp_pick.pick_valid_q &&
      bnc_ht.u_work.u_send.want_snp[bnc_ht.u_work.u_send.snp_index]));

  // Offer a socket write only while its entry still wants it
  sock_write_wanted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sock_req_valid && sock_req_has_data |-> bnc_ht.ent.want_sock_write[sock_req_tag[IndexW-1:0]]);

endmodule


bind bnc_ht bnc_ht_chk #(
    .ENTRIES(Entries)
) u_bnc_ht_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid           (ent.valid),
    .linked          (ent.linked),
    .tail            (ent.tail),
    .next_valid      (ent.next_valid),
    .side            (ent.side),
    .next            (ent.next),
    .phase           (ent.phase),
    .lines           (ent.lines),
    .has_way         (ent.has_way),
    .state           (ent.state),
    .res_valid       (ev.res_valid),
    .res_victim      (ev.res_victim),
    .res_index       (ev.res_index),
    .lnk_valid       (ev.lnk_valid),
    .lnk_victim      (ev.lnk_victim),
    .lnk_index       (ev.lnk_index),
    .snp_held        (ev.snp_held),
    .snp_take        (ev.cam_take && ev.cam_snoop),
    .snp_held_line   (u_intake.snp_line_q),
    .snp_arriving    (sock_snp_arriving),
    .sock_req_has_data(sock.req_has_data),
    .fwd_pend        (ent.fwd_pend),
    .inv_mask        (ent.inv_mask),
    .fwd_dst         (ent.fwd_dst),
    .res_tail_vec    (ev.res_tail_vec),
    .res_head_vec    (ev.res_head_vec),
    .victim_take     (ev.victim_take),
    .evict_free_valid(ev.evict_free_valid),
    .victim_in_ready (ev.victim_in_ready || !ev.victim_push),
    .exd_req_valid   (exd.req_valid),
    .exd_req_ready   (exd.req_ready),
    .exd_req_op      (exd.req_op),
    .exd_req_line    (exd.req_line),
    .exd_req_id      (exd.req_id),
    .exd_req_apply   (exd_ctl.apply),
    .clear_mask      (exd_ctl.clear_mask),
    .release_valid   (ev.release_valid),
    .release_index   (ev.release_index),
    .fwd_valid       (fab_fwd_out.valid),
    .fwd_ready       (fab_fwd_out.ready),
    .fwd_pkt         (fab_fwd_out.pkt),
    .rsp_valid       (fab_rsp_out.valid),
    .rsp_ready       (fab_rsp_out.ready),
    .rsp_pkt         (fab_rsp_out.pkt),
    .sock_req_valid  (sock.req_valid),
    .sock_req_ready  (sock.req_ready),
    .sock_req_opcode (sock.req_opcode),
    .sock_req_tag    (sock.req_tag),
    .sock_req_addr   (sock.req_addr),
    .snp_rsp_valid   (sock_snp.rsp_valid),
    .snp_rsp_ready   (sock_snp.rsp_ready),
    .snp_rsp_tag     (sock_snp.rsp_tag),
    .snp_rsp_addr    (sock_snp.rsp_addr),
    .home_ack        (ev.home_ack),
    .home_data       (ev.home_data),
    .home_index      (ev.home_index),
    .acks_wait       (ent.acks_wait),
    .data_wait       (ent.data_wait),
    .fab_req_ready   (fab_req.ready),
    .snp_req_ready   (sock_snp.req_ready),
    .fab_rsp_ready   (fab_rsp.ready),
    .lb_free_valid   (lb.free_valid),
    .lb_free_id      (lb.free_id),
    .lb_alloc_take   (lb.alloc_valid && lb.alloc_grant),
    .lb_alloc_id     (lb.alloc_id),
    .fab_req_take    (fab_req.valid && fab_req.ready && fab_req.pkt.has_data),
    .fab_req_buffer  (fab_req.pkt.buffer),
    .home_buffer     (ev.home_buffer),
    .res_snoop       (ev.res_snoop),
    .snp_req_valid   (sock_snp.req_valid),
    .pick_rsp_take   (ev.rsp_valid && ev.rsp_ready),
    .fab_rsp_take    (fab_rsp.valid && fab_rsp.ready),
    .fab_rsp_opcode  (fab_rsp.pkt.hdr.opcode),
    .fab_rsp_index   (fab_rsp.pkt.hdr.home_txn[$clog2(Entries)-1:0]),
    .write_waiting   (u_work.write_waiting),
    .write_offered   (u_work.write_offered),
    .answer_hold     (u_work.answer_hold),
    .fab_req_valid   (fab_req.valid),
    .fab_req_opcode  (fab_req.pkt.hdr.opcode),
    .fab_req_has_data(fab_req.pkt.has_data)
);
