module mkh_amo_issue_sva #(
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
    err_take,
    err_push,
    err_valid_reg,
    s_res_valid
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire err_take;
  input wire err_push;
  input wire err_valid_reg;
  input wire s_res_valid;

  // ERROR REPLY
  // A waiting error reply leaves for the result queue before the next one is taken.
  a_err_kept :
  assert property (@(posedge clk) disable iff (rst) err_take |-> !err_valid_reg || err_push);

  // The error pick leaves a cycle without a result in the pipeline, so a reply waits
  // at most until that cycle.
  a_err_wait :
  assert property (@(posedge clk) disable iff (rst) $rose(err_valid_reg) |-> ##[0:2] err_push);

  c_err_behind_result :
  cover property (@(posedge clk) disable iff (rst) err_valid_reg && s_res_valid);

endmodule

bind mkh_amo_issue mkh_amo_issue_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_amo_issue_sva (
    .*
);
