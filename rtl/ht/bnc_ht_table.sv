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

  // A socket snoop at a victim line's head, or waiting behind that head,
  // goes directly behind the eviction entry, which then drops its own
  // socket write and hands the snoop its data
  logic                    relink_valid;
  logic                    relink_move;
  index_t                  relink_next;

  assign relink_valid = ev.res_valid && ev.res_victim && ev.res_head_found;
  assign relink_move  = relink_valid && ent.snoop_behind[ev.relink_index];
  assign relink_next  = next_q[ev.relink_index];

  // A new line's resolve finds at most one tail and one active entry
  // (one_tail_found_a, one_active_found_a), so both are read and written
  // through their match vectors, which keeps a search and its index encoder
  // off the path into the chain registers.
  index_t active_next;

  always_comb begin
    active_next = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ev.res_active_vec[entry]) begin
        active_next = active_next | next_q[entry];
      end
    end
  end

  // Next chain and phase of every entry
  always_comb begin
    valid_d = valid_q;
    phase_d = phase_q;
    linked_d = linked_q;
    tail_d = tail_q;
    next_valid_d = next_valid_q;
    dir_wait_d = dir_wait_q;

    // Claim a new line's entry
    if (ev.cam_take) begin
      valid_d[ev.cam_index]      = 1'b1;
      phase_d[ev.cam_index]      = HP_RES;
      linked_d[ev.cam_index]     = 1'b0;
      tail_d[ev.cam_index]       = 1'b0;
      next_valid_d[ev.cam_index] = 1'b0;
      dir_wait_d[ev.cam_index]   = 1'b1;
    end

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

    // Resolve a new line
    if (ev.res_insert) begin
      linked_d[ev.res_index]     = 1'b1;
      phase_d[ev.res_index]      = HP_LINK;
      next_valid_d[ev.res_index] = |(next_valid_q & ev.res_active_vec);
      tail_d[ev.res_index]       = |(tail_q & ev.res_active_vec);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ev.res_active_vec[entry]) begin
          next_valid_d[entry] = 1'b1;
          tail_d[entry]       = 1'b0;
        end
      end
    end else if (ev.res_valid && !ev.res_victim) begin
      tail_d[ev.res_index] = 1'b1;
      if (ev.res_tail_found) begin
        linked_d[ev.res_index] = 1'b1;
        phase_d[ev.res_index]  = HP_LINK;
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (ev.res_tail_vec[entry]) begin
            next_valid_d[entry] = 1'b1;
            tail_d[entry]       = 1'b0;
          end
        end
      end else begin
        phase_d[ev.res_index] = HP_DIR;
      end
    end

    // Resolve a victim ahead of any entry of its line
    if (ev.res_valid && ev.res_victim) begin
      phase_d[ev.res_index] = HP_DECIDE;
      tail_d[ev.res_index]  = !ev.res_chain;
      if (ev.res_head_found) begin
        next_valid_d[ev.res_index] = 1'b1;
        linked_d[ev.relink_index]  = 1'b1;
        phase_d[ev.relink_index]   = HP_LINK;
      end
      if (relink_move) begin
        next_valid_d[ev.relink_index] = next_valid_q[relink_next];
        tail_d[ev.relink_index]       = tail_q[relink_next];
        next_valid_d[relink_next]     = 1'b1;
        tail_d[relink_next]           = 1'b0;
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
    end
  end

  // Chain pointers
  always_ff @(posedge clk) begin
    if (ev.side_start) begin
      next_q[ev.side_host]  <= next_q[ev.side_snoop];
      host_q[ev.side_snoop] <= ev.side_host;
    end
    if (ev.res_insert) begin
      next_q[ev.res_index] <= active_next;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ev.res_active_vec[entry]) begin
          next_q[entry] <= ev.res_index;
        end
      end
    end else if (ev.res_valid && !ev.res_victim) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ev.res_tail_vec[entry]) begin
          next_q[entry] <= ev.res_index;
        end
      end
    end
    if (relink_valid) begin
      next_q[ev.res_index] <= relink_move ? relink_next : ev.relink_index;
    end
    if (relink_move) begin
      next_q[relink_next]     <= ev.relink_index;
      next_q[ev.relink_index] <= next_q[relink_next];
    end
  end

  // An entry is freed only after the entry linked next behind it has had its
  // lookup answered, so that the line's way keeps a mark while it is busy
  logic [ENTRIES-1:0] dir_wait_now;
  logic [ENTRIES-1:0] next_wait_now;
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
    if (ev.res_insert) begin
      next_wait_d[ev.res_index] = |(next_wait_now & ev.res_active_vec);
      next_wait_d = next_wait_d | ev.res_active_vec;
    end else if (ev.res_valid && !ev.res_victim && ev.res_tail_found) begin
      next_wait_d = next_wait_d | ev.res_tail_vec;
    end
    if (relink_valid) begin
      next_wait_d[ev.res_index] = relink_move ? dir_wait_now[relink_next] : dir_wait_now[ev.relink_index];
    end
    if (relink_move) begin
      next_wait_d[relink_next]     = dir_wait_now[ev.relink_index];
      next_wait_d[ev.relink_index] = next_wait_now[relink_next];
    end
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

  // Next state for the request flops
  assign ent.valid_next = valid_d;
  assign ent.phase_next = phase_d;
  assign ent.dir_wait_next = dir_wait_d;
  assign ent.next_valid_next = next_valid_d;
  assign ent.next_wait_next = next_wait_d;

endmodule
