// Pool reservation stage checker

module bnc_lbp_reserve_chk
  import bnc_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ask_valid,
    input lb_class_e             ask_class,
    input logic      [TAG_W-1:0] ask_tag,
    input logic                  sent_valid,
    input logic      [TAG_W-1:0] sent_tag,
    input logic                  answer_valid,
    input logic      [TAG_W-1:0] answer_tag,
    input logic                  answer_grant,
    input logic                  reserve_valid,
    input lb_class_e             reserve_class
);

  // Put every ask at the pool in the next cycle, with its class
  ask_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ask_valid |=> sent_valid && reserve_valid && sent_tag == $past(ask_tag) &&
      reserve_class == $past(ask_class));

  // Answer every request at the pool in the next cycle, and nothing else
  sent_answered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |=> answer_valid && answer_tag == $past(sent_tag));

  answer_asked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid |-> $past(sent_valid));

  grant_answers_a :
  assert property (@(posedge clk) disable iff (!rst_n) answer_grant |-> answer_valid);

endmodule


bind bnc_lbp_reserve bnc_lbp_reserve_chk #(
    .TAG_W(TAG_W)
) u_bnc_lbp_reserve_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ask_valid    (ask_valid),
    .ask_class    (ask_class),
    .ask_tag      (ask_tag),
    .sent_valid   (sent_valid),
    .sent_tag     (sent_tag),
    .answer_valid (answer_valid),
    .answer_tag   (answer_tag),
    .answer_grant (answer_grant),
    .reserve_valid(reserve_valid),
    .reserve_class(reserve_class)
);
