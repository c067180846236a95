// Line buffer grant checker

module bnc_lbp_grant_chk
  import bnc_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned CLIENTS = 6
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic   [CLIENTS-1:0]      alloc_valid,
    input logic   [CLIENTS-1:0]      alloc_grant,
    input lb_id_t [CLIENTS-1:0]      alloc_id,
    input logic   [CLIENTS-1:0]      free_valid,
    input lb_id_t [CLIENTS-1:0]      free_id,
    input logic   [ENTRIES-1:0]      free_map,
    input logic   [CLIENTS-1:0][1:0] stash_valid,
    input lb_id_t [CLIENTS-1:0][1:0] stash_id
);

  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0] granted;

  // Follow the buffers that clients hold
  always_comb begin
    granted = '0;
    for (int i = 0; i < CLIENTS; i++) begin
      if (alloc_valid[i] && alloc_grant[i] && int'(alloc_id[i]) < ENTRIES) begin
        granted[alloc_id[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int b = 0; b < ENTRIES; b++) begin
        automatic logic freed = 1'b0;
        for (int i = 0; i < CLIENTS; i++) begin
          if (free_valid[i] && int'(free_id[i]) == b) freed = 1'b1;
        end
        held_q[b] <= (held_q[b] && !freed) || granted[b];
      end
    end
  end

  // Check a buffer is granted once until it is freed
  for (genvar i = 0; i < CLIENTS; i++) begin : g_client
    grant_in_pool_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     alloc_valid[i] && alloc_grant[i] |-> int'(alloc_id[i]) < ENTRIES);
    grant_not_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     alloc_valid[i] && alloc_grant[i] |-> !held_q[alloc_id[i]]);
    free_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) free_valid[i] |-> held_q[free_id[i]]);

    for (genvar j = i + 1; j < CLIENTS; j++) begin : g_other
      grant_distinct_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       alloc_valid[i] && alloc_grant[i] && alloc_valid[j] && alloc_grant[j]
                       |-> alloc_id[i] != alloc_id[j]);
    end
  end

  // Check every buffer is free, in one stash slot or held, and in one place
  // only, so none is lost
  for (genvar b = 0; b < ENTRIES; b++) begin : g_buffer
    int places;

    always_comb begin
      places = int'(free_map[b]) + int'(held_q[b]);
      for (int i = 0; i < CLIENTS; i++) begin
        for (int s = 0; s < 2; s++) begin
          if (stash_valid[i][s] && int'(stash_id[i][s]) == b) places++;
        end
      end
    end

    one_place_a :
    assert property (@(posedge clk) disable iff (!rst_n) places == 1);
  end

endmodule

bind bnc_lbp_alloc bnc_lbp_grant_chk #(
    .ENTRIES(ENTRIES),
    .CLIENTS(CLIENTS)
) u_bnc_lbp_grant_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_grant(alloc_grant),
    .alloc_id(alloc_id),
    .free_valid(free_valid),
    .free_id(free_id),
    .free_map(free_map),
    .stash_valid(stash_valid),
    .stash_id(stash_id)
);
