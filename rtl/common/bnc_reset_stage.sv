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

`ifdef SYNTHESIS
    always_ff @(posedge clk) begin
      held_q <= rst_n;
    end
`else
    // Start in reset in simulation. The unit checkers take a high reset as
    // known state, and in silicon the copy is unknown until the first edge,
    // as the units behind it are, so rst_n must be low for two edges.
    initial held_q = 1'b0;

    always @(posedge clk) begin
      held_q <= rst_n;
    end
`endif

    assign rst_n_q[copy] = held_q;
  end

endmodule
