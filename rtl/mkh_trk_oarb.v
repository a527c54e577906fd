// Registered round-robin output stage shared by the tracker request streams.
module mkh_trk_oarb #(
    parameter N = 64,
    parameter W = 8,
    parameter TWO_CLASS = 0
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [                        N-1:0] req_hi,
    input  wire [                        N-1:0] req_lo,
    input  wire [                      N*W-1:0] payload,
    output wire [                        N-1:0] grant,
    output wire [                        N-1:0] held,
    output wire                                 m_valid,
    input  wire                                 m_ready,
    output wire                                 m_hi,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] m_idx,
    output wire [                        W-1:0] m_data
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  reg valid_reg;
  reg hi_reg;
  reg [N-1:0] held_reg;
  reg [IDX_W-1:0] idx_reg;
  reg [W-1:0] data_reg;

  wire [N-1:0] grant_hi;
  wire [N-1:0] grant_lo;
  wire [IDX_W-1:0] idx_hi;
  wire [IDX_W-1:0] idx_lo;
  wire any_hi = |req_hi;
  wire any_lo = |req_lo;
  wire load = (any_hi || any_lo) && (!valid_reg || m_ready);

  // ARBITERS
  // Both classes arbitrate in parallel and the high class is picked after,
  // which keeps the request OR off the arbiter path.
  mkh_rr_arb #(
      .N(N)
  ) u_arb_lo (
      .clk      (clk),
      .rst      (rst),
      .req      (req_lo),
      .advance  (load && !any_hi),
      .grant    (grant_lo),
      .grant_idx(idx_lo)
  );

  generate
    if (TWO_CLASS != 0) begin : g_hi
      mkh_rr_arb #(
          .N(N)
      ) u_arb_hi (
          .clk      (clk),
          .rst      (rst),
          .req      (req_hi),
          .advance  (load && any_hi),
          .grant    (grant_hi),
          .grant_idx(idx_hi)
      );
    end else begin : g_no_hi
      assign grant_hi = {N{1'b0}};
      assign idx_hi   = {IDX_W{1'b0}};
    end
  endgenerate

  wire [N-1:0] pick = any_hi ? grant_hi : grant_lo;
  wire [IDX_W-1:0] pick_idx = any_hi ? idx_hi : idx_lo;

  // PAYLOAD SELECT
  reg [W-1:0] data_next;
  integer i;

  always @(*) begin
    data_next = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      data_next = data_next | (payload[i*W+:W] & {W{pick[i]}});
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      held_reg  <= {N{1'b0}};
    end else if (load) begin
      valid_reg <= 1'b1;
      held_reg  <= pick;
    end else if (m_ready) begin
      valid_reg <= 1'b0;
      held_reg  <= {N{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (load) begin
      hi_reg   <= any_hi;
      idx_reg  <= pick_idx;
      data_reg <= data_next;
    end
  end

  assign grant   = pick & {N{load}};
  assign held    = held_reg;
  assign m_valid = valid_reg;
  assign m_hi    = hi_reg;
  assign m_idx   = idx_reg;
  assign m_data  = data_reg;

endmodule
