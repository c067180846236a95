// Writeback token reservations for socket REQ credit

module bnc_sla_token
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
#(
    parameter int CountW = 5
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Requests decoded this cycle, and those among them that take a token
    input logic [SL_MSG_SLOTS-1:0] slot_req,
    input logic [SL_MSG_SLOTS-1:0] slot_token,

    // Token takers leaving dispatch, and those the RRT took
    input logic [1:0] token_done,
    input logic token_handed,

    // REQ credits owed now and next cycle, returned this cycle, and the most
    // that may be returned
    input  logic [CountW-1:0] req_owed,
    input  logic [CountW-1:0] req_owed_next,
    input  logic [CountW-1:0] req_returned,
    output logic [CountW-1:0] req_limit,

    bnc_wb_token_if.agent token
);

  // Count REQ credits that the socket holds unused, token takers not yet out
  // of dispatch, and the tokens reserved
  logic [CountW-1:0] held_q;
  logic [CountW-1:0] waiting_q;
  logic [CountW-1:0] reserved_q;
  logic [CountW-1:0] arrived;
  logic [CountW-1:0] arrived_token;
  logic [CountW-1:0] need;
  logic [CountW-1:0] held_next;
  logic [CountW-1:0] waiting_next;
  logic [CountW-1:0] reserved_next;
  logic [CountW-1:0] target_next;
  logic ask_q;
  logic give_back_q;
  logic give_back_now;
  logic granted;

  always_comb begin
    arrived = '0;
    arrived_token = '0;
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      arrived = arrived + CountW'(slot_req[slot]);
      arrived_token = arrived_token + CountW'(slot_token[slot]);
    end
  end

  assign need = held_q + waiting_q;
  assign granted = token.ask && token.grant;

  // Keep tokens for the socket's unused credits, the takers in dispatch, the
  // credits owed and SLA_TOKEN_SPARE more. The spares let a credit that falls
  // due be returned at once, not after its own token is granted. Give back
  // one token a cycle beyond that.
  assign give_back_now = reserved_q > need + req_owed + CountW'(SLA_TOKEN_SPARE);

  assign held_next = held_q + req_returned - arrived;
  assign waiting_next = waiting_q + arrived_token - CountW'(token_done);
  assign reserved_next = reserved_q + CountW'(granted) - CountW'(token_handed)
      - CountW'(give_back_now);

  assign target_next = held_next + waiting_next + req_owed_next + CountW'(SLA_TOKEN_SPARE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= '0;
      waiting_q   <= '0;
      reserved_q  <= '0;
      ask_q       <= 1'b0;
      give_back_q <= 1'b0;
    end else begin
      held_q      <= held_next;
      waiting_q   <= waiting_next;
      reserved_q  <= reserved_next;
      ask_q       <= running && reserved_next < target_next;
      give_back_q <= give_back_now;
    end
  end

  assign token.ask = ask_q;
  assign token.give_back = give_back_q;

  // Return a REQ credit only with a token reserved for it, because the socket
  // may spend any REQ credit on a WbMtoI
  assign req_limit = reserved_q - need - CountW'(give_back_now);

endmodule
