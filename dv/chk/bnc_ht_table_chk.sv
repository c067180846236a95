// Home tracker entry table checker

module bnc_ht_table_chk #(
    parameter int unsigned ENTRIES = 96
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] need_reserve,
    input logic [ENTRIES-1:0] need_buffer,
    input logic               res_insert,
    input logic [ENTRIES-1:0] res_active_vec
);

  // Check that a free entry asks the pool for nothing. The pool picks also
  // gate these requests with valid, so no other check sees a stale one.
  idle_no_pool_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) ((need_reserve | need_buffer) & ~valid) == '0);

  // Check that a snoop is inserted behind exactly one active entry, which
  // the chain update reads through the match vector
  one_active_found_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_insert |-> $onehot(res_active_vec));

endmodule

bind bnc_ht bnc_ht_table_chk #(
    .ENTRIES(Entries)
) u_bnc_ht_table_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid         (ent.valid),
    .need_reserve  (ent.need_reserve),
    .need_buffer   (ent.need_buffer),
    .res_insert    (ev.res_insert),
    .res_active_vec(ev.res_active_vec)
);
