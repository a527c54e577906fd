module m18_victim_miter #(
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
    vc_valid,
    vc_sel,
    vc_line,
    vc_state,
    vc_shr,
    vc_link,
    alloc_link,
    probe_line,
    snp_done,
    snp_sum_data,
    wr_done,
    dbuf_busy,
    m_tjob_ready,
    mreq_grant,
    mreq_held,
    amo_job_done
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire vc_valid;
  input wire [NUM_VIC-1:0] vc_sel;
  input wire [LINE_W-1:0] vc_line;
  input wire [STATE_W-1:0] vc_state;
  input wire [SHR_W-1:0] vc_shr;
  input wire vc_link;
  input wire [NUM_VIC-1:0] alloc_link;
  input wire [LINE_W-1:0] probe_line;
  input wire [NUM_VIC-1:0] snp_done;
  input wire [NUM_VIC-1:0] snp_sum_data;
  input wire [NUM_VIC-1:0] wr_done;
  input wire [NUM_VIC-1:0] dbuf_busy;
  input wire m_tjob_ready;
  input wire [NUM_VIC-1:0] mreq_grant;
  input wire [NUM_VIC-1:0] mreq_held;
  input wire [NUM_VIC-1:0] amo_job_done;

  // COPIES
  wire [NUM_VIC-1:0] probe_match_orig;
  wire [NUM_VIC-1:0] probe_match_mut;
  wire m_tjob_valid_orig;
  wire m_tjob_valid_mut;
  wire [TRK_W-1:0] m_tjob_trk_orig;
  wire [TRK_W-1:0] m_tjob_trk_mut;
  wire [SNP_OP_W-1:0] m_tjob_opcode_orig;
  wire [SNP_OP_W-1:0] m_tjob_opcode_mut;
  wire [LINE_W-1:0] m_tjob_line_orig;
  wire [LINE_W-1:0] m_tjob_line_mut;
  wire m_tjob_mode_orig;
  wire m_tjob_mode_mut;
  wire [SHR_W-1:0] m_tjob_list_orig;
  wire [SHR_W-1:0] m_tjob_list_mut;
  wire m_tjob_excl_valid_orig;
  wire m_tjob_excl_valid_mut;
  wire [AGENT_W-1:0] m_tjob_excl_orig;
  wire [AGENT_W-1:0] m_tjob_excl_mut;
  wire [AGENT_W-1:0] m_tjob_fwd_id_orig;
  wire [AGENT_W-1:0] m_tjob_fwd_id_mut;
  wire [TXN_W-1:0] m_tjob_fwd_txn_orig;
  wire [TXN_W-1:0] m_tjob_fwd_txn_mut;
  wire [NUM_VIC-1:0] mreq_req_orig;
  wire [NUM_VIC-1:0] mreq_req_mut;
  wire [NUM_VIC-1:0] amo_job_req_orig;
  wire [NUM_VIC-1:0] amo_job_req_mut;
  wire [NUM_VIC-1:0] vic_free_orig;
  wire [NUM_VIC-1:0] vic_free_mut;
  wire [NUM_VIC-1:0] vic_live_orig;
  wire [NUM_VIC-1:0] vic_live_mut;
  wire [NUM_VIC*LINE_W-1:0] vic_line_orig;
  wire [NUM_VIC*LINE_W-1:0] vic_line_mut;
  wire [NUM_VIC-1:0] vic_has_succ_orig;
  wire [NUM_VIC-1:0] vic_has_succ_mut;
  wire [NUM_VIC-1:0] vic_done_orig;
  wire [NUM_VIC-1:0] vic_done_mut;

  mkh_victim_eng #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) orig (
      .*,
      .probe_match      (probe_match_orig),
      .m_tjob_valid     (m_tjob_valid_orig),
      .m_tjob_trk       (m_tjob_trk_orig),
      .m_tjob_opcode    (m_tjob_opcode_orig),
      .m_tjob_line      (m_tjob_line_orig),
      .m_tjob_mode      (m_tjob_mode_orig),
      .m_tjob_list      (m_tjob_list_orig),
      .m_tjob_excl_valid(m_tjob_excl_valid_orig),
      .m_tjob_excl      (m_tjob_excl_orig),
      .m_tjob_fwd_id    (m_tjob_fwd_id_orig),
      .m_tjob_fwd_txn   (m_tjob_fwd_txn_orig),
      .mreq_req         (mreq_req_orig),
      .vic_free         (vic_free_orig),
      .amo_job_req      (amo_job_req_orig),
      .amo_job_done     (amo_job_done),
      .vic_live         (vic_live_orig),
      .vic_line         (vic_line_orig),
      .vic_has_succ     (vic_has_succ_orig),
      .vic_done         (vic_done_orig)
  );

  mkh_victim_eng_m18 #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) mut (
      .*,
      .probe_match      (probe_match_mut),
      .m_tjob_valid     (m_tjob_valid_mut),
      .m_tjob_trk       (m_tjob_trk_mut),
      .m_tjob_opcode    (m_tjob_opcode_mut),
      .m_tjob_line      (m_tjob_line_mut),
      .m_tjob_mode      (m_tjob_mode_mut),
      .m_tjob_list      (m_tjob_list_mut),
      .m_tjob_excl_valid(m_tjob_excl_valid_mut),
      .m_tjob_excl      (m_tjob_excl_mut),
      .m_tjob_fwd_id    (m_tjob_fwd_id_mut),
      .m_tjob_fwd_txn   (m_tjob_fwd_txn_mut),
      .mreq_req         (mreq_req_mut),
      .vic_free         (vic_free_mut),
      .amo_job_req      (amo_job_req_mut),
      .amo_job_done     (amo_job_done),
      .vic_live         (vic_live_mut),
      .vic_line         (vic_line_mut),
      .vic_has_succ     (vic_has_succ_mut),
      .vic_done         (vic_done_mut)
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
      assume (orig.has_succ_reg == mut.has_succ_reg);
      assume (orig.job_need_reg == mut.job_need_reg);
      assume (orig.job_sent_reg == mut.job_sent_reg);
      assume (orig.snp_seen_reg == mut.snp_seen_reg);
      assume (orig.wr_sent_reg == mut.wr_sent_reg);
      assume (orig.wr_seen_reg == mut.wr_seen_reg);
      assume (orig.line_reg == mut.line_reg);
      assume (orig.state_reg == mut.state_reg);
      assume (orig.shr_reg == mut.shr_reg);
      assume (orig.u_job.valid_reg == mut.u_job.valid_reg);
      assume (orig.u_job.hi_reg == mut.u_job.hi_reg);
      assume (orig.u_job.held_reg == mut.u_job.held_reg);
      assume (orig.u_job.idx_reg == mut.u_job.idx_reg);
      assume (orig.u_job.data_reg == mut.u_job.data_reg);
      assume (orig.u_job.g_class[0].mask_reg == mut.u_job.g_class[0].mask_reg);
      assume (orig.u_job.g_class[0].step_reg == mut.u_job.g_class[0].step_reg);
      assume (orig.u_job.g_class[0].step_mask_reg == mut.u_job.g_class[0].step_mask_reg);
    end
  end

  // ENVIRONMENT
  // The directory never hands over a pointer-mode victim without a listed sharer
  // (checked on mkh_dir by dir_env.sby, task ptr_slot).
  reg vc_any_slot;
  integer s;
  always @(*) begin
    vc_any_slot = 1'b0;
    for (s = 0; s < NUM_PTRS; s = s + 1) vc_any_slot = vc_any_slot | vc_shr[s*SLOT_W+SLOT_VALID_BIT];
  end

  always @(*) begin
    if (vc_valid && vc_state == DIR_PTR) assume (vc_any_slot);
  end

  // OUTPUTS MATCH
  always @(*) begin
    if (!first) begin
      assert ((probe_match_orig == probe_match_mut) &&
        (m_tjob_valid_orig == m_tjob_valid_mut) &&
        (m_tjob_trk_orig == m_tjob_trk_mut) &&
        (m_tjob_opcode_orig == m_tjob_opcode_mut) &&
        (m_tjob_line_orig == m_tjob_line_mut) &&
        (m_tjob_mode_orig == m_tjob_mode_mut) &&
        (m_tjob_list_orig == m_tjob_list_mut) &&
        (m_tjob_excl_valid_orig == m_tjob_excl_valid_mut) &&
        (m_tjob_excl_orig == m_tjob_excl_mut) &&
        (m_tjob_fwd_id_orig == m_tjob_fwd_id_mut) &&
        (m_tjob_fwd_txn_orig == m_tjob_fwd_txn_mut) &&
        (mreq_req_orig == mreq_req_mut) &&
        (vic_free_orig == vic_free_mut) &&
        (amo_job_req_orig == amo_job_req_mut) &&
        (vic_live_orig == vic_live_mut) &&
        (vic_line_orig == vic_line_mut) &&
        (vic_has_succ_orig == vic_has_succ_mut) &&
        (vic_done_orig == vic_done_mut));
    end
  end

endmodule
