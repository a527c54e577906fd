// Round-robin arbiter, pointer moves past the winner when the grant is taken.
module mkh_rr_arb #(
    parameter N = 4
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire [        N-1:0] req,
    input  wire                 advance,
    output wire [        N-1:0] grant,
    output wire [$clog2(N)-1:0] grant_idx
);

endmodule
