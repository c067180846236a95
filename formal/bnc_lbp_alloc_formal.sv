// Pool allocator proof wrapper

module bnc_lbp_alloc_formal
  import bnc_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned CLIENTS = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [CLIENTS-1:0] reserve_valid,
    input lb_class_e [CLIENTS-1:0] reserve_class,
    input logic [CLIENTS-1:0] alloc_valid,
    input logic [CLIENTS-1:0] free_valid,
    input lb_class_e [CLIENTS-1:0] free_class,
    input lb_id_t [CLIENTS-1:0] free_id,
    input logic [CLIENTS-1:0] cancel_valid,
    input lb_class_e [CLIENTS-1:0] cancel_class
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  logic   [CLIENTS-1:0] reserve_grant;
  logic   [CLIENTS-1:0] alloc_grant;
  lb_id_t [CLIENTS-1:0] alloc_id;

  bnc_lbp_alloc #(
      .ENTRIES(ENTRIES),
      .CLIENTS(CLIENTS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_valid(reserve_valid),
      .reserve_class(reserve_class),
      .reserve_grant(reserve_grant),
      .alloc_valid(alloc_valid),
      .alloc_grant(alloc_grant),
      .alloc_id(alloc_id),
      .free_valid(free_valid),
      .free_class(free_class),
      .free_id(free_id),
      .cancel_valid(cancel_valid),
      .cancel_class(cancel_class)
  );

`ifdef FORMAL
  logic started;
  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0] held_next;
  logic [LB_CLASSES-1:0][COUNT_W-1:0] reserved_q;
  logic [CLIENTS-1:0] asked_q;
  lb_class_e [CLIENTS-1:0] asked_class_q;

  // Start in reset
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Keep the clients to the interface rules
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      assume (int'(reserve_class[i]) < LB_CLASSES);
      assume (int'(free_class[i]) < LB_CLASSES);
      assume (int'(cancel_class[i]) < LB_CLASSES);
      if (free_valid[i]) assume (int'(free_id[i]) < ENTRIES && held_q[free_id[i]]);
      for (int j = i + 1; j < CLIENTS; j++) begin
        if (free_valid[i] && free_valid[j]) assume (free_id[i] != free_id[j]);
      end
    end
  end

  // Return only reservations that are held
  for (genvar c = 0; c < LB_CLASSES; c++) begin : g_class_return
    int returns;

    always_comb begin
      returns = 0;
      for (int i = 0; i < CLIENTS; i++) begin
        if (free_valid[i] && int'(free_class[i]) == c) returns++;
        if (cancel_valid[i] && int'(cancel_class[i]) == c) returns++;
      end
      if (started && rst_n) assume (returns <= int'(reserved_q[c]));
    end
  end

  // Remember the requests that the next cycle's grants answer
  always_ff @(posedge clk) begin
    if (!rst_n) asked_q <= '0;
    else asked_q <= reserve_valid;
    asked_class_q <= reserve_class;
  end

  // Follow held buffers and reservations at the ports
  always_comb begin
    held_next = held_q;
    for (int i = 0; i < CLIENTS; i++) begin
      if (free_valid[i] && int'(free_id[i]) < ENTRIES) held_next[free_id[i]] = 1'b0;
    end
    for (int i = 0; i < CLIENTS; i++) begin
      if (alloc_valid[i] && alloc_grant[i] && int'(alloc_id[i]) < ENTRIES) begin
        held_next[alloc_id[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= '0;
      reserved_q <= '0;
    end else begin
      held_q <= held_next;
      for (int c = 0; c < LB_CLASSES; c++) begin
        automatic int level = int'(reserved_q[c]);
        for (int i = 0; i < CLIENTS; i++) begin
          if (reserve_grant[i] && int'(asked_class_q[i]) == c) level++;
          if (free_valid[i] && int'(free_class[i]) == c) level--;
          if (cancel_valid[i] && int'(cancel_class[i]) == c) level--;
        end
        reserved_q[c] <= COUNT_W'(level);
      end
    end
  end

  // Check one buffer, chosen by the solver, is in exactly one place: free,
  // in a stash or held. The pool's free map and stashes are read inside the
  // allocator, as its checker reads them, because no port shows them. Any
  // buffer can be the watched one, so the check covers them all.
  lb_id_t watched_q;
  int     places;

  always_ff @(posedge clk) watched_q <= watched_q;
  always_comb assume (int'(watched_q) < ENTRIES);

  always_comb begin
    places = int'(u_alloc.free_map[watched_q]) + int'(held_q[watched_q]);
    for (int i = 0; i < CLIENTS; i++) begin
      for (int s = 0; s < 2; s++) begin
        if (u_alloc.stash_valid[i][s] && u_alloc.stash_id[i][s] == watched_q) places++;
      end
    end
    if (started && rst_n) begin
      assert (places == 1);
      for (int i = 0; i < CLIENTS; i++) begin
        for (int s = 0; s < 2; s++) begin
          if (u_alloc.stash_valid[i][s]) assert (int'(u_alloc.stash_id[i][s]) < ENTRIES);
        end
      end
    end
  end

  // Check a granted buffer is in the pool, the watched one is granted only
  // while no client holds it and to one client at a time, and a reservation
  // is granted only to the request of the cycle before
  always_comb begin
    if (started && rst_n) begin
      for (int i = 0; i < CLIENTS; i++) begin
        if (alloc_valid[i] && alloc_grant[i]) begin
          assert (int'(alloc_id[i]) < ENTRIES);
          if (alloc_id[i] == watched_q) begin
            assert (!held_q[watched_q]);
            for (int j = i + 1; j < CLIENTS; j++) begin
              assert (!(alloc_valid[j] && alloc_grant[j] && alloc_id[j] == watched_q));
            end
          end
        end
        assert (!reserve_grant[i] || asked_q[i]);
      end
    end
  end

  // Reach the watched buffer granted again after it was freed
  logic watched_granted;
  logic watched_freed_q;
  logic watched_again_q;

  always_comb begin
    watched_granted = 1'b0;
    for (int i = 0; i < CLIENTS; i++) begin
      if (alloc_valid[i] && alloc_grant[i] && alloc_id[i] == watched_q) watched_granted = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_freed_q <= 1'b0;
      watched_again_q <= 1'b0;
    end else begin
      for (int i = 0; i < CLIENTS; i++) begin
        if (free_valid[i] && free_id[i] == watched_q) watched_freed_q <= 1'b1;
      end
      if (watched_freed_q && watched_granted) watched_again_q <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) cover (watched_again_q);
  end
`endif

endmodule
