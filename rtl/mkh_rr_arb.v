// Round-robin arbiter, pointer moves past the winner when the grant is taken.
module mkh_rr_arb #(
    parameter N = 4
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire [        N-1:0] req,
    input  wire                 advance,
    output reg  [        N-1:0] grant,
    // A single requester gives the fixed index port a [-1:0] range.
    // verilator lint_off ASCRANGE
    output wire [$clog2(N)-1:0] grant_idx
    // verilator lint_on ASCRANGE
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  reg [N-1:0] mask_reg;  // requesters at or above the pointer
  reg [N-1:0] mask_next;
  wire [N-1:0] masked_req;
  wire [N-1:0] masked_below;
  wire [N-1:0] plain_below;
  wire any_masked = |masked_req;

  integer i;

  // PREFIX ORS
  // Each bit sees the OR of every bit below it, built in log2(N) levels so that
  // wide arbiters do not become one long chain.
  mkh_rr_arb_below #(
      .N(N)
  ) u_masked_below (
      .bits (masked_req),
      .below(masked_below)
  );

  mkh_rr_arb_below #(
      .N(N)
  ) u_plain_below (
      .bits (req),
      .below(plain_below)
  );

  // PICK
  // Requests at or above the pointer win first, and the plain request vector
  // covers the wrap-around.
  assign masked_req = req & mask_reg;

  always @(*) begin
    grant = any_masked ? (masked_req & ~masked_below) : (req & ~plain_below);
  end

  // INDEX
  reg [IDX_W-1:0] index;

  always @(*) begin
    index = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        index = index | i[IDX_W-1:0];
      end
    end
  end

  // A single requester still gets the two-bit [-1:0] index port, tied to zero.
  generate
    if (N > 1) begin : g_index
      assign grant_idx = index;
    end else begin : g_single
      assign grant_idx = 2'b00;
    end
  endgenerate

  // POINTER
  // The bits above the winner are the prefix OR that picked it, so the
  // pointer does not wait for a further prefix over the grant.
  always @(*) begin
    mask_next = mask_reg;
    if (advance && (|req)) begin
      mask_next = any_masked ? masked_below : plain_below;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
