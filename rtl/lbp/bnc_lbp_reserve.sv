// Pool reservation request stages

module bnc_lbp_reserve
  import bnc_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Ask of this cycle
    input logic                  ask_valid,
    input lb_class_e             ask_class,
    input logic      [TAG_W-1:0] ask_tag,

    // Request at the pool now, and the request it answers now
    output logic             sent_valid,
    output logic [TAG_W-1:0] sent_tag,
    output logic             answer_valid,
    output logic [TAG_W-1:0] answer_tag,
    output logic             answer_grant,

    // Pool port
    output logic      reserve_valid,
    output lb_class_e reserve_class,
    input  logic      reserve_grant
);

  // Launch the request from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid   <= 1'b0;
      answer_valid <= 1'b0;
    end else begin
      sent_valid   <= ask_valid;
      answer_valid <= sent_valid;
    end
  end

  always_ff @(posedge clk) begin
    sent_tag      <= ask_tag;
    reserve_class <= ask_class;
    answer_tag    <= sent_tag;
  end

  assign reserve_valid = sent_valid;
  assign answer_grant  = answer_valid && reserve_grant;

endmodule
