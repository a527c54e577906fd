module ram_pad_miter #(
    parameter DEPTH = 64,
    parameter WIDTH = 243
) (
    input wire                     clk,
    input wire                     rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [        WIDTH-1:0] wr_data,
    input wire [        WIDTH-1:0] wr_mask
);

  // COPIES
  wire [WIDTH-1:0] rd_data_a, rd_data_b;

  mkh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) a (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data_a),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask)
  );

  mkh_ram_1r1w_m83 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) b (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data_b),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask)
  );

  // MACRO PINS MATCH
  // The register files are black boxes here. Both copies must drive every
  // macro pin alike, except write data bits under a clear mask bit, which the
  // macro does not write. Equal pins then give equal macro contents and reads,
  // and the read mux behind them is the same in both copies.
  always @(*) begin
    assert (a.g_macros.rd_addr_full == b.g_macros.rd_addr_full);
    assert (a.g_macros.wr_addr_full == b.g_macros.wr_addr_full);
    assert (a.g_macros.rd_bank == b.g_macros.rd_bank);
    assert (a.g_macros.wr_bank == b.g_macros.wr_bank);
    assert (a.g_macros.wr_mask_row == b.g_macros.wr_mask_row);
    assert ((a.g_macros.wr_data_row & a.g_macros.wr_mask_row) ==
            (b.g_macros.wr_data_row & b.g_macros.wr_mask_row));
  end

endmodule
