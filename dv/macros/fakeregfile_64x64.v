// Simulation model of the ASAP7 fakeregfile_64x64 register file, 1R1W with a bit write mask.
module fakeregfile_64x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam WORDS = 64;
  localparam BITS = 64;
  localparam ADDR_W = 6;

  input wire rclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output reg [BITS-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [BITS-1:0] wdata_in;
  input wire [BITS-1:0] wmask_in;

  reg [BITS-1:0] mem[0:WORDS-1];

  // WRITE
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // Data is taken at the read clock edge from the contents before any write
  // made at the same edge, and held until the next enabled read.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
