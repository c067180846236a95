// Home tracker entry table checker

module bnc_ht_table_chk #(
    parameter int unsigned ENTRIES = 96
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] need_reserve,
    input logic [ENTRIES-1:0] need_buffer
);

  // Check that a free entry asks the pool for nothing. The pool picks also
  // gate these requests with valid, so no other check sees a stale one.
  idle_no_pool_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) ((need_reserve | need_buffer) & ~valid) == '0);

endmodule

bind bnc_ht bnc_ht_table_chk #(
    .ENTRIES(Entries)
) u_bnc_ht_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (ent.valid),
    .need_reserve(ent.need_reserve),
    .need_buffer (ent.need_buffer)
);
