// Writeback token reservation checker

module bnc_sla_token_chk
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
#(
    parameter int CountW = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [CountW-1:0] held_q,
    input logic [CountW-1:0] waiting_q,
    input logic [CountW-1:0] reserved_q,
    input logic token_handed,
    input logic [1:0] token_done
);

  // Every credit the socket holds and every writeback in dispatch is covered
  a_token_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved_q) >= int'(held_q) + int'(waiting_q));

  // Reservations never exceed the socket's REQ credits and the spares
  a_token_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved_q) <= SLA_REQ_DEPTH + SLA_TOKEN_SPARE);

  // A writeback handed over was counted in dispatch
  a_token_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_handed |-> token_done != '0 && (waiting_q != '0));

endmodule

bind bnc_sla_token bnc_sla_token_chk #(
    .CountW(CountW)
) u_bnc_sla_token_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .held_q      (held_q),
    .waiting_q   (waiting_q),
    .reserved_q  (reserved_q),
    .token_handed(token_handed),
    .token_done  (token_done)
);
