// Simulation model of the fakeram7_64x256 macro

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] memory_q[64];

  // Follow the macro's timing model: a write also reads the old word, and
  // the output is unknown after a cycle without chip enable.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
