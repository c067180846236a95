// SECDED encoder

module bnc_secded_enc #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = (DATA_W <= 4) ? 4 : (DATA_W <= 11) ? 5 : (DATA_W <= 26) ? 6 :
                            (DATA_W <= 57) ? 7 : (DATA_W <= 120) ? 8 : 9,
    localparam int CODE_W = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_in,
    output logic [CODE_W-1:0] code_out
);

  localparam int ParityW = CHECK_W - 1;

  // Place data bits on the Hamming positions that are not powers of two
  function automatic logic [ParityW-1:0][DATA_W-1:0] coverage_masks();
    logic [ParityW-1:0][DATA_W-1:0] masks;
    int unsigned position;
    masks    = '0;
    position = 1;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int parity_bit = 0; parity_bit < ParityW; parity_bit++) begin
        masks[parity_bit][data_bit] = position[parity_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [ParityW-1:0][DATA_W-1:0] Masks = coverage_masks();

  logic [ParityW-1:0] parity;

  // Check the width choice
  if ((1 << ParityW) < (DATA_W + ParityW + 1) || (1 << (ParityW - 1)) >= (DATA_W + ParityW)) begin : g_width_error
    $error("bnc_secded_enc: CHECK_W %0d does not fit DATA_W %0d", CHECK_W, DATA_W);
  end

  // Compute Hamming parity
  always_comb begin
    for (int parity_bit = 0; parity_bit < ParityW; parity_bit++) begin
      parity[parity_bit] = ^(data_in & Masks[parity_bit]);
    end
  end

  // Append overall parity
  assign code_out = {^{parity, data_in}, parity, data_in};

endmodule
