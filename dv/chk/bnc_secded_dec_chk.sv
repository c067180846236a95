// SECDED decoder checker

module bnc_secded_dec_chk #(
    parameter  int DATA_W  = 64,
    parameter  int CHECK_W = 8,
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input logic [ CODE_W-1:0] code_in,
    input logic [ DATA_W-1:0] data_out,
    input logic               single_error,
    input logic               double_error,
    input logic [CHECK_W-1:0] syndrome
);

  logic [CODE_W-1:0] code_corrected;
  logic [CODE_W-1:0] difference;

  // Re-encode the decoder output
  bnc_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_in (data_out),
      .code_out(code_corrected)
  );

  assign difference = code_corrected ^ code_in;

  // Check flags against the distance to the corrected codeword
  always_comb begin
    if (!$isunknown(code_in)) begin
      exclusive_a : assert final (!(single_error && double_error));
      clean_a : assert final ((syndrome != '0) || (!single_error && !double_error));
      clean_distance_a : assert final (single_error || double_error || difference == '0);
      single_distance_a : assert final (!single_error || $onehot(difference));
    end
  end

endmodule

bind bnc_secded_dec bnc_secded_dec_chk #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_bnc_secded_dec_chk (.*);
