// Export directory sharer field

module bnc_exd_sharers
  import bnc_pkg::*;
(
    // Add one sharer
    input  exd_state_t state_in,
    input  node_t      add_node,
    output exd_state_t state_added,

    // Invalidation targets
    input  node_t                         requester,
    input  logic                          requester_valid,
    input  node_t                         home_node,
    input  logic       [NODE_COUNT_W-1:0] node_count,
    output node_mask_t                    inv_targets,
    output ack_cnt_t                      inv_count,
    output logic                          requester_listed
);

  node_t [ PTR_SLOTS-1:0] pointer;
  logic  [ PTR_SLOTS-1:0] slot_used;
  logic  [ PTR_SLOTS-1:0] slot_names_add;
  logic  [ PTR_SLOTS-1:0] slot_names_requester;
  logic                   slot_free;
  logic  [ PTR_SLOTS-1:0] first_free;
  logic  [PAIR_VEC_W-1:0] pair_vector;
  logic  [PAIR_VEC_W-1:0] overflow_vector;
  logic  [PAIR_VEC_W-1:0] added_vector;

  always_comb begin
    for (int unsigned slot = 0; slot < PTR_SLOTS; slot++) begin
      pointer[slot] = state_in.sharers[NODE_W*slot+:NODE_W];
    end
  end
  assign pair_vector = state_in.sharers[PAIR_VEC_W-1:0];

  // Slot 0 always holds a sharer, and a slot that repeats it is unused
  always_comb begin
    for (int slot = 0; slot < PTR_SLOTS; slot++) begin
      slot_used[slot]            = (slot == 0) || (pointer[slot] != pointer[0]);
      slot_names_add[slot]       = slot_used[slot] && pointer[slot] == add_node;
      slot_names_requester[slot] = slot_used[slot] && pointer[slot] == requester;
    end
    slot_free  = !(&slot_used);
    first_free = ~slot_used & (slot_used + 1'b1);
  end

  // Spread the four pointers and the new sharer over node pairs
  always_comb begin
    overflow_vector = '0;
    for (int slot = 0; slot < PTR_SLOTS; slot++) begin
      overflow_vector[pointer[slot][NODE_W-1:1]] = 1'b1;
    end
    overflow_vector[add_node[NODE_W-1:1]] = 1'b1;
  end

  // Mark the new sharer's pair
  always_comb begin
    added_vector = pair_vector;
    added_vector[add_node[NODE_W-1:1]] = 1'b1;
  end

  // Add the sharer
  always_comb begin
    state_added = state_in;
    case (state_in.kind)
      EXD_INVALID: begin
        state_added.kind    = EXD_FRESH_PTR;
        state_added.sharers = {PTR_SLOTS{add_node}};
      end
      EXD_GONE: begin
        state_added.kind    = EXD_FRESH_PTR;
        state_added.sharers = {PTR_SLOTS{pointer[0]}};
        state_added.sharers[NODE_W+:NODE_W] = add_node;
      end
      EXD_FRESH_PTR: begin
        if (|slot_names_add) begin
          state_added = state_in;
        end else if (slot_free) begin
          for (int unsigned slot = 1; slot < PTR_SLOTS; slot++) begin
            if (first_free[slot]) begin
              state_added.sharers[slot*NODE_W+:NODE_W] = add_node;
            end
          end
        end else begin
          state_added.kind    = EXD_FRESH_VEC;
          state_added.sharers = SHARER_W'(overflow_vector);
        end
      end
      default: begin
        state_added.sharers = SHARER_W'(added_vector);
      end
    endcase
  end

  // Collect the nodes that hold a copy
  node_mask_t holders;
  node_mask_t excluded;
  node_mask_t present;

  always_comb begin
    holders = '0;
    case (state_in.kind)
      EXD_GONE: begin
        holders[pointer[0]] = 1'b1;
      end
      EXD_FRESH_PTR: begin
        for (int slot = 0; slot < PTR_SLOTS; slot++) begin
          holders[pointer[slot]] = 1'b1;
        end
      end
      EXD_FRESH_VEC: begin
        for (int pair = 0; pair < PAIR_VEC_W; pair++) begin
          holders[2*pair]   = pair_vector[pair];
          holders[2*pair+1] = pair_vector[pair];
        end
      end
      default: begin
      end
    endcase
  end

  // Skip the requester, the home and the nodes past the configured count
  always_comb begin
    for (int node = 0; node < MAX_NODES; node++) begin
      present[node] = NODE_COUNT_W'(unsigned'(node)) < node_count;
    end
    excluded = '0;
    excluded[home_node] = 1'b1;
    if (requester_valid) begin
      excluded[requester] = 1'b1;
    end
  end

  assign inv_targets = holders & present & ~excluded;

  // Count the Invs, which is the ack count
  always_comb begin
    inv_count = '0;
    for (int node = 0; node < MAX_NODES; node++) begin
      inv_count = inv_count + ACK_CNT_W'(inv_targets[node]);
    end
  end

  // Only an exact pointer can name the requester
  assign requester_listed = requester_valid && state_in.kind == EXD_FRESH_PTR && |slot_names_requester;

endmodule
