// Export directory sharer update proof wrapper

module bnc_exd_sharers_formal
  import bnc_pkg::*;
(
    input exd_state_t                    state_in,
    input node_t                         add_node,
    input node_t                         requester,
    input logic                          requester_valid,
    input node_t                         home_node,
    input logic       [NODE_COUNT_W-1:0] node_count
);

  exd_state_t state_added;
  node_mask_t inv_targets;
  ack_cnt_t   inv_count;
  logic       requester_listed;

  bnc_exd_sharers u_sharers (
      .state_in        (state_in),
      .add_node        (add_node),
      .state_added     (state_added),
      .requester       (requester),
      .requester_valid (requester_valid),
      .home_node       (home_node),
      .node_count      (node_count),
      .inv_targets     (inv_targets),
      .inv_count       (inv_count),
      .requester_listed(requester_listed)
  );

`ifdef FORMAL
  function automatic node_t slot_of(input exd_state_t state, input int slot);
    return state.sharers[slot*NODE_W+:NODE_W];
  endfunction

  // Read the nodes that a state names, node by node
  function automatic node_mask_t named(input exd_state_t state);
    node_mask_t mask;
    mask = '0;
    for (int node = 0; node < MAX_NODES; node++) begin
      case (state.kind)
        EXD_GONE: mask[node] = slot_of(state, 0) == node_t'(node);
        EXD_FRESH_PTR: begin
          for (int slot = 0; slot < PTR_SLOTS; slot++) begin
            if (slot_of(state, slot) == node_t'(node)) mask[node] = 1'b1;
          end
        end
        EXD_FRESH_VEC: mask[node] = state.sharers[node/2];
        default: mask[node] = 1'b0;
      endcase
    end
    return mask;
  endfunction

  // Widen a node set to whole pairs
  function automatic node_mask_t pairs_of(input node_mask_t mask);
    node_mask_t wide;
    for (int node = 0; node < MAX_NODES; node++) begin
      wide[node] = mask[node] || mask[node^1];
    end
    return wide;
  endfunction

  // A pointer slot other than slot 0 either repeats slot 0 or names a node
  // that no other slot names
  function automatic logic pointers_distinct(input exd_state_t state);
    logic distinct;
    distinct = 1'b1;
    for (int first = 1; first < PTR_SLOTS; first++) begin
      for (int second = first + 1; second < PTR_SLOTS; second++) begin
        if (slot_of(state, first) == slot_of(state, second) &&
            slot_of(state, first) != slot_of(state, 0)) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  node_mask_t held_before;
  node_mask_t wanted;
  node_mask_t held_after;
  node_mask_t expected_targets;
  int         target_count;

  // Take pointer states in the form the directory writes them
  always_comb begin
    if (state_in.kind == EXD_FRESH_PTR) assume (pointers_distinct(state_in));
  end

  always_comb begin
    held_before = named(state_in);
    wanted = held_before;
    wanted[add_node] = 1'b1;
    held_after = named(state_added);
    expected_targets = '0;
    target_count = 0;
    for (int node = 0; node < MAX_NODES; node++) begin
      if (held_before[node] && node < int'(node_count) && node_t'(node) != home_node &&
          !(requester_valid && node_t'(node) == requester)) begin
        expected_targets[node] = 1'b1;
        target_count++;
      end
    end

    // Check an added sharer keeps every earlier one and names the new one
    assert (state_added.kind inside {EXD_FRESH_PTR, EXD_FRESH_VEC});
    assert ((wanted & ~held_after) == '0);
    if (state_added.kind == EXD_FRESH_PTR) begin
      assert (held_after == wanted);
      assert (pointers_distinct(state_added));
    end else begin
      assert (held_after == pairs_of(wanted));
    end

    // Check the pointers overflow only with four other sharers
    if (state_in.kind != EXD_FRESH_VEC && state_added.kind == EXD_FRESH_VEC) begin
      assert (state_in.kind == EXD_FRESH_PTR && $countones(held_before) == PTR_SLOTS && !held_before[add_node]);
    end

    // Check the Invs go to every named node but the requester and the home
    assert (inv_targets == expected_targets);
    assert (int'(inv_count) == target_count);
    assert (requester_listed == (requester_valid && state_in.kind == EXD_FRESH_PTR && held_before[requester]));
  end

  // Reach an overflow and an add into a free pointer
  always_comb begin
    cover (state_in.kind == EXD_FRESH_PTR && state_added.kind == EXD_FRESH_VEC);
    cover (state_in.kind == EXD_FRESH_PTR && state_added.kind == EXD_FRESH_PTR && held_after != held_before);
  end
`endif

endmodule
