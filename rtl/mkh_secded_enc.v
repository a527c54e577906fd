// Extended Hamming check bits for one directory entry.
module mkh_secded_enc #(
    parameter DATA_W = 57
) (
    data,
    check
);
  localparam CHECK_R = (DATA_W <= 4) ? 3 :
                       (DATA_W <= 11) ? 4 :
                       (DATA_W <= 26) ? 5 :
                       (DATA_W <= 57) ? 6 :
                       (DATA_W <= 120) ? 7 : 8;

  input wire [DATA_W-1:0] data;
  output wire [CHECK_R:0] check;  // overall parity on top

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

  wire [CHECK_R-1:0] hamming;

  // HAMMING CHECKS
  genvar check_index;
  genvar bit_index;
  generate
    for (check_index = 0; check_index < CHECK_R; check_index = check_index + 1) begin : gen_check
      wire [DATA_W-1:0] covered;
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : gen_bit
        localparam integer POS = data_pos(bit_index);
        if (((POS >> check_index) & 1) == 1) begin : gen_in
          assign covered[bit_index] = data[bit_index];
        end else begin : gen_out
          assign covered[bit_index] = 1'b0;
        end
      end
      assign hamming[check_index] = ^covered;
    end
  endgenerate

  // OVERALL PARITY
  assign check = {(^data) ^ (^hamming), hamming};

endmodule
