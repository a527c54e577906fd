module mkh_sat_count_sva #(
    parameter WIDTH = 16
) (
    input wire             clk,
    input wire             rst,
    input wire             clear,
    input wire             hit,
    input wire [WIDTH-1:0] count
);

  localparam [WIDTH-1:0] COUNT_MAX = {WIDTH{1'b1}};

  // COUNTING
  a_clear_keeps_hit :
  assert property (@(posedge clk) disable iff (rst) clear |=> count == WIDTH'($past(hit)));

  a_step :
  assert property (@(posedge clk) disable iff (rst) !clear && hit && count != COUNT_MAX |=>
      count == $past(count) + 1'b1);

  a_saturate :
  assert property (@(posedge clk) disable iff (rst) !clear && count == COUNT_MAX |=>
      count == COUNT_MAX);

  a_still :
  assert property (@(posedge clk) disable iff (rst) !clear && !hit |=> $stable(count));

  a_zero_after_reset :
  assert property (@(posedge clk) rst |=> count == {WIDTH{1'b0}});

  // COVER
  c_saturated_hit :
  cover property (@(posedge clk) disable iff (rst) !clear && hit && count == COUNT_MAX);

  c_clear_with_hit :
  cover property (@(posedge clk) disable iff (rst) clear && hit);

endmodule

bind mkh_sat_count mkh_sat_count_sva #(
    .WIDTH(WIDTH)
) u_mkh_sat_count_sva (
    .clk  (clk),
    .rst  (rst),
    .clear(clear),
    .hit  (hit),
    .count(count)
);
