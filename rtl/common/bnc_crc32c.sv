// CRC-32C over one word

module bnc_crc32c #(
    parameter int DATA_W = 256
) (
    input  logic [      31:0] crc_in,
    input  logic [DATA_W-1:0] data_in,
    output logic [      31:0] crc_out
);

  localparam int CRC_W = 32;
  localparam int InputW = DATA_W + CRC_W;
  localparam logic [CRC_W-1:0] PolyReflected = 32'h82F6_3B78;

  // Run the bit-serial register symbolically, one term vector per bit
  function automatic logic [CRC_W-1:0][InputW-1:0] xor_matrix();
    logic [CRC_W-1:0][InputW-1:0] state;
    logic [InputW-1:0] feedback;
    for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
      state[crc_bit] = '0;
      state[crc_bit][crc_bit] = 1'b1;
    end
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      feedback = state[0];
      feedback[CRC_W+data_bit] = ~feedback[CRC_W+data_bit];
      for (int crc_bit = 0; crc_bit < CRC_W - 1; crc_bit++) begin
        state[crc_bit] = state[crc_bit+1];
      end
      state[CRC_W-1] = '0;
      for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
        if (PolyReflected[crc_bit]) begin
          state[crc_bit] = state[crc_bit] ^ feedback;
        end
      end
    end
    return state;
  endfunction

  localparam logic [CRC_W-1:0][InputW-1:0] Matrix = xor_matrix();

  logic [InputW-1:0] terms;

  assign terms = {data_in, crc_in};

  // Fold each output bit
  always_comb begin
    for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
      crc_out[crc_bit] = ^(terms & Matrix[crc_bit]);
    end
  end

endmodule
