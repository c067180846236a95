// CSR and address map checkers

module bnc_csr_chk
  import bnc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic irq_err,
    input logic amap_read_q,
    input logic amap_write_q
);

  // Check the APB handshake
  pready_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  no_ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !pready);

  ready_within_two_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> pready || !psel);

  read_data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pready && !pwrite |-> !$isunknown(prdata));

  stable_address_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> $stable(paddr) || !psel);

  // Map register reads in the first access cycle, writes in the last
  amap_read_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amap_read_q |-> psel && penable && !pwrite && !pready);

  amap_write_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   amap_write_q |-> psel && penable && pwrite && pready);

  irq_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq_err));

endmodule

bind bnc_csr bnc_csr_chk u_bnc_csr_chk (.*);
