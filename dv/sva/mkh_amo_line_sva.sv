module mkh_amo_line_sva #(
    parameter NUM_CA   = 64,
    parameter NUM_IO   = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK  = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD   = 48
) (
    clk,
    rst,
    live,
    chained,
    line,
    amo_iss_grant
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] live;
  input wire [NUM_TRK-1:0] chained;
  input wire [NUM_TRK*LINE_W-1:0] line;
  input wire [NUM_TRK-1:0] amo_iss_grant;

  // INVARIANT 3 FOR RESIDENT-LINE ATOMICS
  // When an atomic issues, every other live tracker of its line, victims
  // included, waits in the line's chain. The vectors are passed as arguments
  // so the check sees their sampled values.
  function automatic bit alone_on_line(input bit [NUM_TRK-1:0] grant_v, input bit [NUM_TRK-1:0] live_v,
                                       input bit [NUM_TRK-1:0] chained_v,
                                       input bit [NUM_TRK*LINE_W-1:0] line_v);
    int t;
    t = 0;
    for (int g = 0; g < NUM_TRK; g++) if (grant_v[g]) t = g;
    alone_on_line = 1'b1;
    for (int u = 0; u < NUM_TRK; u++)
      if ((u != t) && live_v[u] && !chained_v[u] && (line_v[u*LINE_W+:LINE_W] == line_v[t*LINE_W+:LINE_W]))
        alone_on_line = 1'b0;
  endfunction

  a_one_issue :
  assert property (@(posedge clk) disable iff (rst) $onehot0(amo_iss_grant));
  a_one_active_tracker :
  assert property (@(posedge clk) disable iff (rst)
      (amo_iss_grant != 0) |-> alone_on_line(amo_iss_grant, live, chained, line));

endmodule

bind mkh_trk mkh_amo_line_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_amo_line_sva (
    .*
);
