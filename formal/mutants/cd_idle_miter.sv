module cd_idle_miter #(
    parameter N = 16,
    parameter W = 16,
    parameter IDLE = 2
) (
    input wire clk,
    input wire rst,
    input wire [N-1:0] req_lo,
    input wire [N*W-1:0] payload,
    input wire [IDLE*W-1:0] idle_other,
    input wire m_ready
);

  // VICTIM SLOTS NEVER REQUEST
  // The tracker ties the CompData requests of its victim slots, the top IDLE
  // slots, to zero. Copy b sees any payload in those slots.
  wire [N-1:0] req_used = {{IDLE{1'b0}}, req_lo[N-IDLE-1:0]};
  wire [N*W-1:0] payload_alt = {idle_other, payload[(N-IDLE)*W-1:0]};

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
      .TWO_CLASS(0),
      .PICK_STAGE(1)
  ) a (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({N{1'b0}}),
      .req_lo (req_used),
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
      .TWO_CLASS(0),
      .PICK_STAGE(1)
  ) b (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({N{1'b0}}),
      .req_lo (req_used),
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
      assume (a.pick_valid_reg == b.pick_valid_reg);
      assume (a.pick_reg == b.pick_reg);
      assume (a.g_lag_class[0].mask_reg == b.g_lag_class[0].mask_reg);
      assume (a.g_lag_class[0].step_reg == b.g_lag_class[0].step_reg);
    end
  end

  // OUTPUTS MATCH
  // The data register is not reset and may load an idle slot's payload under a
  // pick register that powers up with those bits set, so index and data are
  // compared only while valid. The data buffer's queue takes them only then.
  always @(*) begin
    if (!first) begin
      assert ((grant_a == grant_b) && (held_a == held_b) && (m_valid_a == m_valid_b));
      if (m_valid_a) begin
        assert ((m_hi_a == m_hi_b) && (m_idx_a == m_idx_b) && (m_data_a == m_data_b));
      end
    end
  end

endmodule
