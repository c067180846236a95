// Export directory sharer field testbench

module tb_exd_sharers;
  import bnc_pkg::*;
  import bnc_common_tb_pkg::*;

  // Model view of a sharer field: the exact set or the pair vector
  typedef struct {
    exd_kind_e kind;
    node_mask_t nodes;
    logic [PAIR_VEC_W-1:0] pairs;
  } view_t;

  exd_state_t                    state_in;
  node_t                         add_node;
  exd_state_t                    state_added;
  node_t                         requester;
  logic                          requester_valid;
  node_t                         home_node;
  logic       [NODE_COUNT_W-1:0] node_count;
  node_mask_t                    inv_targets;
  ack_cnt_t                      inv_count;
  logic                          requester_listed;

  bnc_exd_sharers dut (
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

  bnc_random rng;
  longint    adds_checked;
  longint    invs_checked;
  longint    overflows;

  // Only the sharer field of the state is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic node_t pointer_at(input exd_state_t state, input int slot);
    return state.sharers[slot*NODE_W+:NODE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode an encoded field into the model view
  function automatic view_t decode(input exd_state_t state);
    view_t view;
    view.kind  = state.kind;
    view.nodes = '0;
    view.pairs = '0;
    case (state.kind)
      EXD_GONE: view.nodes[pointer_at(state, 0)] = 1'b1;
      EXD_FRESH_PTR:
      for (int slot = 0; slot < PTR_SLOTS; slot++) view.nodes[pointer_at(state, slot)] = 1'b1;
      EXD_FRESH_VEC: view.pairs = state.sharers[PAIR_VEC_W-1:0];
      default: begin
      end
    endcase
    return view;
  endfunction

  // The slot shuffle draws small numbers
  /* verilator lint_off UNUSEDSIGNAL */
  // Build an encoded field from a set of at most four nodes, placing the
  // sharers in random slots and filling the rest with pointer 0
  function automatic exd_state_t encode_pointers(input node_t nodes[$]);
    exd_state_t state;
    int         order [PTR_SLOTS];
    state.kind = EXD_FRESH_PTR;
    for (int slot = 0; slot < PTR_SLOTS; slot++) order[slot] = slot;
    for (int slot = PTR_SLOTS - 1; slot > 1; slot--) begin
      int unsigned pick;
      int keep;
      pick        = 1 + rng.below(slot);
      keep        = order[slot];
      order[slot] = order[pick];
      order[pick] = keep;
    end
    for (int slot = 0; slot < PTR_SLOTS; slot++) state.sharers[slot*NODE_W+:NODE_W] = nodes[0];
    for (int index = 1; index < nodes.size(); index++)
    state.sharers[order[index]*NODE_W+:NODE_W] = nodes[index];
    return state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PAIR_VEC_W-1:0] pairs_of(input node_mask_t nodes);
    logic [PAIR_VEC_W-1:0] pairs;
    for (int pair = 0; pair < PAIR_VEC_W; pair++) pairs[pair] = nodes[2*pair] | nodes[2*pair+1];
    return pairs;
  endfunction

  // Add one sharer in the model
  function automatic view_t model_add(input view_t view, input node_t node);
    view_t next;
    next = view;
    case (view.kind)
      EXD_INVALID: begin
        next.kind = EXD_FRESH_PTR;
        next.nodes = '0;
        next.nodes[node] = 1'b1;
      end
      EXD_GONE, EXD_FRESH_PTR: begin
        next.kind = EXD_FRESH_PTR;
        next.nodes[node] = 1'b1;
        if ($countones(next.nodes) > PTR_SLOTS) begin
          next.kind  = EXD_FRESH_VEC;
          next.pairs = pairs_of(next.nodes);
          next.nodes = '0;
        end
      end
      default: next.pairs[node/2] = 1'b1;
    endcase
    return next;
  endfunction

  task automatic check_add(input exd_state_t state, input node_t node, output exd_state_t result);
    view_t expected;
    view_t seen;
    state_in = state;
    add_node = node;
    #1;
    expected = model_add(decode(state), node);
    seen     = decode(state_added);
    if (seen.kind != expected.kind || seen.nodes != expected.nodes || seen.pairs != expected.pairs) begin
      fail($sformatf("add %0d to %h gave %h", node, state, state_added));
    end
    if (state_added.kind == EXD_FRESH_VEC && state_added.sharers[SHARER_W-1:PAIR_VEC_W] != '0) begin
      fail($sformatf("vector %h has bits above the pairs", state_added));
    end

    // Sharers already listed keep their slots
    if (state.kind == EXD_FRESH_PTR && state_added.kind == EXD_FRESH_PTR) begin
      for (int slot = 0; slot < PTR_SLOTS; slot++) begin
        if ((slot == 0 || pointer_at(
                state, slot
            ) != pointer_at(
                state, 0
            )) && pointer_at(
                state_added, slot
            ) != pointer_at(
                state, slot
            )) begin
          fail($sformatf("add %0d to %h moved slot %0d", node, state, slot));
        end
      end
    end
    if (state.kind == EXD_FRESH_PTR && state_added.kind == EXD_FRESH_VEC) overflows++;
    adds_checked++;
    result = state_added;
  endtask

  // Build a field from four pointers, slot 0 first
  function automatic exd_state_t pointers(input exd_kind_e kind, input node_t slot0, input node_t slot1,
                                          input node_t slot2, input node_t slot3);
    exd_state_t state;
    state.kind    = kind;
    state.sharers = {slot3, slot2, slot1, slot0};
    return state;
  endfunction

  function automatic exd_state_t vector(input logic [PAIR_VEC_W-1:0] pairs);
    exd_state_t state;
    state.kind    = EXD_FRESH_VEC;
    state.sharers = SHARER_W'(pairs);
    return state;
  endfunction

  // Compare the requester rule with a value worked out by hand
  task automatic expect_listed(input exd_state_t state, input node_t req, input bit req_valid,
                               input bit expected, input string what);
    state_in        = state;
    node_count      = NODE_COUNT_W'(MAX_NODES);
    home_node       = '0;
    requester       = req;
    requester_valid = req_valid;
    #1;
    if (requester_listed !== expected) begin
      fail($sformatf("%s: requester %0d of %h listed %b, expected %b", what, req, state,
                     requester_listed, expected));
    end
  endtask

  // Compare the Inv targets and their count with a set worked out by hand
  task automatic expect_targets(input exd_state_t state, input logic [NODE_COUNT_W-1:0] count,
                                input node_t home, input node_t req, input bit req_valid,
                                input node_mask_t expected, input string what);
    state_in        = state;
    node_count      = count;
    home_node       = home;
    requester       = req;
    requester_valid = req_valid;
    #1;
    if (inv_targets !== expected || int'(inv_count) != $countones(expected)) begin
      fail($sformatf("%s: targets %h count %0d, expected %h count %0d", what, inv_targets,
                     inv_count, expected, $countones(expected)));
    end
  endtask

  // Compare the field after an add with a sharer set worked out by hand
  task automatic expect_added(input exd_state_t state, input node_t node, input exd_kind_e kind,
                              input node_mask_t nodes, input logic [PAIR_VEC_W-1:0] pairs,
                              input string what);
    view_t seen;
    state_in = state;
    add_node = node;
    #1;
    seen = decode(state_added);
    if (seen.kind != kind || seen.nodes != nodes || seen.pairs != pairs) begin
      fail($sformatf("%s: add %0d to %h gave %h", what, node, state, state_added));
    end
  endtask

  // Run one add sequence from a starting field
  task automatic run_sequence(input exd_state_t start, input node_t nodes[$]);
    exd_state_t state;
    state = start;
    foreach (nodes[index]) check_add(state, nodes[index], state);
  endtask

  task automatic check_inv(input exd_state_t state, input int count, input node_t home,
                           input node_t req, input bit req_valid);
    view_t      view;
    node_mask_t expected;
    int         expected_count;
    bit         expected_listed;
    state_in        = state;
    node_count      = NODE_COUNT_W'(count);
    home_node       = home;
    requester       = req;
    requester_valid = req_valid;
    #1;
    view     = decode(state);
    expected = view.nodes;
    for (int pair = 0; pair < PAIR_VEC_W; pair++) begin
      if (view.pairs[pair]) begin
        expected[2*pair]   = 1'b1;
        expected[2*pair+1] = 1'b1;
      end
    end
    for (int node = 0; node < MAX_NODES; node++) begin
      if (node >= count || node == int'(home) || (req_valid && node == int'(req)))
        expected[node] = 1'b0;
    end
    expected_count  = $countones(expected);
    expected_listed = req_valid && state.kind == EXD_FRESH_PTR && view.nodes[req];
    if (inv_targets != expected || int'(inv_count) != expected_count || requester_listed != expected_listed) begin
      fail($sformatf(
           "targets of %h count %0d home %0d requester %0d/%0b: %h %0d %0b, expected %h %0d %0b",
           state,
           count,
           home,
           req,
           req_valid,
           inv_targets,
           inv_count,
           requester_listed,
           expected,
           expected_count,
           expected_listed
           ));
    end
    invs_checked++;
  endtask

  function automatic exd_state_t random_field(input int kind);
    exd_state_t state;
    node_t      nodes [$];
    node_mask_t used;
    int         size;
    state = '0;
    case (kind)
      0: state = '0;
      1: begin
        state.kind    = EXD_GONE;
        state.sharers = {PTR_SLOTS{node_t'(rng.below(MAX_NODES))}};
      end
      2: begin
        used = '0;
        size = 1 + rng.below(PTR_SLOTS);
        while (nodes.size() < size) begin
          node_t node;
          node = node_t'(rng.below(MAX_NODES));
          if (!used[node]) begin
            used[node] = 1'b1;
            nodes.push_back(node);
          end
        end
        state = encode_pointers(nodes);
      end
      default: begin
        state.kind    = EXD_FRESH_VEC;
        state.sharers = SHARER_W'(PAIR_VEC_W'(rng.next()));
      end
    endcase
    return state;
  endfunction

  initial begin
    node_t sequence_nodes[$];
    rng             = new(64'($urandom()) + 1);
    adds_checked    = 0;
    invs_checked    = 0;
    overflows       = 0;
    requester_valid = 1'b0;
    requester       = '0;
    home_node       = '0;
    node_count      = 6'd32;

    // Name the requester by an exact pointer in each slot
    $display("requester rule on hand-made fields");
    expect_listed(pointers(EXD_FRESH_PTR, 9, 9, 9, 9), 9, 1'b1, 1'b1, "lone sharer");
    expect_listed(pointers(EXD_FRESH_PTR, 3, 9, 17, 28), 3, 1'b1, 1'b1, "slot 0");
    expect_listed(pointers(EXD_FRESH_PTR, 3, 9, 17, 28), 9, 1'b1, 1'b1, "slot 1");
    expect_listed(pointers(EXD_FRESH_PTR, 3, 9, 17, 28), 17, 1'b1, 1'b1, "slot 2");
    expect_listed(pointers(EXD_FRESH_PTR, 3, 9, 17, 28), 28, 1'b1, 1'b1, "slot 3");
    expect_listed(pointers(EXD_FRESH_PTR, 3, 3, 9, 3), 9, 1'b1, 1'b1, "slot 2 between unused slots");

    // Leave the requester out, in a pair, as the owner or not given
    expect_listed(pointers(EXD_FRESH_PTR, 3, 9, 17, 28), 10, 1'b1, 1'b0, "four other sharers");
    expect_listed(pointers(EXD_FRESH_PTR, 3, 9, 3, 3), 17, 1'b1, 1'b0, "two other sharers");
    expect_listed(pointers(EXD_FRESH_PTR, 9, 9, 9, 9), 8, 1'b1, 1'b0, "pair mate of the lone sharer");
    expect_listed(vector(16'h0010), 9, 1'b1, 1'b0, "marked pair");
    expect_listed(pointers(EXD_GONE, 9, 9, 9, 9), 9, 1'b1, 1'b0, "owner");
    expect_listed(pointers(EXD_FRESH_PTR, 9, 9, 9, 9), 9, 1'b0, 1'b0, "no requester");
    expect_listed('0, 9, 1'b1, 1'b0, "invalid entry");

    // Drop the requester, the home and absent nodes from the targets
    $display("invalidation targets of hand-made fields");
    expect_targets(pointers(EXD_FRESH_PTR, 2, 9, 20, 5), 8, 0, 5, 1'b1, 32'h0000_0004,
                   "pointers past the node count");
    expect_targets(pointers(EXD_FRESH_PTR, 2, 9, 20, 5), 32, 9, 0, 1'b0, 32'h0010_0024,
                   "pointers with the home listed");
    expect_targets(vector(16'h8009), 7, 1, 0, 1'b0, 32'h0000_0041, "pairs past the node count");
    expect_targets(vector(16'h8009), 32, 30, 7, 1'b1, 32'h8000_0043, "pairs with the requester");
    expect_targets(pointers(EXD_GONE, 12, 12, 12, 12), 32, 0, 0, 1'b0, 32'h0000_1000, "owner");
    expect_targets(pointers(EXD_GONE, 12, 12, 12, 12), 8, 0, 0, 1'b0, 32'h0000_0000,
                   "owner past the node count");
    expect_targets('0, 32, 4, 7, 1'b1, 32'h0000_0000, "invalid entry");

    // Add a listed sharer, a new one and a fifth one
    $display("sharer adds on hand-made fields");
    expect_added(pointers(EXD_FRESH_PTR, 3, 9, 3, 3), 9, EXD_FRESH_PTR, 32'h0000_0208, '0,
                 "listed sharer");
    if (state_added != state_in) fail($sformatf("adding listed sharer 9 changed %h", state_in));
    expect_added(pointers(EXD_FRESH_PTR, 3, 9, 3, 3), 17, EXD_FRESH_PTR, 32'h0002_0208, '0,
                 "new sharer");
    expect_added(pointers(EXD_FRESH_PTR, 3, 9, 17, 28), 5, EXD_FRESH_VEC, '0, 16'h4116,
                 "fifth sharer");
    expect_added(vector(16'h8009), 9, EXD_FRESH_VEC, '0, 16'h8019, "sharer in the vector");

    // Every add sequence of five over eight nodes, from an empty field
    $display("every add sequence of length 5 over nodes 0..7");
    for (int code = 0; code < 8 ** 5; code++) begin
      sequence_nodes.delete();
      for (int step = 0; step < 5; step++)
      sequence_nodes.push_back(node_t'((code >> (3 * step)) % 8));
      run_sequence('0, sequence_nodes);
    end

    // Every sequence of four after a GONE owner, with the nodes spread out
    $display("every add sequence of length 4 after each GONE owner");
    for (int owner = 0; owner < 8; owner++) begin
      for (int code = 0; code < 8 ** 4; code++) begin
        exd_state_t gone;
        gone.kind    = EXD_GONE;
        gone.sharers = {PTR_SLOTS{node_t'(owner * 4 + 3)}};
        sequence_nodes.delete();
        for (int step = 0; step < 4; step++)
        sequence_nodes.push_back(node_t'(((code >> (3 * step)) % 8) * 4 + 3));
        run_sequence(gone, sequence_nodes);
      end
    end

    // Random sequences over all 32 nodes, from pointers into the vector
    $display("random add sequences over 32 nodes");
    for (int trial = 0; trial < 20000; trial++) begin
      sequence_nodes.delete();
      for (int step = 0; step < 1 + rng.below(12); step++)
      sequence_nodes.push_back(node_t'(rng.below(MAX_NODES)));
      run_sequence((trial % 2 == 0) ? '0 : random_field(1), sequence_nodes);
    end
    $display("%0d adds checked, %0d overflows to the vector", adds_checked, overflows);
    if (overflows == 0) fail("no overflow reached");

    // Invalidation targets for every node count, home and requester
    $display("invalidation targets for node counts 4..32, every home and requester");
    for (int count = 4; count <= int'(MAX_NODES); count++) begin
      for (int home = 0; home < int'(MAX_NODES); home++) begin
        for (int req = 0; req <= int'(MAX_NODES); req++) begin
          for (int kind = 0; kind < 4; kind++) begin
            check_inv(random_field(kind), count, node_t'(home), node_t'(req % MAX_NODES),
                      req < int'(MAX_NODES));
          end
        end
      end
    end

    // Vectors with every pair marked reach the largest counts
    for (int count = 4; count <= int'(MAX_NODES); count++) begin
      exd_state_t full_vector;
      full_vector.kind    = EXD_FRESH_VEC;
      full_vector.sharers = SHARER_W'({PAIR_VEC_W{1'b1}});
      for (int home = 0; home < int'(MAX_NODES); home++) begin
        for (int req = 0; req <= int'(MAX_NODES); req++) begin
          check_inv(full_vector, count, node_t'(home), node_t'(req % MAX_NODES),
                    req < int'(MAX_NODES));
        end
      end
    end
    $display("%0d invalidation cases checked", invs_checked);
    pass();
    $finish;
  end

endmodule
