// Registered reset copies

module bnc_reset_stage #(
    parameter int COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] rst_n_q
);

  // Register one copy per group of flops. Each copy is kept apart, because
  // merged copies would put the whole reset fan-out back on one net.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)logic held_q;

    always_ff @(posedge clk) begin
      held_q <= rst_n;
    end

    assign rst_n_q[copy] = held_q;
  end

endmodule
