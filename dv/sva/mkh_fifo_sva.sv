module mkh_fifo_sva #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire [          WIDTH-1:0] s_data,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [          WIDTH-1:0] m_data,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // FILL LEVEL
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (rst) s_ready == (!rst && count != DEPTH));

  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (rst) m_valid == (!rst && count != 0));

  a_count_up :
  assert property (@(posedge clk) disable iff (rst) push && !pop |=> count == $past(count) + 1);

  a_count_down :
  assert property (@(posedge clk) disable iff (rst) pop && !push |=> count == $past(count) - 1);

  a_count_hold :
  assert property (@(posedge clk) disable iff (rst) push == pop |=> count == $past(count));

  // HANDSHAKES
  // A producer that finds the FIFO full holds its flit. Units that reserve
  // space instead of looking at s_ready fail here on an overflow.
  a_push_hold :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));

  a_head_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // RESET
  a_idle_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready && !m_valid);

  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> count == 0);

endmodule

bind mkh_fifo mkh_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mkh_fifo_sva (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
