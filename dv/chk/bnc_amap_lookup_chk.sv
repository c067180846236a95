// Address map lookup checker

module bnc_amap_lookup_chk (
    input logic clk,
    input logic rst_n,
    input logic lookup_valid,
    input logic result_valid
);

  // Check every lookup is answered exactly two cycles later
  result_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_valid |-> ##2 result_valid);

  no_spurious_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid |-> $past(lookup_valid, 2));

endmodule

bind bnc_amap_lookup bnc_amap_lookup_chk u_bnc_amap_lookup_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(port.lookup_valid),
    .result_valid(port.result_valid)
);
