module fix_entry_miter #(
    parameter NUM_CA   = 8,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 64,
    parameter NUM_WAYS = 4,
    parameter MAX_RD   = 14
) (
    clk,
    rst,
    alloc_me,
    alloc_link,
    alloc_opcode,
    alloc_src,
    alloc_txn,
    alloc_line,
    alloc_pred_valid,
    alloc_pred,
    alloc_stash_tgt,
    live_all,
    probe_line,
    vc_valid,
    vc_line,
    vc_trk,
    bw_set,
    set_wait_all,
    set_join,
    set_join_pred_valid,
    set_join_pred,
    res_set,
    res_me,
    res_kind,
    res_bounce,
    res_bounce_why,
    res_reply,
    res_grant,
    res_snoop,
    res_mem_rd,
    res_mem_wr,
    res_way_valid,
    res_way,
    resv_ready,
    rel_valid,
    rel_set,
    vic_done,
    snp_done_me,
    sum_data,
    sum_not_fwd,
    sum_evicting,
    ack_me,
    rspi_snp_me,
    rspi_src,
    rspi_state,
    rspi_txn,
    dati_wr_me,
    dati_snp_me,
    dati_src,
    dati_beat,
    dati_be_full,
    rd_done_me,
    rd_err,
    wr_done_me,
    dbuf_busy_me,
    top_grant,
    trsp_grant,
    trsp_held,
    cd_grant,
    cd_held,
    cd_fire,
    mreq_grant,
    mreq_held,
    rel_grant,
    sjob_grant,
    alloc_res,
    amo_iss_grant,
    amo_res_sent,
    amo_job_done,
    amo_drop
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire alloc_me;
  input wire alloc_link;
  input wire [REQ_OP_W-1:0] alloc_opcode;
  input wire [AGENT_W-1:0] alloc_src;
  input wire [TXN_W-1:0] alloc_txn;
  input wire [LINE_W-1:0] alloc_line;
  input wire alloc_pred_valid;
  input wire [TRK_W-1:0] alloc_pred;
  input wire [AGENT_W-1:0] alloc_stash_tgt;
  input wire [NUM_TRK-1:0] live_all;
  input wire [LINE_W-1:0] probe_line;
  input wire vc_valid;
  input wire [LINE_W-1:0] vc_line;
  input wire [TRK_W-1:0] vc_trk;
  input wire [SET_W-1:0] bw_set;
  input wire [NUM_TRK-1:0] set_wait_all;
  input wire set_join;
  input wire set_join_pred_valid;
  input wire [TRK_W-1:0] set_join_pred;
  input wire [SET_W-1:0] res_set;
  input wire res_me;
  input wire [DOP_W-1:0] res_kind;
  input wire res_bounce;
  input wire [BNC_W-1:0] res_bounce_why;
  input wire [RPL_W-1:0] res_reply;
  input wire [LST_W-1:0] res_grant;
  input wire res_snoop;
  input wire res_mem_rd;
  input wire res_mem_wr;
  input wire res_way_valid;
  input wire [WAY_W-1:0] res_way;
  input wire resv_ready;
  input wire rel_valid;
  input wire [SET_W-1:0] rel_set;
  input wire vic_done;
  input wire snp_done_me;
  input wire sum_data;
  input wire sum_not_fwd;
  input wire sum_evicting;
  input wire ack_me;
  input wire rspi_snp_me;
  input wire [AGENT_W-1:0] rspi_src;
  input wire [LST_W-1:0] rspi_state;
  input wire [TXN_W-1:0] rspi_txn;
  input wire dati_wr_me;
  input wire dati_snp_me;
  input wire [AGENT_W-1:0] dati_src;
  input wire dati_beat;
  input wire dati_be_full;
  input wire rd_done_me;
  input wire rd_err;
  input wire wr_done_me;
  input wire dbuf_busy_me;
  input wire top_grant;
  input wire trsp_grant;
  input wire trsp_held;
  input wire cd_grant;
  input wire cd_held;
  input wire cd_fire;
  input wire mreq_grant;
  input wire mreq_held;
  input wire rel_grant;
  input wire sjob_grant;
  input wire alloc_res;
  input wire amo_iss_grant;
  input wire amo_res_sent;
  input wire amo_job_done;
  input wire amo_drop;

  // COPIES
  wire amo_iss_req_orig;
  wire amo_iss_req_mut;
  wire amo_iss_err_orig;
  wire amo_iss_err_mut;
  wire amo_job_req_orig;
  wire amo_job_req_mut;
  wire [AJOB_W-1:0] amo_job_kind_orig;
  wire [AJOB_W-1:0] amo_job_kind_mut;
  wire amo_res_mode_orig;
  wire amo_res_mode_mut;
  wire [DOP_W-1:0] top_kind_orig;
  wire [DOP_W-1:0] top_kind_mut;
  wire [AGENT_W-1:0] cd_tgt_orig;
  wire [AGENT_W-1:0] cd_tgt_mut;
  wire [TXN_W-1:0] cd_txn_orig;
  wire [TXN_W-1:0] cd_txn_mut;
  wire [LST_W-1:0] cd_state_orig;
  wire [LST_W-1:0] cd_state_mut;
  wire sjob_req_orig;
  wire sjob_req_mut;
  wire [AGENT_W-1:0] stash_tgt_orig;
  wire [AGENT_W-1:0] stash_tgt_mut;
  wire probe_match_orig;
  wire probe_match_mut;
  wire vc_head_orig;
  wire vc_head_mut;
  wire [NUM_WAYS-1:0] bw_ways_orig;
  wire [NUM_WAYS-1:0] bw_ways_mut;
  wire top_fix_req_orig;
  wire top_fix_req_mut;
  wire top_lkp_req_orig;
  wire top_lkp_req_mut;
  wire [AGENT_W-1:0] top_agent_orig;
  wire [AGENT_W-1:0] top_agent_mut;
  wire trsp_req_orig;
  wire trsp_req_mut;
  wire [RSPO_OP_W-1:0] trsp_opcode_orig;
  wire [RSPO_OP_W-1:0] trsp_opcode_mut;
  wire cd_req_orig;
  wire cd_req_mut;
  wire [STS_W-1:0] cd_status_orig;
  wire [STS_W-1:0] cd_status_mut;
  wire mreq_req_orig;
  wire mreq_req_mut;
  wire mreq_write_orig;
  wire mreq_write_mut;
  wire mreq_partial_orig;
  wire mreq_partial_mut;
  wire rel_req_orig;
  wire rel_req_mut;
  wire busy_orig;
  wire busy_mut;
  wire live_orig;
  wire live_mut;
  wire chained_orig;
  wire chained_mut;
  wire lookup_pending_orig;
  wire lookup_pending_mut;
  wire has_succ_orig;
  wire has_succ_mut;
  wire [LINE_W-1:0] line_orig;
  wire [LINE_W-1:0] line_mut;
  wire [AGENT_W-1:0] src_orig;
  wire [AGENT_W-1:0] src_mut;
  wire [TXN_W-1:0] txn_orig;
  wire [TXN_W-1:0] txn_mut;
  wire [REQ_OP_W-1:0] opcode_orig;
  wire [REQ_OP_W-1:0] opcode_mut;
  wire [LST_W-1:0] grant_orig;
  wire [LST_W-1:0] grant_mut;
  wire set_wait_orig;
  wire set_wait_mut;
  wire set_join_me_orig;
  wire set_join_me_mut;
  wire set_head_match_orig;
  wire set_head_match_mut;
  wire set_tail_match_orig;
  wire set_tail_match_mut;

  mkh_trk_entry #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) orig (
      .*,
      .probe_match   (probe_match_orig),
      .vc_head       (vc_head_orig),
      .bw_ways       (bw_ways_orig),
      .top_fix_req   (top_fix_req_orig),
      .top_lkp_req   (top_lkp_req_orig),
      .top_agent     (top_agent_orig),
      .trsp_req      (trsp_req_orig),
      .trsp_opcode   (trsp_opcode_orig),
      .cd_req        (cd_req_orig),
      .cd_status     (cd_status_orig),
      .mreq_req      (mreq_req_orig),
      .mreq_write    (mreq_write_orig),
      .mreq_partial  (mreq_partial_orig),
      .rel_req       (rel_req_orig),
      .busy          (busy_orig),
      .live          (live_orig),
      .chained       (chained_orig),
      .lookup_pending(lookup_pending_orig),
      .has_succ      (has_succ_orig),
      .line          (line_orig),
      .src           (src_orig),
      .txn           (txn_orig),
      .opcode        (opcode_orig),
      .grant         (grant_orig),
      .set_wait      (set_wait_orig),
      .set_join_me   (set_join_me_orig),
      .set_head_match(set_head_match_orig),
      .set_tail_match(set_tail_match_orig),
      .amo_iss_req   (amo_iss_req_orig),
      .amo_iss_err   (amo_iss_err_orig),
      .amo_job_req   (amo_job_req_orig),
      .amo_job_kind  (amo_job_kind_orig),
      .amo_res_mode  (amo_res_mode_orig),
      .top_kind      (top_kind_orig),
      .cd_tgt        (cd_tgt_orig),
      .cd_txn        (cd_txn_orig),
      .cd_state      (cd_state_orig),
      .sjob_req      (sjob_req_orig),
      .stash_tgt     (stash_tgt_orig)
  );

  `MUTANT #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) mut (
      .*,
      .probe_match   (probe_match_mut),
      .vc_head       (vc_head_mut),
      .bw_ways       (bw_ways_mut),
      .top_fix_req   (top_fix_req_mut),
      .top_lkp_req   (top_lkp_req_mut),
      .top_agent     (top_agent_mut),
      .trsp_req      (trsp_req_mut),
      .trsp_opcode   (trsp_opcode_mut),
      .cd_req        (cd_req_mut),
      .cd_status     (cd_status_mut),
      .mreq_req      (mreq_req_mut),
      .mreq_write    (mreq_write_mut),
      .mreq_partial  (mreq_partial_mut),
      .rel_req       (rel_req_mut),
      .busy          (busy_mut),
      .live          (live_mut),
      .chained       (chained_mut),
      .lookup_pending(lookup_pending_mut),
      .has_succ      (has_succ_mut),
      .line          (line_mut),
      .src           (src_mut),
      .txn           (txn_mut),
      .opcode        (opcode_mut),
      .grant         (grant_mut),
      .set_wait      (set_wait_mut),
      .set_join_me   (set_join_me_mut),
      .set_head_match(set_head_match_mut),
      .set_tail_match(set_tail_match_mut),
      .amo_iss_req   (amo_iss_req_mut),
      .amo_iss_err   (amo_iss_err_mut),
      .amo_job_req   (amo_job_req_mut),
      .amo_job_kind  (amo_job_kind_mut),
      .amo_res_mode  (amo_res_mode_mut),
      .top_kind      (top_kind_mut),
      .cd_tgt        (cd_tgt_mut),
      .cd_txn        (cd_txn_mut),
      .cd_state      (cd_state_mut),
      .sjob_req      (sjob_req_mut),
      .stash_tgt     (stash_tgt_mut)
  );

  // RESET AND POWER-UP
  // Both copies power up in the same state, which is then reset in the first cycle.
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) begin
      assume (rst);
      assume (orig.busy_reg == mut.busy_reg);
      assume (orig.live_reg == mut.live_reg);
      assume (orig.line_reg == mut.line_reg);
      assume (orig.src_reg == mut.src_reg);
      assume (orig.txn_reg == mut.txn_reg);
      assume (orig.op_reg == mut.op_reg);
      assume (orig.chained_reg == mut.chained_reg);
      assume (orig.pred_reg == mut.pred_reg);
      assume (orig.has_succ_reg == mut.has_succ_reg);
      assume (orig.lk_pend_reg == mut.lk_pend_reg);
      assume (orig.lk_fly_reg == mut.lk_fly_reg);
      assume (orig.bnc_reg == mut.bnc_reg);
      assume (orig.bnc_why_reg == mut.bnc_why_reg);
      assume (orig.set_rel_reg == mut.set_rel_reg);
      assume (orig.vic_done_reg == mut.vic_done_reg);
      assume (orig.rpl_reg == mut.rpl_reg);
      assume (orig.grant_reg == mut.grant_reg);
      assume (orig.snp_exp_reg == mut.snp_exp_reg);
      assume (orig.rd_exp_reg == mut.rd_exp_reg);
      assume (orig.wr_exp_reg == mut.wr_exp_reg);
      assume (orig.way_hold_reg == mut.way_hold_reg);
      assume (orig.way_oh_reg == mut.way_oh_reg);
      assume (orig.beat0_reg == mut.beat0_reg);
      assume (orig.beat1_reg == mut.beat1_reg);
      assume (orig.snp_seen_reg == mut.snp_seen_reg);
      assume (orig.snp_src_reg == mut.snp_src_reg);
      assume (orig.rd_seen_reg == mut.rd_seen_reg);
      assume (orig.rd_err_reg == mut.rd_err_reg);
      assume (orig.wr_seen_reg == mut.wr_seen_reg);
      assume (orig.ack_seen_reg == mut.ack_seen_reg);
      assume (orig.dbid_sent_reg == mut.dbid_sent_reg);
      assume (orig.rsp_sent_reg == mut.rsp_sent_reg);
      assume (orig.cd_sent_reg == mut.cd_sent_reg);
      assume (orig.rd_sent_reg == mut.rd_sent_reg);
      assume (orig.wr_sent_reg == mut.wr_sent_reg);
      assume (orig.fix_fly_reg == mut.fix_fly_reg);
      assume (orig.fix_which_reg == mut.fix_which_reg);
      assume (orig.fix_ev_sent_reg == mut.fix_ev_sent_reg);
      assume (orig.fix_ev_done_reg == mut.fix_ev_done_reg);
      assume (orig.fix_err_sent_reg == mut.fix_err_sent_reg);
      assume (orig.fix_err_done_reg == mut.fix_err_done_reg);
      assume (orig.rel_pend_reg == mut.rel_pend_reg);
      assume (orig.cd_guard_reg == mut.cd_guard_reg);
      assume (orig.u_stash.tgt_reg == mut.u_stash.tgt_reg);
      assume (orig.u_stash.txn_reg == mut.u_stash.txn_reg);
      assume (orig.u_stash.full0_reg == mut.u_stash.full0_reg);
      assume (orig.u_stash.full1_reg == mut.u_stash.full1_reg);
      assume (orig.u_stash.dirty_reg == mut.u_stash.dirty_reg);
      assume (orig.u_stash.job_sent_reg == mut.u_stash.job_sent_reg);
      assume (orig.u_stash.ans_reg == mut.u_stash.ans_reg);
      assume (orig.u_stash.accept_reg == mut.u_stash.accept_reg);
      assume (orig.u_stash.pass_sent_reg == mut.u_stash.pass_sent_reg);
      assume (orig.u_stash.pass_done_reg == mut.u_stash.pass_done_reg);
    end
  end

  // ENVIRONMENT
  // A fix-up result (a remove, or the clear of an atomic after a fill read
  // error) returns only for the pass in flight, which the directory answers
  // once and the tracker routes back to the entry that issued it. Sources:
  // "Manukau-HN interface", Far atomics, and "Manukau-HN architecture",
  // Lookup results and Far-atomic engine. dir_env.sby proves the directory
  // side. The atomic ports stay free, because no assumption on them is needed.
  // A stash pass is a fix-up request of its own kind, with its own result.
  wire fix_issue = top_grant && top_fix_req_orig
      && ((top_kind_orig == DOP_REMOVE) || (top_kind_orig == DOP_CLEAR));
  wire fix_result = res_me && ((res_kind == DOP_REMOVE) || (res_kind == DOP_CLEAR));
  reg fix_in_flight = 1'b0;

  always @(posedge clk) begin
    if (rst || alloc_me) fix_in_flight <= 1'b0;
    else if (fix_issue) fix_in_flight <= 1'b1;
    else if (fix_result) fix_in_flight <= 1'b0;
  end

  always @(*) begin
    if (fix_result) assume (fix_in_flight);
  end

  // OUTPUTS MATCH
  // The tracker reads an entry's directory-op agent only while that entry
  // requests, so top_agent is compared only then. oarb_payload.sby proves the
  // arbiter side.
  wire top_requested = top_fix_req_orig || top_lkp_req_orig;

  always @(*) begin
    if (!first) begin
      assert ((probe_match_orig == probe_match_mut) &&
        (vc_head_orig == vc_head_mut) &&
        (bw_ways_orig == bw_ways_mut) &&
        (top_fix_req_orig == top_fix_req_mut) &&
        (top_lkp_req_orig == top_lkp_req_mut) &&
        (trsp_req_orig == trsp_req_mut) &&
        (trsp_opcode_orig == trsp_opcode_mut) &&
        (cd_req_orig == cd_req_mut) &&
        (cd_status_orig == cd_status_mut) &&
        (mreq_req_orig == mreq_req_mut) &&
        (mreq_write_orig == mreq_write_mut) &&
        (mreq_partial_orig == mreq_partial_mut) &&
        (rel_req_orig == rel_req_mut) &&
        (busy_orig == busy_mut) &&
        (live_orig == live_mut) &&
        (chained_orig == chained_mut) &&
        (lookup_pending_orig == lookup_pending_mut) &&
        (has_succ_orig == has_succ_mut) &&
        (line_orig == line_mut) &&
        (src_orig == src_mut) &&
        (txn_orig == txn_mut) &&
        (opcode_orig == opcode_mut) &&
        (grant_orig == grant_mut) &&
        (set_wait_orig == set_wait_mut) &&
        (set_join_me_orig == set_join_me_mut) &&
        (set_head_match_orig == set_head_match_mut) &&
        (set_tail_match_orig == set_tail_match_mut) &&
        (amo_iss_req_orig == amo_iss_req_mut) &&
        (amo_iss_err_orig == amo_iss_err_mut) &&
        (amo_job_req_orig == amo_job_req_mut) &&
        (amo_job_kind_orig == amo_job_kind_mut) &&
        (amo_res_mode_orig == amo_res_mode_mut) &&
        (top_kind_orig == top_kind_mut) &&
        (cd_tgt_orig == cd_tgt_mut) &&
        (cd_txn_orig == cd_txn_mut) &&
        (cd_state_orig == cd_state_mut) &&
        (sjob_req_orig == sjob_req_mut) &&
        (stash_tgt_orig == stash_tgt_mut));
      if (top_requested) assert (top_agent_orig == top_agent_mut);
`ifdef STRICT_TOP_AGENT
      assert (top_agent_orig == top_agent_mut);
`endif
    end
  end

endmodule
