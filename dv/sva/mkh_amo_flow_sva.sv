module mkh_amo_flow_sva #(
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
    alloc_me,
    live_reg,
    chained_reg,
    pred_live,
    beat0_reg,
    beat1_reg,
    top_lkp_req,
    amo_res_mode,
    amo_iss_req,
    amo_iss_err,
    amo_iss_grant,
    amo_res_sent,
    amo_job_req,
    amo_job_kind,
    amo_job_done
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire alloc_me;
  input wire live_reg;
  input wire chained_reg;
  input wire pred_live;
  input wire beat0_reg;
  input wire beat1_reg;
  input wire top_lkp_req;
  input wire amo_res_mode;
  input wire amo_iss_req;
  input wire amo_iss_err;  // the error reply of a failed fill
  input wire amo_iss_grant;
  input wire amo_res_sent;
  input wire amo_job_req;
  input wire [AJOB_W-1:0] amo_job_kind;
  input wire amo_job_done;

  // QUEUED ATOMICS
  // An atomic queued on a resident line never looks its line up.
  a_queued_no_lookup :
  assert property (@(posedge clk) disable iff (rst) amo_res_mode |-> !top_lkp_req);
  a_queued_issue_at_head :
  assert property (@(posedge clk) disable iff (rst)
      amo_iss_grant && amo_res_mode |-> live_reg && (!chained_reg || !pred_live));

  // ISSUE
  a_issue_requested :
  assert property (@(posedge clk) disable iff (rst) amo_iss_grant |-> amo_iss_req || amo_iss_err);
  a_issue_with_operand :
  assert property (@(posedge clk) disable iff (rst) amo_iss_grant && amo_iss_req |-> beat0_reg || beat1_reg);
  a_issue_drops_request :
  assert property (@(posedge clk) disable iff (rst)
      amo_iss_grant && !alloc_me |=> !amo_iss_req && !amo_iss_err);

  // JOB REQUEST HANDSHAKE
  a_job_hold :
  assert property (@(posedge clk) disable iff (rst)
      amo_job_req && !amo_job_done && !alloc_me |=> amo_job_req && $stable(amo_job_kind));
  a_job_done_requested :
  assert property (@(posedge clk) disable iff (rst) amo_job_done |-> amo_job_req);

endmodule

bind mkh_trk_entry mkh_amo_flow_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_amo_flow_sva (
    .*
);
