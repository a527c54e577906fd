module oarb_payload_miter #(
    parameter N = 16,
    parameter W = 58
) (
    input wire clk,
    input wire rst,
    input wire [N-1:0] req_hi,
    input wire [N-1:0] req_lo,
    input wire [N*W-1:0] payload,
    input wire [N*W-1:0] payload_other,
    input wire m_ready
);

  // IDLE SLOTS ONLY
  reg [N*W-1:0] payload_alt;
  integer k;
  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      payload_alt[k*W+:W] = (req_hi[k] || req_lo[k]) ? payload[k*W+:W] : payload_other[k*W+:W];
    end
  end

  // COPIES
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  wire [N-1:0] grant_a, grant_b;
  wire [N-1:0] held_a, held_b;
  wire m_valid_a, m_valid_b;
  wire m_hi_a, m_hi_b;
  wire [IDX_W-1:0] m_idx_a, m_idx_b;
  wire [W-1:0] m_data_a, m_data_b;

  mkh_trk_oarb #(
      .N(N),
      .W(W),
      .TWO_CLASS(1)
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

  mkh_trk_oarb #(
      .N(N),
      .W(W),
      .TWO_CLASS(1)
  ) b (
      .clk    (clk),
      .rst    (rst),
      .req_hi (req_hi),
      .req_lo (req_lo),
      .payload(payload_alt),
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
      assume (a.g_class[0].mask_reg == b.g_class[0].mask_reg);
      assume (a.g_class[0].step_reg == b.g_class[0].step_reg);
      assume (a.g_class[0].step_mask_reg == b.g_class[0].step_mask_reg);
      assume (a.g_class[1].mask_reg == b.g_class[1].mask_reg);
      assume (a.g_class[1].step_reg == b.g_class[1].step_reg);
      assume (a.g_class[1].step_mask_reg == b.g_class[1].step_mask_reg);
    end
  end

  // OUTPUTS MATCH
  always @(*) begin
    if (!first) begin
      assert ((grant_a == grant_b) && (held_a == held_b) && (m_valid_a == m_valid_b) &&
        (m_hi_a == m_hi_b) && (m_idx_a == m_idx_b) && (m_data_a == m_data_b));
    end
  end

endmodule
