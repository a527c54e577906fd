// SECDED correction of one directory codeword from its syndrome.
module mkh_secded_cor #(
    parameter DATA_W = 57
) (
    code,
    syndrome,
    corrected,
    error,
    fatal
);
  localparam CHECK_R = (DATA_W <= 4) ? 3 :
                       (DATA_W <= 11) ? 4 :
                       (DATA_W <= 26) ? 5 :
                       (DATA_W <= 57) ? 6 :
                       (DATA_W <= 120) ? 7 : 8;
  localparam CODE_W = DATA_W + CHECK_R + 1;

  input wire [CODE_W-1:0] code;
  input wire [CHECK_R:0] syndrome;
  output wire [CODE_W-1:0] corrected;
  output wire error;
  output wire fatal;

  // Position of data bit index in the Hamming code, skipping powers of two.
  function integer data_pos;
    input integer index;
    integer pos;
    integer seen;
    begin
      data_pos = 0;
      seen = 0;
      for (pos = 3; pos < 512; pos = pos + 1) begin
        if ((pos & (pos - 1)) != 0) begin
          if (seen == index) data_pos = pos;
          seen = seen + 1;
        end
      end
    end
  endfunction

  wire parity_error = syndrome[CHECK_R];
  wire [CHECK_R-1:0] hamming = syndrome[CHECK_R-1:0];
  wire [CODE_W-1:0] flip;

  // FLIP DECODE
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : gen_data
      localparam integer POS = data_pos(bit_index);
      assign flip[bit_index] = parity_error & (hamming == POS[CHECK_R-1:0]);
    end
    for (bit_index = 0; bit_index < CHECK_R; bit_index = bit_index + 1) begin : gen_check
      localparam integer POS = 1 << bit_index;
      assign flip[DATA_W+bit_index] = parity_error & (hamming == POS[CHECK_R-1:0]);
    end
  endgenerate
  assign flip[CODE_W-1] = parity_error & (hamming == {CHECK_R{1'b0}});

  // A parity error whose syndrome names no used position is three or more flips.
  assign corrected = code ^ flip;
  assign error = |syndrome;
  assign fatal = (~parity_error & (|hamming)) | (parity_error & ~(|flip));

endmodule
