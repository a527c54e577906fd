module arb_reset_miter #(
    parameter N = 3
) (
    input wire clk,
    input wire rst,
    input wire [N-1:0] req,
    input wire advance
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  // COPIES
  wire [N-1:0] grant_a, grant_b;
  wire [IDX_W-1:0] idx_a, idx_b;

  mkh_rr_arb #(
      .N(N)
  ) a (
      .clk      (clk),
      .rst      (rst),
      .req      (req),
      .advance  (advance),
      .grant    (grant_a),
      .grant_idx(idx_a)
  );

  mkh_rr_arb_m85 #(
      .N(N)
  ) b (
      .clk      (clk),
      .rst      (rst),
      .req      (req),
      .advance  (advance),
      .grant    (grant_b),
      .grant_idx(idx_b)
  );

  // RESET FIRST
  // The pointers start unknown and differ only in their reset value, so the
  // outputs are compared from the cycle after the first reset.
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (rst);
  end

  // OUTPUTS MATCH
  always @(*) begin
    if (!first) assert ((grant_a == grant_b) && (idx_a == idx_b));
  end

endmodule
