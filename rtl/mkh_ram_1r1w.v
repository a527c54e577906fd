// One-read one-write RAM wrapper, macros above the flop threshold.
module mkh_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [        WIDTH-1:0] wr_mask
);

endmodule
