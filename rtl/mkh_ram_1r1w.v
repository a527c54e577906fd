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

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);

  // MACRO GEOMETRY
  // Deeper arrays are banked from 64x64 and never use the 128x64 register
  // file. Its M4 signal pins sit 24 nm from 96 nm power rails, where the rules
  // ask for 72 nm, so no wire can reach them clean.
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
  localparam MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam FULL_ADDR_W = MACRO_ADDR_W + BANK_W;
  localparam ROW_W = COLUMNS * MACRO_WIDTH;

  generate
    if (USE_FLOPS) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      // ADDRESS SPLIT
      reg  [FULL_ADDR_W-1:0] rd_addr_full;
      reg  [FULL_ADDR_W-1:0] wr_addr_full;
      wire [     BANK_W-1:0] rd_bank;
      wire [     BANK_W-1:0] wr_bank;
      // A single bank leaves the select unread.
      // verilator lint_off UNUSEDSIGNAL
      reg  [     BANK_W-1:0] rd_bank_reg;  // selects the bank read last cycle
      // verilator lint_on UNUSEDSIGNAL

      always @(*) begin
        rd_addr_full = {FULL_ADDR_W{1'b0}};
        wr_addr_full = {FULL_ADDR_W{1'b0}};
        rd_addr_full[ADDR_W-1:0] = rd_addr;
        wr_addr_full[ADDR_W-1:0] = wr_addr;
      end

      assign rd_bank = rd_addr_full[MACRO_ADDR_W+:BANK_W];
      assign wr_bank = wr_addr_full[MACRO_ADDR_W+:BANK_W];

      always @(posedge clk) begin
        if (rd_en) begin
          rd_bank_reg <= rd_bank;
        end
      end

      // PADDED WRITE ROW
      // Bits above WIDTH in the last column are written as zero with a clear mask.
      reg [ROW_W-1:0] wr_data_row;
      reg [ROW_W-1:0] wr_mask_row;

      always @(*) begin
        wr_data_row = {ROW_W{1'b0}};
        wr_mask_row = {ROW_W{1'b0}};
        wr_data_row[WIDTH-1:0] = wr_data;
        wr_mask_row[WIDTH-1:0] = wr_mask;
      end

      // MACRO ARRAY
      // Pad bits of the last column are never read.
      // verilator lint_off UNUSEDSIGNAL
      wire [ROW_W-1:0] bank_data[0:BANKS-1];
      wire [ROW_W-1:0] rd_row;
      // verilator lint_on UNUSEDSIGNAL

      genvar b;
      genvar c;
      for (b = 0; b < BANKS; b = b + 1) begin : bank
        wire bank_rd_en = rd_en && (rd_bank == b);
        wire bank_wr_en = wr_en && (wr_bank == b);

        for (c = 0; c < COLUMNS; c = c + 1) begin : column
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 regfile (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
                .rdata_out(bank_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_row[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wr_mask_row[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_64x64
            fakeregfile_64x64 regfile (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
                .rdata_out(bank_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_row[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wr_mask_row[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // READ MUX
      // A single bank still carries a one-bit select, so it is read directly.
      if (BANKS == 1) begin : g_one_bank
        assign rd_row = bank_data[0];
      end else begin : g_bank_mux
        assign rd_row = bank_data[rd_bank_reg];
      end
      assign rd_data = rd_row[WIDTH-1:0];

    end
  endgenerate

endmodule
