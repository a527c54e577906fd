module tb_sat_count;
  localparam int WIDTH = 16;
  localparam longint COUNT_MAX = (longint'(1) << WIDTH) - 1;
  localparam longint CYCLE_LIMIT = 2000000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg clear = 1'b0;
  reg hit = 1'b0;
  wire [WIDTH-1:0] count;

  mkh_sat_count #(
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .rst  (rst),
      .clear(clear),
      .hit  (hit),
      .count(count)
  );

  always #5 clk = ~clk;

  // REFERENCE COUNT
  longint expected;
  longint cycles;
  longint checks;
  longint saturated_hits;
  int errors;
  string test_name;
  int seed;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst) expected <= 0;
    else if (clear) expected <= hit ? 1 : 0;
    else if (hit) expected <= expected == COUNT_MAX ? COUNT_MAX : expected + 1;
    if (!rst && !clear && hit && expected == COUNT_MAX) saturated_hits <= saturated_hits + 1;
  end

  always @(negedge clk) begin
    if (count !== expected[WIDTH-1:0] || expected > COUNT_MAX) begin
      errors++;
      if (errors <= 10)
        $display("ERROR cycle %0d: count %0d, expected %0d", cycles, count, expected);
    end
    checks++;
  end

  // STIMULUS
  // drive one cycle from the falling edge
  task automatic drive(bit next_hit, bit next_clear = 1'b0, bit next_rst = 1'b0);
    @(negedge clk);
    hit = next_hit;
    clear = next_clear;
    rst = next_rst;
  endtask

  task automatic expect_count(longint value, string label);
    @(negedge clk);
    if (count !== value[WIDTH-1:0]) begin
      errors++;
      $display("ERROR %s: count %0d, expected %0d", label, count, value);
    end
  endtask

  // an event every cycle from zero to past saturation
  task automatic full_rate(int past);
    for (longint i = 0; i < COUNT_MAX + past; i++) drive(1'b1);
    drive(1'b0);
    expect_count(COUNT_MAX, "after an event every cycle past 0xFFFF");
  endtask

  // events with random gaps, and a clear now and then
  task automatic random_events(longint length, int hit_percent, int clear_per_million);
    for (longint i = 0; i < length; i++)
      drive($urandom_range(99, 0) < hit_percent, $urandom_range(999999, 0) < clear_per_million);
    drive(1'b0);
  endtask

  task automatic test_sat_count();
    // from reset at full rate, then a clear without an event and one with an event
    full_rate(300);
    drive(1'b0, 1'b1);
    drive(1'b0);
    expect_count(0, "clear at saturation");
    full_rate(3);
    drive(1'b1, 1'b1);
    drive(1'b0);
    expect_count(1, "clear with an event at saturation");

    // random gaps up to saturation and beyond, clears at random counts
    random_events(3 * COUNT_MAX, 60, 0);
    expect_count(COUNT_MAX, "after random events past 0xFFFF");
    random_events(400000, 50, 20);
    random_events(4000, 50, 2000);

    // a clear in the cycle of the last event below saturation and of the first past it
    drive(1'b0, 1'b1);
    for (longint i = 0; i < COUNT_MAX - 1; i++) drive(1'b1);
    drive(1'b1, 1'b1);
    drive(1'b0);
    expect_count(1, "clear with the event that would saturate");
    drive(1'b0, 1'b1);
    full_rate(1);
    drive(1'b1, 1'b1);
    drive(1'b0);
    expect_count(1, "clear with an event past saturation");

    // reset in mid-count and at saturation
    random_events(1000, 80, 0);
    drive(1'b1, 1'b0, 1'b1);
    drive(1'b0);
    expect_count(0, "reset in mid-count");
    full_rate(10);
    drive(1'b1, 1'b1, 1'b1);
    drive(1'b0);
    expect_count(0, "reset with a clear and an event at saturation");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sat_count";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles = 0;
    checks = 0;
    saturated_hits = 0;
    errors = 0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    case (test_name)
      "sat_count": test_sat_count();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    $display("%0d cycles, %0d checks, %0d events at saturation", cycles, checks, saturated_hits);
    if (saturated_hits == 0) begin
      errors++;
      $display("ERROR no event arrived at saturation");
    end
    if (errors != 0) begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1);
    end
    $display("TEST %s PASSED", test_name);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk)
    if (cycles > CYCLE_LIMIT) begin
      $display("TEST %s FAILED (watchdog)", test_name);
      $fatal(1);
    end

endmodule
