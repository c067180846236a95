// Line buffer allocation checker

module bnc_lbp_alloc_chk
  import bnc_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned CLIENTS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [CLIENTS-1:0] reserve_valid,
    input lb_class_e [CLIENTS-1:0] reserve_class,
    input logic [CLIENTS-1:0] reserve_grant,
    input logic [CLIENTS-1:0] reserve_grant_q,
    input logic [LB_CLASSES-1:0][$clog2(ENTRIES+1)-1:0] class_min,
    input int unsigned shared_size,
    input logic [LB_CLASSES-1:0][$clog2(ENTRIES+1)-1:0] usage,
    input logic [LB_CLASSES-1:0] class_grant,
    input logic [LB_CLASSES-1:0][$clog2(2*CLIENTS+1)-1:0] released,
    input logic [ENTRIES-1:0] free_map,
    input logic [CLIENTS-1:0][1:0] stash_valid,
    input lb_id_t [CLIENTS-1:0][1:0] stash_id,
    input logic [CLIENTS-1:0] free_valid,
    input lb_id_t [CLIENTS-1:0] free_id
);

  // Check reservations never go negative or past the pool
  for (genvar c = 0; c < LB_CLASSES; c++) begin : g_class
    no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(released[c]) <= int'(usage[c]) + int'(class_grant[c]));

    within_pool_a :
    assert property (@(posedge clk) disable iff (!rst_n) int'(usage[c]) <= int'(ENTRIES));
  end

  // Check that each UcWr stock has a class of its own. The stock of the
  // writes a node sends (UC) and the stock that backs the node's fabric REQ
  // credits (UC_TGT) must each be reserved by one client alone, and never by
  // the same one, because sent writes hold their buffers while they wait for
  // another node's REQ credit.
  logic [CLIENTS-1:0] uc_clients_q;
  logic [CLIENTS-1:0] uc_target_clients_q;
  logic [CLIENTS-1:0] uc_clients;
  logic [CLIENTS-1:0] uc_target_clients;

  always_comb begin
    uc_clients = uc_clients_q;
    uc_target_clients = uc_target_clients_q;
    for (int i = 0; i < CLIENTS; i++) begin
      if (reserve_valid[i] && reserve_grant[i] && reserve_class[i] == LB_CLS_UC) begin
        uc_clients[i] = 1'b1;
      end
      if (reserve_valid[i] && reserve_grant[i] && reserve_class[i] == LB_CLS_UC_TGT) begin
        uc_target_clients[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_clients_q <= '0;
      uc_target_clients_q <= '0;
    end else begin
      uc_clients_q <= uc_clients;
      uc_target_clients_q <= uc_target_clients;
    end
  end

  uc_stock_one_client_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(uc_clients) <= 1);
  uc_target_stock_one_client_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(uc_target_clients) <= 1);
  uc_stocks_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) (uc_clients & uc_target_clients) == '0);

  // Check grants go to requests, one per class a cycle, and the classes
  // above their minimums fit in the shared remainder together
  int class_grants[LB_CLASSES];
  int unsigned shared_held;

  always_comb begin
    for (int c = 0; c < LB_CLASSES; c++) class_grants[c] = 0;
    for (int i = 0; i < CLIENTS; i++) begin
      if (reserve_grant[i] && int'(reserve_class[i]) < LB_CLASSES) begin
        class_grants[int'(reserve_class[i])]++;
      end
    end
    shared_held = 0;
    for (int c = 0; c < LB_CLASSES; c++) begin
      if (usage[c] > class_min[c]) shared_held += int'(usage[c]) - int'(class_min[c]);
    end
  end

  grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) (reserve_grant & ~reserve_valid) == '0);

  // Check each grant at the port answers the request of the cycle before
  // and no request goes unanswered
  grant_next_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reserve_grant_q == $past(reserve_valid & reserve_grant));

  shared_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n) shared_held <= shared_size);

  for (genvar c = 0; c < LB_CLASSES; c++) begin : g_class_grant
    one_grant_a :
    assert property (@(posedge clk) disable iff (!rst_n) class_grants[c] <= 1);
  end

  // Check a client that keeps asking while its class is under its minimum
  // waits for at most one grant of every other client
  for (genvar i = 0; i < CLIENTS; i++) begin : g_wait
    int unsigned waited_q;
    logic class_open;

    always_comb begin
      class_open = 1'b0;
      for (int c = 0; c < LB_CLASSES; c++) begin
        if (int'(reserve_class[i]) == c && usage[c] < class_min[c]) class_open = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !reserve_valid[i] || reserve_grant[i] || !class_open) begin
        waited_q <= 0;
      end else begin
        waited_q <= waited_q + 1;
      end
    end

    wait_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) waited_q < CLIENTS);
  end

  // Check a freed buffer was not free already and no stash holds a free one
  for (genvar i = 0; i < CLIENTS; i++) begin : g_client
    free_of_used_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     free_valid[i] |-> !free_map[free_id[i]]);

    for (genvar s = 0; s < 2; s++) begin : g_slot
      stash_not_free_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       stash_valid[i][s] |-> !free_map[stash_id[i][s]]);

      for (genvar j = 0; j < CLIENTS; j++) begin : g_other
        for (genvar t = 0; t < 2; t++) begin : g_other_slot
          if ((j * 2 + t) > (i * 2 + s)) begin : g_pair
            stash_unique_a :
            assert property (@(posedge clk) disable iff (!rst_n)
                             stash_valid[i][s] && stash_valid[j][t]
                             |-> stash_id[i][s] != stash_id[j][t]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------

  // A client refused because its class has used its minimum and the shared
  // part is taken
  logic held_to_min;

  always_comb begin
    held_to_min = 1'b0;
    for (int i = 0; i < int'(CLIENTS); i++) begin
      if (reserve_valid[i] && !reserve_grant[i] && int'(reserve_class[i]) < LB_CLASSES &&
          (usage[reserve_class[i]] >= class_min[reserve_class[i]]) && !bnc_lbp_alloc.shared_room) begin
        held_to_min = 1'b1;
      end
    end
  end

  cp_pool_class_min :
  cover property (@(posedge clk) disable iff (!rst_n) held_to_min);

endmodule


bind bnc_lbp_alloc bnc_lbp_alloc_chk #(
    .ENTRIES(ENTRIES),
    .CLIENTS(CLIENTS)
) u_bnc_lbp_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reserve_valid(reserve_valid),
    .reserve_class(reserve_class),
    .reserve_grant(reserve_win),
    .reserve_grant_q(reserve_grant),
    .class_min(CLASS_MIN),
    .shared_size(SHARED),
    .usage(usage),
    .class_grant(class_grant),
    .released(released),
    .free_map(free_map),
    .stash_valid(stash_valid),
    .stash_id(stash_id),
    .free_valid(free_valid),
    .free_id(free_id)
);
