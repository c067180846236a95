// Line buffer reservation and allocation

module bnc_lbp_alloc
  import bnc_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned CLIENTS = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [CLIENTS-1:0] reserve_valid,
    input lb_class_e [CLIENTS-1:0] reserve_class,
    output logic [CLIENTS-1:0] reserve_grant,

    input  logic   [CLIENTS-1:0] alloc_valid,
    output logic   [CLIENTS-1:0] alloc_grant,
    output lb_id_t [CLIENTS-1:0] alloc_id,

    input logic [CLIENTS-1:0] free_valid,
    input lb_class_e [CLIENTS-1:0] free_class,
    input lb_id_t [CLIENTS-1:0] free_id,

    input logic [CLIENTS-1:0] cancel_valid,
    input lb_class_e [CLIENTS-1:0] cancel_class
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned ID_W = $clog2(ENTRIES);
  localparam int unsigned CLIENT_W = $clog2(CLIENTS);
  localparam int unsigned STASH_DEPTH = 2;
  localparam int unsigned RELEASE_W = $clog2(2 * CLIENTS + 1);

  // Class minimums. The RRT, HT and both UcWr classes also carry the buffers
  // that the link agent and the packet layer hold ready for unasked write data.
  localparam int unsigned BASE_MIN = ENTRIES / 8;
  localparam int unsigned MIN_RRT = BASE_MIN + LB_SLA_STOCK;
  localparam int unsigned MIN_HT = BASE_MIN + LB_FPL_STOCK;

  // Every UcWr in the uncached queue keeps its socket REQ credit and holds
  // its buffer, so the queued writes and the stock that covers the socket's
  // unused credits never need more than one buffer per REQ credit. The ISE
  // gives up the buffers the UC class gains over its stock, which leaves the
  // shared part as it was.
  localparam int unsigned MIN_UC = SL_RX_REQ_CREDITS;
  localparam int unsigned MIN_ISE = BASE_MIN - (MIN_UC - LB_SLA_STOCK);

  // The packet layer's UcWr stock backs the node's fabric REQ credits. Sent
  // UcWr hold their buffers while they wait for another node's REQ credit,
  // so that stock shares its class only with the target's received writes,
  // which drain to the socket alone.
  localparam int unsigned MIN_UC_TGT = LB_FPL_STOCK;

  // The UC read minimum covers every read the uncached source may have open
  // and the target's one open read. A queued UcWr holds a buffer that its
  // stock replaced from the shared part, so a UcRd drawn from the shared part
  // could wait forever on the writes queued behind it.
  localparam int unsigned MIN_UC_RD = UCM_SOURCE_READS + 1;

  // Buffers parked in client stashes or held by the packet layer's ports are
  // never counted as reservable, so a reservation holder always finds a
  // buffer in the free map or its stash.
  localparam int unsigned HELD = CLIENTS * STASH_DEPTH + FAB_PORTS * lb_fpl_spares(ENTRIES);
  localparam int unsigned MINIMUMS = MIN_RRT + MIN_HT + MIN_ISE + MIN_UC + MIN_UC_RD + MIN_UC_TGT;
  localparam int unsigned SHARED = ENTRIES - MINIMUMS - HELD;

  typedef logic [COUNT_W-1:0] count_t;

  localparam count_t [LB_CLASSES-1:0] CLASS_MIN = {
    count_t'(MIN_UC_TGT),
    count_t'(MIN_UC_RD),
    count_t'(MIN_UC),
    count_t'(MIN_ISE),
    count_t'(MIN_HT),
    count_t'(MIN_RRT)
  };

  if (MINIMUMS + HELD >= ENTRIES) begin : g_size_check
    $error("bnc_lbp_alloc: pool too small for its class minimums");
  end

  // Reservations held per class, allocated buffers included
  count_t [LB_CLASSES-1:0] usage;
  logic   [LB_CLASSES-1:0] under_min;

  always_comb begin
    for (int c = 0; c < LB_CLASSES; c++) begin
      under_min[c] = usage[c] < CLASS_MIN[c];
    end
  end

  // Shared use is summed from the registered usage, so it trails by one
  // cycle. The shared grant of that cycle is added back, and at most one
  // shared grant is made per cycle, so the sum never overshoots.
  count_t shared_used;
  count_t shared_used_next;
  logic   shared_granted;

  always_comb begin
    shared_used_next = '0;
    for (int c = 0; c < LB_CLASSES; c++) begin
      if (!under_min[c]) begin
        shared_used_next = shared_used_next + (usage[c] - CLASS_MIN[c]);
      end
    end
  end

  logic shared_room;

  assign shared_room = (shared_used + count_t'(shared_granted)) < count_t'(SHARED);

  // Order the clients by their last grant. The client granted longest ago
  // leads, so a waiting client is passed at most once by every other client.
  // The class state, the order and the requests all come from flops, so
  // the decision is only a few gates deep.
  logic [CLIENTS-1:0][CLIENTS-1:0] ahead_q;
  logic [CLIENTS-1:0] client_under_min;
  logic [CLIENTS-1:0] want_min;
  logic [CLIENTS-1:0] want_shared;
  logic [CLIENTS-1:0][CLIENTS-1:0] same_class;
  logic [CLIENTS-1:0] reserve_win;
  logic [CLIENTS-1:0] min_grant;
  logic [CLIENTS-1:0] shared_win;
  logic [LB_CLASSES-1:0] class_grant;
  logic shared_grant;

  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      client_under_min[i] = 1'b0;
      for (int c = 0; c < LB_CLASSES; c++) begin
        client_under_min[i] |= under_min[c] && (int'(reserve_class[i]) == c);
      end
      want_min[i] = rst_n && reserve_valid[i] && client_under_min[i];
      want_shared[i] = rst_n && reserve_valid[i] && !client_under_min[i] && shared_room
          && int'(reserve_class[i]) < LB_CLASSES;
      for (int j = 0; j < CLIENTS; j++) begin
        same_class[i][j] = reserve_class[i] == reserve_class[j];
      end
    end
  end

  // Grant the leading client of each class under its minimum, and the one
  // leading client of all that ask for the shared remainder
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      logic min_passed;
      logic shared_passed;
      min_passed = 1'b0;
      shared_passed = 1'b0;
      for (int j = 0; j < CLIENTS; j++) begin
        if (j != i) begin
          min_passed |= want_min[j] && same_class[i][j] && ahead_q[j][i];
          shared_passed |= want_shared[j] && ahead_q[j][i];
        end
      end
      min_grant[i]  = want_min[i] && !min_passed;
      shared_win[i] = want_shared[i] && !shared_passed;
    end
    reserve_win  = min_grant | shared_win;
    shared_grant = |shared_win;
  end

  always_comb begin
    for (int c = 0; c < LB_CLASSES; c++) begin
      class_grant[c] = 1'b0;
      for (int i = 0; i < CLIENTS; i++) begin
        class_grant[c] |= reserve_win[i] && (int'(reserve_class[i]) == c);
      end
    end
  end

  // Answer each request in the next cycle from a flop. A request is one
  // cycle's ask, and one that is refused is asked again by its client.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_grant <= '0;
    end else begin
      reserve_grant <= reserve_win;
    end
  end

  // Move every granted client behind every client not granted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CLIENTS; i++) begin
        for (int j = 0; j < CLIENTS; j++) begin
          ahead_q[i][j] <= i < j;
        end
      end
    end else begin
      for (int i = 0; i < CLIENTS; i++) begin
        for (int j = 0; j < CLIENTS; j++) begin
          if (i != j && reserve_win[i] != reserve_win[j]) begin
            ahead_q[i][j] <= reserve_win[j];
          end
        end
      end
    end
  end

  // Return reservations on free and cancel
  logic [LB_CLASSES-1:0][RELEASE_W-1:0] released;

  always_comb begin
    for (int c = 0; c < LB_CLASSES; c++) begin
      released[c] = '0;
      for (int i = 0; i < CLIENTS; i++) begin
        released[c] = released[c]
                      + RELEASE_W'(free_valid[i] && (int'(free_class[i]) == c))
                      + RELEASE_W'(cancel_valid[i] && (int'(cancel_class[i]) == c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      usage <= '0;
      shared_used <= '0;
      shared_granted <= 1'b0;
    end else begin
      for (int c = 0; c < LB_CLASSES; c++) begin
        usage[c] <= usage[c] + count_t'(class_grant[c]) - count_t'(released[c]);
      end
      shared_used <= shared_used_next;
      shared_granted <= shared_grant;
    end
  end

  // Free buffers not yet handed to any client
  logic [ENTRIES-1:0] free_map;

  // Small stash of ready IDs per client
  logic [CLIENTS-1:0][STASH_DEPTH-1:0] stash_valid;
  lb_id_t [CLIENTS-1:0][STASH_DEPTH-1:0] stash_id;
  logic [CLIENTS-1:0] stash_need;
  logic [CLIENTS-1:0] alloc_take;

  // Offer the stash head whether or not the client asks, so that the grant
  // leaves a flop and no path runs from a client through the pool back into
  // it. The refill reads only the stash flops, so a buffer taken from a full
  // stash is replaced a cycle later. The pool gates the grant with its
  // reset at its port.
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      alloc_grant[i] = stash_valid[i][0];
      alloc_id[i] = stash_id[i][0];
      alloc_take[i] = alloc_valid[i] && alloc_grant[i];
      stash_need[i] = !stash_valid[i][STASH_DEPTH-1];
    end
  end

  // Take the lowest and the highest free buffer each cycle
  logic low_found;
  logic [ENTRIES-1:0] low_onehot;
  logic [ID_W-1:0] low_index;
  logic high_found;
  logic [ENTRIES-1:0] high_onehot_reversed;
  logic [ID_W-1:0] high_index_reversed;
  logic [ENTRIES-1:0] free_map_reversed;
  logic [ID_W-1:0] high_index;
  logic two_free;

  always_comb begin
    for (int b = 0; b < ENTRIES; b++) begin
      free_map_reversed[b] = free_map[ENTRIES-1-b];
    end
  end

  bnc_ffs #(
      .N(ENTRIES)
  ) u_low_ffs (
      .request(free_map),
      .found  (low_found),
      .onehot (low_onehot),
      .index  (low_index)
  );

  bnc_ffs #(
      .N(ENTRIES)
  ) u_high_ffs (
      .request(free_map_reversed),
      .found  (high_found),
      .onehot (high_onehot_reversed),
      .index  (high_index_reversed)
  );

  assign high_index = ID_W'(ENTRIES - 1) - high_index_reversed;
  assign two_free   = high_found && (high_index != low_index);

  // Pick up to two clients to refill
  logic [CLIENTS-1:0] first_pick;
  // verilator lint_off UNUSEDSIGNAL
  logic [CLIENT_W-1:0] first_index;
  logic [CLIENT_W-1:0] second_index;
  // verilator lint_on UNUSEDSIGNAL
  logic first_found;
  logic [CLIENTS-1:0] second_pick;
  logic second_found;
  logic first_refill;
  logic second_refill;

  bnc_rr_arb #(
      .N(CLIENTS)
  ) u_refill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(stash_need),
      .accept(first_refill),
      .grant(first_pick),
      .grant_index(first_index)
  );

  assign first_found = |first_pick;

  bnc_ffs #(
      .N(CLIENTS)
  ) u_second_ffs (
      .request(stash_need & ~first_pick),
      .found  (second_found),
      .onehot (second_pick),
      .index  (second_index)
  );

  assign first_refill  = first_found && low_found;
  assign second_refill = second_found && two_free;

  // Update the free map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map <= '1;
    end else begin
      for (int b = 0; b < ENTRIES; b++) begin
        logic taken;
        logic returned;
        taken = (first_refill && low_onehot[b])
                || (second_refill && high_onehot_reversed[ENTRIES-1-b]);
        returned = 1'b0;
        for (int i = 0; i < CLIENTS; i++) begin
          returned |= free_valid[i] && (int'(free_id[i]) == b);
        end
        free_map[b] <= (free_map[b] && !taken) || returned;
      end
    end
  end

  // Shift the stash on allocation and append refills at the tail
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_valid <= '0;
    end else begin
      for (int i = 0; i < CLIENTS; i++) begin
        logic [STASH_DEPTH-1:0] valid_next;
        lb_id_t [STASH_DEPTH-1:0] id_next;
        logic refill;
        lb_id_t refill_id;
        valid_next = stash_valid[i];
        id_next = stash_id[i];
        if (alloc_take[i]) begin
          for (int s = 0; s < STASH_DEPTH - 1; s++) begin
            valid_next[s] = valid_next[s+1];
            id_next[s] = id_next[s+1];
          end
          valid_next[STASH_DEPTH-1] = 1'b0;
        end
        refill = (first_refill && first_pick[i]) || (second_refill && second_pick[i]);
        refill_id = (first_refill && first_pick[i]) ? lb_id_t'(low_index) : lb_id_t'(high_index);
        if (refill) begin
          for (int s = STASH_DEPTH - 1; s >= 0; s--) begin
            if (!valid_next[s] && (s == 0 || valid_next[s-1])) begin
              valid_next[s] = 1'b1;
              id_next[s] = refill_id;
            end
          end
        end
        stash_valid[i] <= valid_next;
        stash_id[i] <= id_next;
      end
    end
  end

endmodule
