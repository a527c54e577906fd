module oarb_one_class_miter #(
    parameter N = 16,
    parameter W = 8,
    parameter PICK_STAGE = 0
) (
    input wire clk,
    input wire rst,
    input wire [N-1:0] req_lo,
    input wire [N*W-1:0] payload,
    input wire m_ready
);

  // Every one-class instance ties its high requests to zero.
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  wire [N-1:0] req_hi = {N{1'b0}};

  // COPIES
  wire [N-1:0] grant_a, grant_b;
  wire [N-1:0] held_a, held_b;
  wire m_valid_a, m_valid_b;
  wire m_hi_a, m_hi_b;
  wire [IDX_W-1:0] m_idx_a, m_idx_b;
  wire [W-1:0] m_data_a, m_data_b;

  mkh_trk_oarb #(
      .N(N),
      .W(W),
      .TWO_CLASS(0),
      .PICK_STAGE(PICK_STAGE)
  ) a (
      .clk    (clk),
      .rst    (rst),
      .req_hi (req_hi),
      .req_lo (req_lo),
      .payload(payload),
      .grant  (grant_a),
      .held   (held_a),
      .m_valid(m_valid_a),
      .m_ready(m_ready),
      .m_hi   (m_hi_a),
      .m_idx  (m_idx_a),
      .m_data (m_data_a)
  );

  mkh_trk_oarb_m71 #(
      .N(N),
      .W(W),
      .TWO_CLASS(0),
      .PICK_STAGE(PICK_STAGE)
  ) b (
      .clk    (clk),
      .rst    (rst),
      .req_hi (req_hi),
      .req_lo (req_lo),
      .payload(payload),
      .grant  (grant_b),
      .held   (held_b),
      .m_valid(m_valid_b),
      .m_ready(m_ready),
      .m_hi   (m_hi_b),
      .m_idx  (m_idx_b),
      .m_data (m_data_b)
  );

  // RESET AND POWER-UP
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) begin
      assume (rst);
      assume (a.valid_reg == b.valid_reg);
      assume (a.hi_reg == b.hi_reg);
      assume (a.held_reg == b.held_reg);
      assume (a.idx_reg == b.idx_reg);
      assume (a.data_reg == b.data_reg);
      assume (a.pick_valid_reg == b.pick_valid_reg);
      assume (a.pick_reg == b.pick_reg);
    end
  end

  generate
    if (PICK_STAGE != 0) begin : g_lag
      always @(*) begin
        if (first) begin
          assume (a.g_lag_class[0].mask_reg == b.g_lag_class[0].mask_reg);
          assume (a.g_lag_class[0].step_reg == b.g_lag_class[0].step_reg);
        end
      end
    end else begin : g_step
      always @(*) begin
        if (first) begin
          assume (a.g_class[0].mask_reg == b.g_class[0].mask_reg);
          assume (a.g_class[0].step_reg == b.g_class[0].step_reg);
          assume (a.g_class[0].step_mask_reg == b.g_class[0].step_mask_reg);
        end
      end
    end
  endgenerate

  // OUTPUTS MATCH
  always @(*) begin
    if (!first) begin
      assert ((grant_a == grant_b) && (held_a == held_b) && (m_valid_a == m_valid_b) &&
        (m_hi_a == m_hi_b) && (m_idx_a == m_idx_b) && (m_data_a == m_data_b));
    end
  end

endmodule
