// Home tracker entry chain and phase

module bnc_ht_table
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input logic                 clk,
    input logic                 rst_n,
          bnc_ht_entry_if.chain ent,
          bnc_ht_event_if.store ev
);

  typedef logic [IndexW-1:0] index_t;

  logic      [ENTRIES-1:0] valid_q;
  ht_phase_e               phase_q      [ENTRIES];
  logic      [ENTRIES-1:0] dir_wait_q;

  // Chain of entries for one line
  logic      [ENTRIES-1:0] linked_q;
  logic      [ENTRIES-1:0] tail_q;
  logic      [ENTRIES-1:0] next_valid_q;
  index_t                  next_q       [ENTRIES];
  index_t                  host_q       [ENTRIES];

  // Next chain and phase
  logic      [ENTRIES-1:0] valid_d;
  ht_phase_e               phase_d      [ENTRIES];
  logic      [ENTRIES-1:0] dir_wait_d;
  logic      [ENTRIES-1:0] linked_d;
  logic      [ENTRIES-1:0] tail_d;
  logic      [ENTRIES-1:0] next_valid_d;

  // Resolve in RES: the entries named by the link vector point to the new
  // entry. The fields that a snoop placed behind the active entry takes
  // over from it are registered for LNK. A new line's resolve finds at most
  // one tail and one active entry (one_tail_found_a, one_active_found_a),
  // so they are read through their match vectors.
  index_t                  copy_next;
  logic                    copy_next_valid;
  logic                    copy_tail;
  logic                    copy_next_wait;
  index_t                  copy_next_q;
  logic                    copy_next_valid_q;
  logic                    copy_tail_q;
  logic                    copy_next_wait_q;
  index_t                  relink_next_q;
  logic   [ENTRIES-1:0]    next_wait_now;

  always_comb begin
    copy_next = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ev.res_active_vec[entry]) begin
        copy_next = copy_next | next_q[entry];
      end
    end
  end

  assign copy_next_valid = |(next_valid_q & ev.res_active_vec);
  assign copy_tail       = |(ev.res_tail_vec & ev.res_active_vec);
  assign copy_next_wait  = |(next_wait_now & ev.res_active_vec);

  always_ff @(posedge clk) begin
    copy_next_q       <= copy_next;
    copy_next_valid_q <= copy_next_valid;
    copy_tail_q       <= copy_tail;
    copy_next_wait_q  <= copy_next_wait;
    relink_next_q     <= next_q[ev.res_head];
  end

  // A socket snoop at a victim line's head, or waiting behind that head,
  // goes directly behind the eviction entry, which then drops its own
  // socket write and hands the snoop its data. The head is found in RES and
  // relinked in LNK.
  logic                    lnk_new;
  logic                    relink_valid;
  logic                    relink_move;
  index_t                  relink_index;
  index_t                  relink_next;

  assign lnk_new      = ev.lnk_valid && !ev.lnk_victim;
  assign relink_valid = ev.lnk_valid && ev.lnk_victim && ev.lnk_head_found;
  assign relink_index = ev.lnk_head;
  assign relink_move  = relink_valid && ent.snoop_behind[relink_index];
  assign relink_next  = relink_next_q;

  // Next chain and phase of every entry
  always_comb begin
    valid_d = valid_q;
    phase_d = phase_q;
    linked_d = linked_q;
    tail_d = tail_q;
    next_valid_d = next_valid_q;
    dir_wait_d = dir_wait_q;

    // Claim an eviction entry for a victim
    if (ev.evict_claim) begin
      valid_d[ev.evict_index]      = 1'b1;
      phase_d[ev.evict_index]      = HP_RES;
      linked_d[ev.evict_index]     = 1'b0;
      tail_d[ev.evict_index]       = 1'b0;
      next_valid_d[ev.evict_index] = 1'b0;
      dir_wait_d[ev.evict_index]   = 1'b0;
    end

    // Directory answer
    if (ev.rsp_mine) begin
      dir_wait_d[ev.rsp_index] = 1'b0;
      if (ev.rsp_head) begin
        phase_d[ev.rsp_index] = HP_DECIDE;
      end
    end

    // Write the new entry in LNK, behind the tail, behind the active entry
    // for a snoop, or as the line's active entry
    if (lnk_new) begin
      if (ev.lnk_insert) begin
        linked_d[ev.lnk_index]     = 1'b1;
        phase_d[ev.lnk_index]      = HP_LINK;
        next_valid_d[ev.lnk_index] = copy_next_valid_q;
        tail_d[ev.lnk_index]       = copy_tail_q;
      end else begin
        tail_d[ev.lnk_index] = 1'b1;
        if (ev.lnk_tail_found) begin
          linked_d[ev.lnk_index] = 1'b1;
          phase_d[ev.lnk_index]  = HP_LINK;
        end else begin
          phase_d[ev.lnk_index] = HP_DIR;
        end
      end
    end

    // Place a victim in LNK ahead of any entry of its line
    if (ev.lnk_valid && ev.lnk_victim) begin
      phase_d[ev.lnk_index] = HP_DECIDE;
      tail_d[ev.lnk_index]  = !ev.lnk_chain;
      if (ev.lnk_head_found) begin
        next_valid_d[ev.lnk_index] = 1'b1;
        linked_d[relink_index]     = 1'b1;
        phase_d[relink_index]      = HP_LINK;
      end
      if (relink_move) begin
        next_valid_d[relink_index] = next_valid_q[relink_next];
        tail_d[relink_index]       = tail_q[relink_next];
        next_valid_d[relink_next]  = 1'b1;
        tail_d[relink_next]        = 1'b0;
      end
    end

    // Link the new entry in RES behind the entries of its link vector. This
    // comes after LNK, because the entry in LNK can be one of them.
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ev.res_link_vec[entry]) begin
        next_valid_d[entry] = 1'b1;
        tail_d[entry]       = 1'b0;
      end
    end

    // Take a waiting snoop out of the chain to serve it beside its host
    if (ev.side_start) begin
      next_valid_d[ev.side_host]  = next_valid_q[ev.side_snoop];
      tail_d[ev.side_host]        = tail_q[ev.side_snoop];
      next_valid_d[ev.side_snoop] = 1'b0;
      tail_d[ev.side_snoop]       = 1'b0;
      phase_d[ev.side_snoop]      = HP_DECIDE;
    end

    // Apply a decision
    if (ev.decide_valid) begin
      phase_d[ev.decide_index] = HP_RUN;
    end

    // Finish the work, or evict a line that was left without a way
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ev.work_done[entry]) begin
        phase_d[entry] = HP_RETIRE;
      end
      if (ev.evict_self[entry]) begin
        phase_d[entry] = HP_DECIDE;
      end
    end

    // Release an entry and pass the line to the next one
    if (ev.release_valid) begin
      valid_d[ev.release_index] = 1'b0;
      phase_d[ev.release_index] = HP_IDLE;
      if (ev.handover) begin
        linked_d[ev.handover_index] = 1'b0;
        phase_d[ev.handover_index]  = HP_DECIDE;
      end
    end
  end

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q      <= '0;
      linked_q     <= '0;
      tail_q       <= '0;
      next_valid_q <= '0;
      dir_wait_q   <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        phase_q[entry] <= HP_IDLE;
      end
    end else begin
      valid_q <= valid_d;
      phase_q <= phase_d;
      linked_q <= linked_d;
      tail_q <= tail_d;
      next_valid_q <= next_valid_d;
      dir_wait_q <= dir_wait_d;

      // Claim a new line's entry
      if (ev.cam_take) begin
        valid_q[ev.cam_index]      <= 1'b1;
        phase_q[ev.cam_index]      <= HP_RES;
        linked_q[ev.cam_index]     <= 1'b0;
        tail_q[ev.cam_index]       <= 1'b0;
        next_valid_q[ev.cam_index] <= 1'b0;
        dir_wait_q[ev.cam_index]   <= 1'b1;
      end
    end
  end

  // Chain pointers
  always_ff @(posedge clk) begin
    if (ev.side_start) begin
      next_q[ev.side_host]  <= next_q[ev.side_snoop];
      host_q[ev.side_snoop] <= ev.side_host;
    end
    if (lnk_new && ev.lnk_insert) begin
      next_q[ev.lnk_index] <= copy_next_q;
    end
    if (relink_valid) begin
      next_q[ev.lnk_index] <= relink_move ? relink_next : relink_index;
    end
    if (relink_move) begin
      next_q[relink_next]  <= relink_index;
      next_q[relink_index] <= next_q[relink_next];
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ev.res_link_vec[entry]) begin
        next_q[entry] <= ev.res_index;
      end
    end
  end

  // An entry is freed only after the entry linked next behind it has had its
  // lookup answered, so that the line's way keeps a mark while it is busy
  logic [ENTRIES-1:0] dir_wait_now;
  logic [ENTRIES-1:0] next_wait_q;
  logic [ENTRIES-1:0] next_wait_d;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      dir_wait_now[entry]  = dir_wait_q[entry] && !(ev.rsp_mine && ev.rsp_index == index_t'(entry));
      next_wait_now[entry] = next_wait_q[entry] && !(ev.rsp_mine && ev.rsp_index == next_q[entry]);
    end
  end

  // Next wait of every entry
  always_comb begin
    next_wait_d = next_wait_now;
    if (ev.side_start) begin
      next_wait_d[ev.side_host] = next_wait_now[ev.side_snoop];
    end
    if (lnk_new && ev.lnk_insert) begin
      next_wait_d[ev.lnk_index] = copy_next_wait_q && !(ev.rsp_mine && ev.rsp_index == copy_next_q);
    end
    if (relink_valid) begin
      next_wait_d[ev.lnk_index] = relink_move ? dir_wait_now[relink_next] : dir_wait_now[relink_index];
    end
    if (relink_move) begin
      next_wait_d[relink_next]  = dir_wait_now[relink_index];
      next_wait_d[relink_index] = next_wait_now[relink_next];
    end
    next_wait_d = next_wait_d | ev.res_link_vec;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_wait_q <= '0;
    end else begin
      next_wait_q <= next_wait_d;
    end
  end

  // Chain state seen by the other stages
  assign ent.valid = valid_q;
  assign ent.phase = phase_q;
  assign ent.linked = linked_q;
  assign ent.tail = tail_q;
  assign ent.next_valid = next_valid_q;
  assign ent.next = next_q;
  assign ent.dir_wait = dir_wait_q;
  assign ent.host = host_q;

  // Next state for the request flops. It leaves out the entry a new line
  // claims, which is free until the claim and asks for nothing but the
  // reservation that the request flops set directly, so the fabric request
  // does not reach the picks' launched flags.
  assign ent.valid_next = valid_d;
  assign ent.phase_next = phase_d;
  assign ent.dir_wait_next = dir_wait_d;
  assign ent.next_valid_next = next_valid_d;
  assign ent.next_wait_next = next_wait_d;

endmodule
