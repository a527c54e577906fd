module mkh_ram_1r1w_sva #(
    parameter DEPTH = 64
) (
    input wire                     clk,
    input wire                     rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr
);

  // ADDRESS RANGE
  // The wrapper has no reset, so these hold from the first edge. A depth that
  // is not a power of two leaves addresses that no macro row or flop backs.
  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> rd_addr <= DEPTH - 1);

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> wr_addr <= DEPTH - 1);

endmodule

bind mkh_ram_1r1w mkh_ram_1r1w_sva #(
    .DEPTH(DEPTH)
) u_mkh_ram_1r1w_sva (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
