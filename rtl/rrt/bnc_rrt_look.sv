// Tracker early lookups

module bnc_rrt_look
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned IDX_W = 8
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           bnc_rrt_look_if.tracker                  look,
    // Directory port
    input  logic                                    port_free,
    input  logic                                    token_free,
    output logic                                    issue,
    output line_addr_t                              issue_line,
    output logic                   [    LOOK_W-1:0] issue_slot,
    // Registered directory result of a lookup
    input  logic                                    rr_valid,
    input  logic                   [    LOOK_W-1:0] rr_slot,
    input  logic                                    rr_hit,
    input  logic                                    rr_unknown,
    input  logic                                    rr_marked,
    input  logic                                    rr_empty,
    input  logic                                    rr_full,
    // Line changed by a later directory operation of the tracker
    input  logic                                    stale_valid,
    input  line_addr_t                              stale_line,
    // Resolve stage
    input  logic                                    res_req,
    input  line_addr_t                              res_line,
    input  sl_tag_t                                 res_tag,
    input  logic                                    res_open,
    input  logic                   [     IDX_W-1:0] res_idx,
    output logic                                    find_valid,
    output logic                                    find_done,
    output logic                                    find_ok,
    output logic                                    find_hit,
    output logic                                    find_installed,
    // Entry waiting on each lookup
    output logic                   [LOOK_SLOTS-1:0] bound_q,
    output logic                   [     IDX_W-1:0] entry_q       [LOOK_SLOTS],
    // Way of a refused request given back
    output logic                                    clean_valid,
    output dir_op_e                                 clean_op,
    output line_addr_t                              clean_line,
    input  logic                                    clean_take
);

  logic       [LOOK_SLOTS-1:0] valid_q;
  logic       [LOOK_SLOTS-1:0] pending_q;
  logic       [LOOK_SLOTS-1:0] stale_q;
  logic       [LOOK_SLOTS-1:0] orphan_q;
  logic       [LOOK_SLOTS-1:0] dropped_q;
  logic       [LOOK_SLOTS-1:0] dup_q;
  logic       [LOOK_SLOTS-1:0] ok_q;
  logic       [LOOK_SLOTS-1:0] hit_q;
  logic       [LOOK_SLOTS-1:0] installed_q;
  line_addr_t                  line_q        [LOOK_SLOTS];
  sl_tag_t                     tag_q         [LOOK_SLOTS];

  // Results of this cycle's response folded in
  logic       [LOOK_SLOTS-1:0] rr_here;
  logic       [LOOK_SLOTS-1:0] done_now;
  logic       [LOOK_SLOTS-1:0] ok_now;
  logic       [LOOK_SLOTS-1:0] hit_now;
  logic       [LOOK_SLOTS-1:0] installed_now;

  always_comb begin
    for (int s = 0; s < LOOK_SLOTS; s++) begin
      rr_here[s] = rr_valid && (rr_slot == LOOK_W'(s));
      done_now[s] = !pending_q[s] || rr_here[s];
      ok_now[s] = rr_here[s] ? !rr_full : ok_q[s];
      hit_now[s] = rr_here[s] ? (rr_hit && !rr_unknown && !rr_marked && !rr_empty) : hit_q[s];
      installed_now[s] = rr_here[s] ? (!rr_hit && !rr_full) : installed_q[s];
    end
  end

  // Take every lookup into a free slot. The compare with the slots' lines is
  // too slow to gate the directory request from the port, so a lookup whose
  // line already has a slot is issued as well and marked as a duplicate,
  // which no request binds.
  line_addr_t                  look_line;
  logic       [LOOK_SLOTS-1:0] slot_free;
  logic                        free_found;
  // The pick uses the index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [LOOK_SLOTS-1:0] free_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    LOOK_W-1:0] free_index;
  logic                        look_dup;

  assign look_line = line_of(look.look_addr);

  always_comb begin
    look_dup = 1'b0;
    for (int s = 0; s < LOOK_SLOTS; s++) begin
      slot_free[s] = !valid_q[s];
      if (valid_q[s] && (line_q[s] == look_line)) begin
        look_dup = 1'b1;
      end
    end
  end

  bnc_ffs #(
      .N(LOOK_SLOTS)
  ) u_free_pick (
      .request(slot_free),
      .found  (free_found),
      .onehot (free_onehot),
      .index  (free_index)
  );

  assign issue = rst_n && look.look_valid && port_free && token_free && free_found;
  assign issue_line = look_line;
  assign issue_slot = free_index;

  // Find the lookup of a resolving request's line
  logic [LOOK_SLOTS-1:0] find_vec;
  logic [    LOOK_W-1:0] find_slot;
  logic [LOOK_SLOTS-1:0] tag_vec;
  logic [LOOK_SLOTS-1:0] bind_vec;

  always_comb begin
    find_slot = '0;
    for (int s = 0; s < LOOK_SLOTS; s++) begin
      find_vec[s] = res_req && valid_q[s] && !bound_q[s] && !dropped_q[s] && !stale_q[s] &&
          !dup_q[s] && (line_q[s] == res_line);
      tag_vec[s] = res_req && valid_q[s] && !bound_q[s] && (tag_q[s] == res_tag);
      if (find_vec[s]) begin
        find_slot = find_slot | LOOK_W'(s);
      end
    end
    find_valid     = |find_vec;
    find_done      = done_now[find_slot];
    find_ok        = ok_now[find_slot];
    find_hit       = hit_now[find_slot];
    find_installed = installed_now[find_slot];
    bind_vec       = res_open ? find_vec : '0;
  end

  // Give back the way of a refused request once its lookup is done. A
  // duplicate gives back only a way it installed itself, because any mark it
  // found belongs to the slot ahead of it, which gives that back.
  logic [LOOK_SLOTS-1:0] want_clean;
  logic                  clean_found;
  logic [LOOK_SLOTS-1:0] clean_onehot;
  logic [    LOOK_W-1:0] clean_slot;
  logic [LOOK_SLOTS-1:0] keeps_nothing;

  always_comb begin
    for (int s = 0; s < LOOK_SLOTS; s++) begin
      want_clean[s] = valid_q[s] && dropped_q[s] && !pending_q[s] && ok_q[s] &&
          (!dup_q[s] || installed_q[s]);
      keeps_nothing[s] = !ok_now[s] || (dup_q[s] && !installed_now[s]);
    end
  end

  bnc_ffs #(
      .N(LOOK_SLOTS)
  ) u_clean_pick (
      .request(want_clean),
      .found  (clean_found),
      .onehot (clean_onehot),
      .index  (clean_slot)
  );

  assign clean_valid = clean_found;
  assign clean_op    = installed_q[clean_slot] ? DIR_CLEAR : DIR_UNMARK;
  assign clean_line  = line_q[clean_slot];

  // Drop by tag
  logic [LOOK_SLOTS-1:0] drop_vec;

  always_comb begin
    for (int s = 0; s < LOOK_SLOTS; s++) begin
      drop_vec[s] = look.drop_valid && valid_q[s] && !bound_q[s] && (tag_q[s] == look.drop_tag);
    end
  end

  // Update the slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      pending_q   <= '0;
      stale_q     <= '0;
      orphan_q    <= '0;
      dropped_q   <= '0;
      dup_q       <= '0;
      bound_q     <= '0;
      ok_q        <= '0;
      hit_q       <= '0;
      installed_q <= '0;
    end else begin
      for (int s = 0; s < LOOK_SLOTS; s++) begin
        if (issue && (free_index == LOOK_W'(s))) begin
          valid_q[s]     <= 1'b1;
          pending_q[s]   <= 1'b1;
          stale_q[s]     <= 1'b0;
          orphan_q[s]    <= 1'b0;
          dropped_q[s]   <= 1'b0;
          dup_q[s]       <= look_dup;
          bound_q[s]     <= 1'b0;
          ok_q[s]        <= 1'b0;
          hit_q[s]       <= 1'b0;
          installed_q[s] <= 1'b0;
        end else if (valid_q[s]) begin
          if (rr_here[s]) begin
            pending_q[s]   <= 1'b0;
            ok_q[s]        <= ok_now[s];
            hit_q[s]       <= hit_now[s];
            installed_q[s] <= installed_now[s];
          end
          if (stale_valid && (stale_line == line_q[s])) begin
            stale_q[s] <= 1'b1;
          end
          if (drop_vec[s]) begin
            dropped_q[s] <= 1'b1;
          end
          if (tag_vec[s] && !bind_vec[s]) begin
            orphan_q[s] <= 1'b1;
          end
          if (bind_vec[s]) begin
            bound_q[s] <= 1'b1;
          end

          // Free a slot once its result has gone where it belongs
          if ((bind_vec[s] || bound_q[s] || orphan_q[s] || (tag_vec[s] && !bind_vec[s])) &&
              done_now[s]) begin
            valid_q[s] <= 1'b0;
            bound_q[s] <= 1'b0;
          end
          if ((dropped_q[s] || drop_vec[s]) && done_now[s] && keeps_nothing[s]) begin
            valid_q[s] <= 1'b0;
          end
          if (clean_take && clean_onehot[s]) begin
            valid_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < LOOK_SLOTS; s++) begin
      if (issue && (free_index == LOOK_W'(s))) begin
        line_q[s] <= look_line;
        tag_q[s]  <= look.look_tag;
      end
      if (bind_vec[s]) begin
        entry_q[s] <= res_idx;
      end
    end
  end

endmodule
