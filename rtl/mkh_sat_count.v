// Saturating event count with a clearing write.
module mkh_sat_count #(
    parameter WIDTH = 16
) (
    clk,
    rst,
    clear,
    hit,
    count
);

  input wire clk;
  input wire rst;
  input wire clear;
  input wire hit;
  output wire [WIDTH-1:0] count;

  localparam [WIDTH-1:0] COUNT_MAX = {WIDTH{1'b1}};

  reg [WIDTH-1:0] count_reg;

  // A clearing write keeps the event of its own cycle, so the count reads one.
  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {WIDTH{1'b0}};
    end else if (clear) begin
      count_reg <= {{(WIDTH - 1) {1'b0}}, hit};
    end else if (hit && count_reg != COUNT_MAX) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign count = count_reg;

endmodule
