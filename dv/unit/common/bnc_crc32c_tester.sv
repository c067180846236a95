// CRC-32C tester

module bnc_crc32c_tester #(
    parameter int DATA_W = 256,
    parameter longint unsigned SEED = 1,
    parameter int WORDS = 5000
) (
    output logic done
);

  import bnc_common_tb_pkg::*;

  localparam logic [31:0] CheckValue = 32'hE306_9283;

  logic [      31:0] crc_in;
  logic [DATA_W-1:0] data;
  logic [      31:0] crc_out;

  bnc_crc32c #(
      .DATA_W(DATA_W)
  ) u_dut (
      .crc_in (crc_in),
      .data_in(data),
      .crc_out(crc_out)
  );

  bnc_random        random;
  logic      [31:0] expected;
  logic      [31:0] running;
  string            label;
  string            digits;

  // Shift one bit at a time through the reflected register
  function automatic logic [31:0] serial_crc(input logic [31:0] start,
                                             input logic [DATA_W-1:0] value);
    logic [31:0] state;
    state = start;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      if (state[0] ^ value[data_bit]) state = (state >> 1) ^ 32'h82F6_3B78;
      else state = state >> 1;
    end
    return state;
  endfunction

  // Take a string byte-wise, first character first, LSB first within a byte
  function automatic logic [31:0] string_crc(input string text);
    logic [31:0] state;
    logic [ 7:0] character;
    state = 32'hFFFF_FFFF;
    for (int position = 0; position < text.len(); position++) begin
      character = text[position];
      for (int data_bit = 0; data_bit < 8; data_bit++) begin
        if (state[0] ^ character[data_bit]) state = (state >> 1) ^ 32'h82F6_3B78;
        else state = state >> 1;
      end
    end
    return ~state;
  endfunction

  initial begin
    label  = $sformatf("crc32c D%0d", DATA_W);
    random = new(SEED);
    done   = 1'b0;
    digits = "123456789";

    // Check the reference against the standard check value
    if (string_crc(digits) != CheckValue)
      fail($sformatf("%s: reference gives %h for the check string", label, string_crc(digits)));

    // Run the check string through the network where it fits whole words
    if (DATA_W % 8 == 0 && 72 % DATA_W == 0) begin
      running = 32'hFFFF_FFFF;
      for (int word = 0; word < 72 / DATA_W; word++) begin
        crc_in = running;
        data   = '0;
        for (int byte_index = 0; byte_index < DATA_W / 8; byte_index++) begin
          data[byte_index*8+:8] = digits[word*(DATA_W/8)+byte_index];
        end
        #1;
        running = crc_out;
      end
      if (~running != CheckValue) fail($sformatf("%s: check string gives %h", label, ~running));
      $display("%s: check value %h matched", label, ~running);
    end

    // Compare random words with the serial reference
    for (int word = 0; word < WORDS; word++) begin
      crc_in = (word == 0) ? 32'hFFFF_FFFF : 32'(random.next());
      for (int chunk = 0; chunk < (DATA_W + 63) / 64; chunk++) begin
        data = (data << 64) | DATA_W'(random.next());
      end
      if (word == 1) data = '0;
      if (word == 2) data = DATA_W'(1);
      #1;
      expected = serial_crc(crc_in, data);
      if (crc_out != expected)
        fail($sformatf(
             "%s: crc_in %h data %h gives %h, expected %h", label, crc_in, data, crc_out, expected
             ));
    end
    $display("%s: %0d words done", label, WORDS);
    done = 1'b1;
  end

endmodule
