// SECDED decoder

module bnc_secded_dec #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = (DATA_W <= 4) ? 4 : (DATA_W <= 11) ? 5 : (DATA_W <= 26) ? 6 :
                            (DATA_W <= 57) ? 7 : (DATA_W <= 120) ? 8 : 9,
    localparam int CODE_W = DATA_W + CHECK_W
) (
    input  logic [ CODE_W-1:0] code_in,
    output logic [ DATA_W-1:0] data_out,
    output logic               single_error,
    output logic               double_error,
    output logic [CHECK_W-1:0] syndrome
);

  localparam int ParityW = CHECK_W - 1;
  localparam int LastPosition = DATA_W + ParityW;

  // List the Hamming position of every data bit
  function automatic logic [DATA_W-1:0][ParityW-1:0] data_positions();
    logic [DATA_W-1:0][ParityW-1:0] positions;
    int unsigned position;
    position = 1;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      positions[data_bit] = ParityW'(position);
    end
    return positions;
  endfunction

  localparam logic [DATA_W-1:0][ParityW-1:0] Positions = data_positions();

  logic [ DATA_W-1:0] data_received;
  logic [ParityW-1:0] parity_received;
  logic [ CODE_W-1:0] code_expected;
  logic [ParityW-1:0] position_syndrome;
  logic               odd_flips;
  logic               position_valid;

  assign data_received   = code_in[DATA_W-1:0];
  assign parity_received = code_in[CODE_W-2:DATA_W];

  // Recompute parity on the received data
  bnc_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_in (data_received),
      .code_out(code_expected)
  );

  assign position_syndrome = code_expected[CODE_W-2:DATA_W] ^ parity_received;
  assign odd_flips = ^code_in;
  assign position_valid = ({1'b0, position_syndrome} <= (ParityW + 1)'(LastPosition));
  assign syndrome = {odd_flips, position_syndrome};

  // Classify the error
  assign single_error = odd_flips && position_valid;
  assign double_error = (!odd_flips && (position_syndrome != '0)) || (odd_flips && !position_valid);

  // Flip the bit the syndrome names
  always_comb begin
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      data_out[data_bit] = data_received[data_bit] ^ (odd_flips && (position_syndrome == Positions[data_bit]));
    end
  end

endmodule
