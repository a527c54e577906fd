// Exclusive prefix OR: bit i is the OR of bits 0 to i-1, in log2(N) levels.
module mkh_rr_arb_below #(
    parameter N = 4
) (
    input  wire [N-1:0] bits,
    output wire [N-1:0] below
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 1;

  // level l holds the OR over a window of 2^l bits ending at each bit
  reg [N-1:0] level[0:LEVELS];
  integer l;
  integer i;

  always @(*) begin
    level[0] = bits;
    for (l = 0; l < LEVELS; l = l + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (i >= (1 << l)) begin
          level[l+1][i] = level[l][i] | level[l][i-(1<<l)];
        end else begin
          level[l+1][i] = level[l][i];
        end
      end
    end
  end

  generate
    if (N > 1) begin : g_shift
      assign below = {level[LEVELS][N-2:0], 1'b0};
    end else begin : g_single
      assign below = 1'b0;
    end
  endgenerate

endmodule
