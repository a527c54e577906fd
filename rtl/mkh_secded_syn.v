// SECDED syndrome of one directory codeword.
module mkh_secded_syn #(
    parameter DATA_W = 57
) (
    code,
    syndrome
);
  localparam CHECK_R = (DATA_W <= 4) ? 3 :
                       (DATA_W <= 11) ? 4 :
                       (DATA_W <= 26) ? 5 :
                       (DATA_W <= 57) ? 6 :
                       (DATA_W <= 120) ? 7 : 8;
  localparam CODE_W = DATA_W + CHECK_R + 1;

  input wire [CODE_W-1:0] code;  // {parity, hamming, data}
  output wire [CHECK_R:0] syndrome;  // {parity error, hamming syndrome}

  wire [CHECK_R:0] expected;

  mkh_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (code[DATA_W-1:0]),
      .check(expected)
  );

  wire [CHECK_R-1:0] hamming = expected[CHECK_R-1:0] ^ code[DATA_W+:CHECK_R];

  // Overall parity of the received word, rebuilt from the encoder parity.
  assign syndrome = {expected[CHECK_R] ^ code[CODE_W-1] ^ (^hamming), hamming};

endmodule
