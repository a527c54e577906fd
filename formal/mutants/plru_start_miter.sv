module plru_start_miter #(
    parameter NUM_WAYS = 16
) (
    input wire [NUM_WAYS-2:0] bits,
    input wire [NUM_WAYS-1:0] avail,
    input wire [$clog2(NUM_WAYS)-1:0] touch_way
);

  localparam WAY_W = $clog2(NUM_WAYS);

  // COPIES
  wire [WAY_W-1:0] victim_a, victim_b;
  wire valid_a, valid_b;
  wire [NUM_WAYS-2:0] touch_a, touch_b;

  mkh_plru #(
      .NUM_WAYS(NUM_WAYS)
  ) a (
      .bits        (bits),
      .avail       (avail),
      .touch_way   (touch_way),
      .victim_way  (victim_a),
      .victim_valid(valid_a),
      .touch_bits  (touch_a)
  );

  mkh_plru_m81 #(
      .NUM_WAYS(NUM_WAYS)
  ) b (
      .bits        (bits),
      .avail       (avail),
      .touch_way   (touch_way),
      .victim_way  (victim_b),
      .victim_valid(valid_b),
      .touch_bits  (touch_b)
  );

  // OUTPUTS MATCH
  always @(*) begin
    assert ((victim_a == victim_b) && (valid_a == valid_b) && (touch_a == touch_b));
  end

endmodule
