// SECDED encoder and decoder tester

module bnc_secded_tester #(
    parameter int DATA_W = 64,
    parameter longint unsigned SEED = 1,
    parameter int WORDS = 20000
) (
    output logic done
);

  import bnc_common_tb_pkg::*;

  localparam int ParityW = (DATA_W <= 4) ? 3 : (DATA_W <= 11) ? 4 : (DATA_W <= 26) ? 5 : (DATA_W <= 57) ? 6 : 7;
  localparam int CHECK_W = ParityW + 1;
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [ CODE_W-1:0] code;
  logic [ CODE_W-1:0] code_flipped;
  logic [ DATA_W-1:0] data_out;
  logic               single_error;
  logic               double_error;
  logic [CHECK_W-1:0] syndrome;

  bnc_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_in (data),
      .code_out(code)
  );

  bnc_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code_in     (code_flipped),
      .data_out    (data_out),
      .single_error(single_error),
      .double_error(double_error),
      .syndrome    (syndrome)
  );

  bnc_random random;
  int        position_of [CODE_W];
  int        flips;
  int        first_flip;
  int        second_flip;
  string     label;

  // Build the Hamming codeword position by position and return the check bits
  function automatic logic [CHECK_W-1:0] model_check(input logic [DATA_W-1:0] value);
    logic [CHECK_W-1:0] check;
    logic               overall;
    check   = '0;
    overall = ^value;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      for (int parity_bit = 0; parity_bit < ParityW; parity_bit++) begin
        if (position_of[data_bit][parity_bit]) check[parity_bit] ^= value[data_bit];
      end
    end
    check[ParityW] = overall ^ (^check[ParityW-1:0]);
    return check;
  endfunction

  initial begin
    label  = $sformatf("secded D%0d", DATA_W);
    random = new(SEED);
    done   = 1'b0;

    // Number codeword bits: data on non-powers of two, parity on powers of two
    begin
      int position;
      position = 2;
      for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
        position++;
        while ((position & (position - 1)) == 0) position++;
        position_of[data_bit] = position;
      end
      for (int parity_bit = 0; parity_bit < ParityW; parity_bit++)
      position_of[DATA_W+parity_bit] = 1 << parity_bit;
      position_of[CODE_W-1] = 0;
    end

    for (int word = 0; word < WORDS; word++) begin
      data = DATA_W'({random.next(), random.next()});
      if (word == 0) data = '0;
      if (word == 1) data = '1;
      flips       = int'(random.below(3));
      first_flip  = int'(random.below(CODE_W));
      second_flip = int'(random.below((CODE_W - 1)));
      if (second_flip >= first_flip) second_flip++;
      #1;
      if (code[DATA_W-1:0] != data) fail($sformatf("%s: data not carried in the low bits", label));
      if (code[CODE_W-1:DATA_W] != model_check(data))
        fail($sformatf(
             "%s: data %h check %h, expected %h",
             label,
             data,
             code[CODE_W-1:DATA_W],
             model_check(
                 data
             )
             ));

      // Flip zero, one or two bits
      code_flipped = code;
      if (flips >= 1) code_flipped[first_flip] = ~code_flipped[first_flip];
      if (flips == 2) code_flipped[second_flip] = ~code_flipped[second_flip];
      #1;
      case (flips)
        0: begin
          if (single_error || double_error || syndrome != '0 || data_out != data)
            fail($sformatf("%s: clean word %h flagged", label, data));
        end
        1: begin
          if (!single_error || double_error || data_out != data)
            fail($sformatf("%s: bit %0d flip not corrected", label, first_flip));
          if (syndrome != {1'b1, ParityW'(position_of[first_flip])})
            fail($sformatf("%s: bit %0d flip syndrome %h", label, first_flip, syndrome));
        end
        default: begin
          if (single_error || !double_error)
            fail($sformatf("%s: bits %0d and %0d flip not detected", label, first_flip, second_flip
                 ));
        end
      endcase
    end
    $display("%s: %0d words done", label, WORDS);
    done = 1'b1;
  end

endmodule
