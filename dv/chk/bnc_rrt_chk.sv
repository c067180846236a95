// Remote request tracker checker

module bnc_rrt_chk
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 128,
    parameter int unsigned ENTRY_BOUND = 40000
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned Entries = RRT_ENTRIES + WB_ENTRIES;

  // Line views of the bound tracker
  logic [Entries-1:0] heads_share_line;
  logic [Entries-1:0] owners_share_line;
  logic [Entries-1:0] sent_owner;

  always_comb begin
    heads_share_line  = '0;
    owners_share_line = '0;
    for (int e = 0; e < Entries; e++) begin
      sent_owner[e] = bnc_rrt.is_req[e] &&
          (bnc_rrt.state_q[e] inside {ST_GRANT, ST_CMP, ST_RELEASE});
    end
    for (int e = 0; e < Entries; e++) begin
      for (int f = e + 1; f < Entries; f++) begin
        if (bnc_rrt.valid_q[e] && bnc_rrt.valid_q[f] &&
            (bnc_rrt.line_q[e] == bnc_rrt.line_q[f])) begin
          if (!bnc_rrt.has_prev_q[e] && !bnc_rrt.has_prev_q[f]) begin
            heads_share_line[e] = 1'b1;
          end
          if (sent_owner[e] && sent_owner[f]) begin
            owners_share_line[e] = 1'b1;
          end
        end
      end
    end
  end

  // Two entries of one line are always linked
  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) heads_share_line == '0);

  // At most one request of a line is out in the fabric
  a_one_owner_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) owners_share_line == '0);

  // Every entry is freed within the bound
  localparam int unsigned AgeW = $clog2(ENTRY_BOUND + 1);
  logic [AgeW-1:0] age_q[Entries];

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (!rst_n || !bnc_rrt.valid_q[e]) begin
        age_q[e] <= '0;
      end else if (age_q[e] != AgeW'(ENTRY_BOUND)) begin
        age_q[e] <= age_q[e] + 1'b1;
      end
    end

    a_entry_freed :
    assert property (@(posedge clk) disable iff (!rst_n) age_q[e] != AgeW'(ENTRY_BOUND));

    // A request is sent only with its way secured
    a_way_secured :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.send_fire && bnc_rrt.send_onehot[e] && (bnc_rrt.state_q[e] == ST_SEND)
        |-> bnc_rrt.way_ok_q[e] && !bnc_rrt.rld_pending_q[e]);

    // An Upgrade waits for its directory result
    a_upgrade_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.send_fire && bnc_rrt.send_onehot[e] && (bnc_rrt.op_q[e] == REQ_UPGRADE)
        |-> bnc_rrt.way_ok_q[e] && !bnc_rrt.rld_pending_q[e]);

    // One parked forward per entry
    a_one_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.probe_park && (int'(bnc_rrt.probe_idx) == e) |-> !bnc_rrt.park_q[e]);

    // A request entry completes only with its way secured
    a_complete_with_way :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.valid_q[e] && (bnc_rrt.state_q[e] == ST_GRANT) ##1 (bnc_rrt.state_q[e] == ST_CMP)
        |-> bnc_rrt.way_ok_q[e]);

    // A freed entry holds no token and no buffer, and the link agent has
    // taken its last completion. Only a request entry leaves before its
    // completions are sent.
    a_free_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.bubble_free && bnc_rrt.bubble_onehot[e]
        |-> !bnc_rrt.token_q[e] && !bnc_rrt.buf_held_q[e] && !bnc_rrt.park_q[e] &&
            !bnc_rrt.ev.held_vec[e] && (bnc_rrt.is_req[e] || (bnc_rrt.cmp_out_q[e] == '0)));
  end

  // No read merges into an entry that took an Inv
  a_no_merge_after_inv :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.res_merge |-> !bnc_rrt.inv_q[bnc_rrt.tail_idx]);

  // A deferred response after an Inv grants I
  a_use_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.cmp_fire && (bnc_rrt.state_q[bnc_rrt.u_cmp.cmp_idx] == ST_CMP) &&
      bnc_rrt.inv_q[bnc_rrt.u_cmp.cmp_idx] && (bnc_rrt.op_q[bnc_rrt.u_cmp.cmp_idx] == REQ_RD_SHARED)
      |=> bnc_rrt.cmp.state == MESI_I);

  // Free and reserved tokens never exceed the writeback slots
  a_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_rrt.tokens_q) + int'(bnc_rrt.reserved_q) <= WB_ENTRIES);

  // A token is reserved only with one left for recalls
  a_reserve_keeps_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.token_reserve |-> int'(bnc_rrt.tokens_q) >= 2);

  // Tokens are given back and spent only while reserved
  a_reserved_spent :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_rrt.wb_token.give_back) + int'(bnc_rrt.token_take_wb) <= int'(bnc_rrt.reserved_q));

  // A WbMtoI offered always holds a reservation, so it is never refused for
  // want of a writeback slot
  a_wb_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.req.valid && sl_takes_wb_token(bnc_rrt.req.opcode) |-> bnc_rrt.reserved_any_q);

  // A WbMtoI or victim that opens a writeback entry finds a slot picked
  a_wb_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.res_take_wb |-> bnc_rrt.wb_pick_valid_q &&
      !bnc_rrt.valid_q[int'(bnc_rrt.wb_pick_q) + int'(RRT_ENTRIES)]);

  // Token flags agree with the count
  a_token_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnc_rrt.tokens_any_q == (bnc_rrt.tokens_q != '0)) &&
      (bnc_rrt.tokens_two_q == (int'(bnc_rrt.tokens_q) >= 2)) &&
      (bnc_rrt.tokens_three_q == (int'(bnc_rrt.tokens_q) >= 3)) &&
      (bnc_rrt.reserved_any_q == (bnc_rrt.reserved_q != '0)));

  // Victims never overflow their queue
  a_victim_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.victim_push |-> bnc_rrt.u_dirq.victim_in_ready);

  // Directory contexts never overflow
  a_ctx_room :
  assert property (@(posedge clk) disable iff (!rst_n) bnc_rrt.u_dirq.ctx_push |-> bnc_rrt.u_dirq.ctx_in_ready);

  // Handshakes hold until taken
  a_fab_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.fab_req.valid && !bnc_rrt.fab_req.ready
      |=> bnc_rrt.fab_req.valid && $stable(
      bnc_rrt.fab_req.pkt
  ));

  a_cmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.cmp.valid && !bnc_rrt.cmp.ready |=> bnc_rrt.cmp.valid && $stable(
      bnc_rrt.cmp.tag
  ));

  // A completion with data or an error is loaded only while the link agent
  // reports room for it
  a_cmp_data_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(bnc_rrt.u_cmp.cmp_fire) && (bnc_rrt.cmp.has_data || bnc_rrt.cmp.error)
      |-> $past(bnc_rrt.cmp.data_room));

  a_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.probe.release_valid && !bnc_rrt.probe.release_ready
      |=> bnc_rrt.probe.release_valid && $stable(
      bnc_rrt.probe.release_hdr
  ));

  a_recall_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.recall.req_valid && !bnc_rrt.recall.req_ready
      |=> bnc_rrt.recall.req_valid && $stable(
      bnc_rrt.recall.req_addr
  ));

  // A served pulse reaches the writeback entries only after the snoop engine's
  a_served_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.u_side.served_valid_q |-> $past(bnc_rrt.probe.served_valid));

  // Nothing is accepted in reset
  a_no_accept_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !bnc_rrt.req.ready && !bnc_rrt.wb_token.spend_ready && !bnc_rrt.fab_rsp.ready &&
                 !bnc_rrt.probe.probe_ready && !bnc_rrt.recall.rsp_ready);

  // The registered room flag never lets in a read without a free entry past
  // the pick, so a read taken straight into the CAM always has one
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.u_res.req_accept && !bnc_rrt.u_res.req_is_wb |-> bnc_rrt.req_cand_found);

  // A held request leaves in the first cycle that the CAM is free, because
  // no request is resolved beside it to take the last free entry
  a_hold_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.u_res.hold_q && bnc_rrt.u_res.req_slot |=> !bnc_rrt.u_res.hold_q);

  // Count directory victims as they leave the directory and as they meet the
  // CAM, and note at each writeback check how many had left before it
  localparam int unsigned WbBase = RRT_ENTRIES;
  longint unsigned victims_left_q;
  longint unsigned victims_matched_q;
  longint unsigned victims_before_check_q[WB_ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victims_left_q    <= 0;
      victims_matched_q <= 0;
      for (int w = 0; w < WB_ENTRIES; w++) victims_before_check_q[w] <= 0;
    end else begin
      victims_left_q <= victims_left_q + longint'(bnc_rrt.victim_push);
      victims_matched_q <= victims_matched_q +
          longint'(bnc_rrt.res_valid_q && (bnc_rrt.res_item_q.kind == ITEM_VICTIM));
      for (int w = 0; w < WB_ENTRIES; w++) begin
        if (bnc_rrt.rr_vec[WbBase+w] && (bnc_rrt.rr_kind_q == CTX_WB_CHECK)) begin
          victims_before_check_q[w] <= victims_left_q;
        end
      end
    end
  end

  // A held writeback polls only after every victim that left the directory
  // before its check has met the CAM, so a victim of its own line has flagged
  // it before a poll can drop its data
  for (genvar w = 0; w < WB_ENTRIES; w++) begin : g_wb
    a_poll_after_victims :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.bubble_poll && bnc_rrt.bubble_onehot[WbBase+w]
        |-> victims_matched_q >= victims_before_check_q[w]);

    a_poll_answer_after_victims :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.rr_vec[WbBase+w] && (bnc_rrt.rr_kind_q == CTX_POLL)
        |-> victims_matched_q >= victims_before_check_q[w]);
  end

  // A read ready to send is passed over by at most RRT_ENTRIES - 1 other read
  // sends of the send pick. The count runs while stock is empty too, so a
  // waiting read cannot be starved by lower entries that are refilled.
  localparam int unsigned PassW = $clog2(RRT_ENTRIES + 1);
  logic read_sent;

  assign read_sent = bnc_rrt.send_fire && (bnc_rrt.send_onehot[RRT_ENTRIES-1:0] != '0);

  for (genvar e = 0; e < RRT_ENTRIES; e++) begin : g_read
    logic             ready_to_send;
    logic [PassW-1:0] passed_q;

    assign ready_to_send = bnc_rrt.valid_q[e] && (bnc_rrt.state_q[e] == ST_SEND) &&
        !bnc_rrt.has_prev_q[e] && bnc_rrt.way_ok_q[e] && !bnc_rrt.rld_pending_q[e];

    always_ff @(posedge clk) begin
      if (!rst_n || !ready_to_send) begin
        passed_q <= '0;
      end else if (read_sent && !bnc_rrt.send_onehot[e] && (passed_q != PassW'(RRT_ENTRIES))) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_read_send_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q < PassW'(RRT_ENTRIES));
  end

  // Directory retries and writeback polls wait for the retry window. One
  // that waits is passed over by at most Entries - 1 others served there,
  // since a retry that keeps finding its set full must not hold off the
  // polls whose writebacks give back the pool.
  localparam int unsigned TimedW = $clog2(Entries + 1);
  logic timed_served;

  assign timed_served = (bnc_rrt.u_dirq.bubble_rld &&
                         bnc_rrt.u_table.full_retry_q[bnc_rrt.u_dirq.bubble_idx]) ||
      bnc_rrt.u_dirq.bubble_poll;

  for (genvar e = 0; e < Entries; e++) begin : g_timed
    logic              waiting;
    logic [TimedW-1:0] passed_q;

    assign waiting = bnc_rrt.u_table.valid_q[e] && !bnc_rrt.u_table.rld_pending_q[e] &&
        ((bnc_rrt.u_table.rld_todo_q[e] && bnc_rrt.u_table.full_retry_q[e] &&
          (bnc_rrt.u_table.state_q[e] != ST_WB_HOLD) &&
          ((bnc_rrt.u_table.kind_q[e] != KIND_REQ) || bnc_rrt.u_table.token_q[e] ||
           (bnc_rrt.tokens_q != '0))) ||
         ((bnc_rrt.u_table.state_q[e] == ST_WB_HOLD) && bnc_rrt.u_dirq.poll_clear[e]));

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || (timed_served && bnc_rrt.u_dirq.bubble_onehot[e])) begin
        passed_q <= '0;
      end else if (timed_served && (passed_q != TimedW'(Entries))) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_timed_bubble_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q < TimedW'(Entries))
    else $error("RRT entry %0d passed over by %0d retries and polls", e, passed_q);
  end

  // A writeback check that waits for a bubble is passed over only by the
  // entry already picked and by the other writeback checks, because a
  // forward that meets the writeback entry waits for its check
  localparam int unsigned CheckW = $clog2(WB_ENTRIES + 2);
  logic bubble_served;

  assign bubble_served = bnc_rrt.u_dirq.bubble_taken;

  for (genvar w = 0; w < WB_ENTRIES; w++) begin : g_check
    logic              waiting;
    logic [CheckW-1:0] passed_q;

    assign waiting = bnc_rrt.u_table.valid_q[WbBase+w] &&
        (bnc_rrt.u_table.kind_q[WbBase+w] == KIND_WB) &&
        (bnc_rrt.u_table.state_q[WbBase+w] == ST_WB_CHECK) &&
        bnc_rrt.u_table.rld_todo_q[WbBase+w] && !bnc_rrt.u_table.rld_pending_q[WbBase+w];

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || (bubble_served && bnc_rrt.u_dirq.bubble_onehot[WbBase+w])) begin
        passed_q <= '0;
      end else if (bubble_served && (passed_q != CheckW'(WB_ENTRIES + 1))) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_check_bubble_first :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q <= CheckW'(WB_ENTRIES))
    else $error("writeback check of slot %0d passed over by %0d bubble actions", w, passed_q);
  end

  // A writeback entry owes its Cmp from its opening, and the Cmps are handed
  // over oldest first. A read completion takes a turn only after
  // WB_CMP_STREAK writeback Cmps in a row, so a writeback Cmp is passed over
  // by at most the WB_ENTRIES - 1 Cmps owed before it and one read
  // completion for each WB_CMP_STREAK of them, plus one.
  localparam int unsigned WbCmpPasses = (WB_ENTRIES - 1) + (WB_ENTRIES - 1) / WB_CMP_STREAK + 1;
  localparam int unsigned OwedW = 16;
  localparam int unsigned WbPassW = $clog2(WbCmpPasses + 2);
  logic [OwedW-1:0] owed_age_q[WB_ENTRIES];
  logic [WB_ENTRIES-1:0] owed;

  always_comb begin
    for (int w = 0; w < WB_ENTRIES; w++) begin
      owed[w] = bnc_rrt.valid_q[WbBase+w] && bnc_rrt.view.wb_cmp_q[WbBase+w];
    end
  end

  for (genvar w = 0; w < WB_ENTRIES; w++) begin : g_wb_cmp
    logic [WbPassW-1:0] passed_q;
    logic               handed;
    logic               older_waits;

    assign handed = bnc_rrt.cmp_fire && bnc_rrt.ev.cmp_onehot[WbBase+w];

    always_comb begin
      older_waits = 1'b0;
      for (int v = 0; v < WB_ENTRIES; v++) begin
        if ((v != w) && owed[v] && (owed_age_q[v] > owed_age_q[w])) older_waits = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !owed[w]) begin
        owed_age_q[w] <= '0;
        passed_q <= '0;
      end else begin
        if (owed_age_q[w] != '1) owed_age_q[w] <= owed_age_q[w] + 1'b1;
        if (bnc_rrt.cmp_fire && !handed && (passed_q != WbPassW'(WbCmpPasses + 1)))
          passed_q <= passed_q + 1'b1;
      end
    end

    // The Cmp of a WbMtoI or Evict is owed from the cycle after its entry
    // opens, whatever the entry's state
    a_wb_cmp_at_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bnc_rrt.valid_q[WbBase+w] ##1
        bnc_rrt.valid_q[WbBase+w] && (bnc_rrt.u_table.kind_q[WbBase+w] inside {KIND_WB, KIND_EVICT})
        |-> bnc_rrt.view.wb_cmp_q[WbBase+w]);

    a_wb_cmp_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) handed |-> !older_waits)
    else $error("writeback Cmp of slot %0d handed over before an older one", w);

    a_wb_cmp_passes :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q <= WbPassW'(WbCmpPasses))
    else $error("writeback Cmp of slot %0d passed over by %0d completions", w, passed_q);

    // A WbMtoI's data stays in its entry until the check has decided where
    // it goes, because the socket holds no copy once it has the Cmp
    a_wb_data_in_check :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_rrt.valid_q[WbBase+w] && (bnc_rrt.u_table.kind_q[WbBase+w] == KIND_WB) &&
        (bnc_rrt.state_q[WbBase+w] inside {ST_WAIT, ST_WB_CHECK})
        |-> bnc_rrt.buf_held_q[WbBase+w]);
  end

  // At most one writeback entry joins the Cmp queue per cycle, and it has room
  a_wb_cmp_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(bnc_rrt.u_cmp.wb_push_vec) &&
      (!bnc_rrt.u_cmp.wb_push || bnc_rrt.u_cmp.wb_queue_ready));

  // A read completion ready to go is passed over by at most WB_CMP_STREAK
  // writeback Cmps in a row
  localparam int unsigned StreakW = $clog2(WB_CMP_STREAK + 2);
  logic [StreakW-1:0] read_passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !bnc_rrt.u_cmp.req_go || bnc_rrt.u_cmp.take_req) begin
      read_passed_q <= '0;
    end else if (bnc_rrt.u_cmp.take_wb && (read_passed_q != StreakW'(WB_CMP_STREAK + 1))) begin
      read_passed_q <= read_passed_q + 1'b1;
    end
  end

  a_read_cmp_turn :
  assert property (@(posedge clk) disable iff (!rst_n) read_passed_q <= StreakW'(WB_CMP_STREAK));

  // A forward that meets a writeback entry before its check is answered is
  // retried, since the entry may hold the only copy of the line. A recall
  // of the line that the writeback follows parks the forward instead.
  a_forward_waits_for_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.u_res.res_probe && !bnc_rrt.u_res.probe_is_inv && bnc_rrt.u_res.wb_checking &&
      !bnc_rrt.u_res.wb_serves && !bnc_rrt.u_res.wb_recalling
      |-> int'(bnc_rrt.u_res.probe_res) == 4);

  // Every merged read waits in exactly one list. A waiting slot is the head
  // of one entry's list or follows exactly one waiting slot that is not a
  // tail, and the head and tail of every list are waiting slots.
  logic [WAITERS-1:0] waiter_tail;
  logic [WAITERS-1:0] waiter_once;
  logic               waiter_list_broken;

  always_comb begin
    waiter_tail        = '0;
    waiter_list_broken = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (bnc_rrt.valid_q[e] && bnc_rrt.view.wl_any_q[e]) begin
        waiter_tail[bnc_rrt.view.wl_tail_q[e]] = 1'b1;
        if (!bnc_rrt.waiter_valid_q[bnc_rrt.view.wl_head_q[e]] ||
            !bnc_rrt.waiter_valid_q[bnc_rrt.view.wl_tail_q[e]]) begin
          waiter_list_broken = 1'b1;
        end
      end
    end
    for (int w = 0; w < WAITERS; w++) begin
      int preceding;
      preceding = 0;
      for (int e = 0; e < Entries; e++) begin
        if (bnc_rrt.valid_q[e] && bnc_rrt.view.wl_any_q[e] &&
            (bnc_rrt.view.wl_head_q[e] == WAITER_W'(w))) begin
          preceding++;
        end
      end
      for (int v = 0; v < WAITERS; v++) begin
        if (bnc_rrt.waiter_valid_q[v] && !waiter_tail[v] && (bnc_rrt.ev.waiter_next[v] == WAITER_W'(w))) begin
          preceding++;
        end
      end
      waiter_once[w] = preceding == 1;
    end
  end

  a_waiter_lists_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !waiter_list_broken);

  a_waiter_reached_once :
  assert property (@(posedge clk) disable iff (!rst_n) (bnc_rrt.waiter_valid_q & ~waiter_once) == '0);

  // Every completion answers an open socket request, so no read, merged or
  // not, is answered twice
  logic [(1 << SL_TAG_W)-1:0] tag_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_open_q <= '0;
    end else begin
      if (bnc_rrt.cmp.valid && bnc_rrt.cmp.ready) tag_open_q[bnc_rrt.cmp.tag] <= 1'b0;
      if (bnc_rrt.u_res.req_accept) tag_open_q[bnc_rrt.req.tag] <= 1'b1;
    end
  end

  a_cmp_answers_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.cmp.valid && bnc_rrt.cmp.ready |-> tag_open_q[bnc_rrt.cmp.tag]);

  // Lend a forward only a buffer that holds data and is not being freed
  a_lend_has_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.ev.probe_lend |->
      (bnc_rrt.u_table.kind_q[bnc_rrt.probe_idx] != KIND_RECALL) ||
      bnc_rrt.u_table.rc_data_q[bnc_rrt.probe_idx]);

  a_lend_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.ev.probe_lend |-> !bnc_rrt.ev.free_vec[bnc_rrt.probe_idx]);

  // A probe is answered two cycles after it is taken
  a_probe_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.probe.probe_valid && bnc_rrt.probe.probe_ready |-> ##2 bnc_rrt.probe.result_valid);

  // ---------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------

  // Record last cycle's park marks and writeback states
  logic         [Entries-1:0] park_before;
  entry_state_e               state_before[Entries];

  always_ff @(posedge clk) begin
    park_before  <= bnc_rrt.park_q;
    state_before <= bnc_rrt.state_q;
  end

  // Find a writeback finished without a PutM, and an Upgrade sent as RdOwn
  logic wb_done_without_putm;
  logic upgrade_as_rdown;

  always_comb begin
    wb_done_without_putm = 1'b0;
    for (int e = RRT_ENTRIES; e < Entries; e++) begin
      if (bnc_rrt.valid_q[e] && (bnc_rrt.state_q[e] == ST_WB_END) &&
          (state_before[e] inside {ST_WAIT, ST_WB_HOLD})) begin
        wb_done_without_putm = 1'b1;
      end
    end
  end

  assign upgrade_as_rdown = (bnc_rrt.u_send.send_pkt.hdr.opcode == F_RD_OWN) &&
      ((bnc_rrt.u_send.res_fast && (bnc_rrt.u_send.res_item_q.opcode == SL_UPGRADE)) ||
       (bnc_rrt.u_send.rsp_fast && (bnc_rrt.op_q[bnc_rrt.u_send.fast_idx] == REQ_UPGRADE)) ||
       (bnc_rrt.send_fire && !bnc_rrt.u_send.res_fast && !bnc_rrt.u_send.rsp_fast &&
        (bnc_rrt.state_q[bnc_rrt.u_send.send_idx] == ST_SEND) &&
        (bnc_rrt.op_q[bnc_rrt.u_send.send_idx] == REQ_UPGRADE)));

  cp_read_merged :
  cover property (@(posedge clk) disable iff (!rst_n) bnc_rrt.res_merge);

  cp_forward_parked :
  cover property (@(posedge clk) disable iff (!rst_n) |(park_before & ~bnc_rrt.park_q));

  // Note a shared grant offered in S, which an Inv may turn into I
  logic offered_shared_q;
  logic fired_q;

  always_ff @(posedge clk) begin
    fired_q <= rst_n && bnc_rrt.cmp_fire;
    if (!rst_n || bnc_rrt.cmp_fire || (bnc_rrt.cmp.valid && bnc_rrt.cmp.ready)) begin
      offered_shared_q <= 1'b0;
    end else if (fired_q) begin
      offered_shared_q <= bnc_rrt.cmp.state == MESI_S;
    end
  end

  cp_use_once_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.cmp.valid && bnc_rrt.cmp.ready && (bnc_rrt.cmp.state == MESI_I) &&
      bnc_rrt.inv_q[bnc_rrt.u_cmp.cmp_idx_q] &&
      (bnc_rrt.op_q[bnc_rrt.u_cmp.cmp_idx_q] == REQ_RD_SHARED) && offered_shared_q);

  cp_stale_wback :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|bnc_rrt.ev.rsp_vec) && (bnc_rrt.ev.rsp_data.opcode == F_WB_ACK) && bnc_rrt.ev.rsp_data.stale);

  cp_upgrade_as_rdown :
  cover property (@(posedge clk) disable iff (!rst_n) upgrade_as_rdown);

  cp_rld_recall :
  cover property (@(posedge clk) disable iff (!rst_n) bnc_rrt.ev.res_victim_new);

  cp_recall_entry_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.res_new && !bnc_rrt.res_link && !bnc_rrt.res_is_wb && !bnc_rrt.ev.res_is_evict &&
      !bnc_rrt.look_find && (bnc_rrt.tokens_q == '0));

  cp_wait_behind_wb :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.res_new && !bnc_rrt.res_is_wb && (|bnc_rrt.ev.wb_match));

  cp_snoop_meets_wb :
  cover property (@(posedge clk) disable iff (!rst_n) wb_done_without_putm);

  // Count the request stock with its requests in flight
  a_stock_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_rrt.u_side.stock_ahead) <= STOCK);

  // Hold one reservation request per recall entry at a time
  a_recall_reserve_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_rrt.u_side.reserve_sent_valid && bnc_rrt.u_side.reserve_answer_valid &&
      bnc_rrt.u_side.reserve_sent_tag[$bits(bnc_rrt.u_side.reserve_sent_tag)-1] &&
      bnc_rrt.u_side.reserve_answer_tag[$bits(bnc_rrt.u_side.reserve_answer_tag)-1] |->
      bnc_rrt.u_side.reserve_sent_tag != bnc_rrt.u_side.reserve_answer_tag);

endmodule


bind bnc_rrt bnc_rrt_chk #(
    .RRT_ENTRIES(RRT_ENTRIES)
) u_bnc_rrt_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
