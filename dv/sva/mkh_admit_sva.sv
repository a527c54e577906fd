module mkh_admit_sva #(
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
    init_done,
    cfg_low_weight,
    cfg_high_reserve,
    cfg_stash_en,
    s_areq_valid,
    s_areq_ready,
    s_areq_opcode,
    s_areq_src,
    s_areq_txn,
    s_areq_addr,
    s_areq_qos,
    s_areq_granted,
    s_areq_stash_tgt,
    probe_hit,
    trk_free,
    alloc_valid,
    alloc_trk,
    alloc_opcode,
    alloc_stash_tgt,
    alloc_pred_valid,
    m_aop_valid,
    m_aop_ready,
    m_aop_kind,
    m_aop_trk,
    m_aop_opcode,
    m_aop_line,
    m_aop_agent,
    m_aop_txn,
    ecomp_release,
    m_arsp_valid,
    m_arsp_ready,
    m_arsp_opcode,
    m_arsp_tgt,
    m_arsp_txn,
    m_arsp_status,
    m_arsp_qos,
    aerr_valid,
    aerr_code,
    req_fire,
    take_error,
    take_evict,
    take_alloc,
    take_retry,
    take_resv,
    take_lookup,
    free_found,
    avail_neg,
    resv_high,
    resv_low,
    ecomp_used_reg,
    retry_overflow,
    pend_any_high,
    pend_any_low,
    commit_high,
    commit_low,
    force_low,
    arsp_push_valid,
    arsp_push_ready
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire [QOS_WEIGHT_W-1:0] cfg_low_weight;
  input wire [TRK_W-1:0] cfg_high_reserve;
  input wire cfg_stash_en;
  input wire s_areq_valid;
  input wire s_areq_ready;
  input wire [REQ_OP_W-1:0] s_areq_opcode;
  input wire [AGENT_W-1:0] s_areq_src;
  input wire [TXN_W-1:0] s_areq_txn;
  input wire [ADDR_W-1:0] s_areq_addr;
  input wire s_areq_qos;
  input wire s_areq_granted;
  input wire [AGENT_W-1:0] s_areq_stash_tgt;
  input wire probe_hit;
  input wire [NUM_TRK-1:0] trk_free;
  input wire alloc_valid;
  input wire [TRK_W-1:0] alloc_trk;
  input wire [REQ_OP_W-1:0] alloc_opcode;
  input wire [AGENT_W-1:0] alloc_stash_tgt;
  input wire alloc_pred_valid;
  input wire m_aop_valid;
  input wire m_aop_ready;
  input wire [DOP_W-1:0] m_aop_kind;
  input wire [TRK_W-1:0] m_aop_trk;
  input wire [REQ_OP_W-1:0] m_aop_opcode;
  input wire [LINE_W-1:0] m_aop_line;
  input wire [AGENT_W-1:0] m_aop_agent;
  input wire [TXN_W-1:0] m_aop_txn;
  input wire ecomp_release;
  input wire m_arsp_valid;
  input wire m_arsp_ready;
  input wire [RSPO_OP_W-1:0] m_arsp_opcode;
  input wire [AGENT_W-1:0] m_arsp_tgt;
  input wire [TXN_W-1:0] m_arsp_txn;
  input wire [STS_W-1:0] m_arsp_status;
  input wire m_arsp_qos;
  input wire aerr_valid;
  input wire [AERR_W-1:0] aerr_code;
  input wire req_fire;
  input wire take_error;
  input wire take_evict;
  input wire take_alloc;
  input wire take_retry;
  input wire take_resv;
  input wire take_lookup;
  input wire free_found;
  input wire avail_neg;
  input wire [TRK_W:0] resv_high;
  input wire [TRK_W:0] resv_low;
  input wire [$clog2(ECOMP_DEPTH+1)-1:0] ecomp_used_reg;
  input wire retry_overflow;
  input wire pend_any_high;
  input wire pend_any_low;
  input wire commit_high;
  input wire commit_low;
  input wire force_low;
  input wire arsp_push_valid;
  input wire arsp_push_ready;

  // WRITESTASH CASES
  // Decoded here from the request as received, independently of the unit.
  wire stash_op = s_areq_opcode == REQ_WRITE_STASH;
  wire stash_src_known = s_areq_src < NUM_CA + NUM_IO;
  wire stash_refused = stash_op && stash_src_known &&
      ((s_areq_src < NUM_CA) || (s_areq_stash_tgt >= NUM_CA));
  wire stash_kept = stash_op && cfg_stash_en;

  // HANDSHAKES
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (rst) s_areq_ready |-> init_done);

  a_aop_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_aop_valid && !m_aop_ready |=> m_aop_valid &&
      $stable(
      {m_aop_kind, m_aop_trk, m_aop_opcode, m_aop_line, m_aop_agent, m_aop_txn}
  ));

  a_arsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_arsp_valid && !m_arsp_ready |=> m_arsp_valid &&
      $stable(
      {m_arsp_opcode, m_arsp_tgt, m_arsp_txn, m_arsp_status, m_arsp_qos}
  ));

  a_aop_stall :
  assert property (@(posedge clk) disable iff (rst) m_aop_valid && !m_aop_ready |-> !s_areq_ready);

  // A grant may wait for room in the queue; a request's own answer never does.
  a_response_room :
  assert property (@(posedge clk) disable iff (rst) (take_error || take_retry) |-> arsp_push_ready);

  // OUTCOMES
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) req_fire |-> $onehot0(
      {take_error, take_evict, take_alloc, take_retry}
  ) && (take_error || take_evict || take_alloc || take_retry));

  a_error_logged :
  assert property (@(posedge clk) disable iff (rst) take_error |=> aerr_valid);

  a_log_only_errors :
  assert property (@(posedge clk) disable iff (rst) !take_error |=> !aerr_valid);

  a_error_answered :
  assert property (@(posedge clk) disable iff (rst) (take_error || take_retry) |-> arsp_push_valid);

  // WRITESTASH
  a_stash_refused :
  assert property (@(posedge clk) disable iff (rst) req_fire && stash_refused |-> take_error);

  a_stash_code_exact :
  assert property (@(posedge clk) disable iff (rst)
      take_error |=> aerr_valid && ((aerr_code == AERR_STASH) == $past(
      stash_refused
  )));

  a_stash_opcode :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> alloc_opcode == (stash_op && !cfg_stash_en ? REQ_WRITE_PARTIAL : s_areq_opcode));

  a_stash_target_passed :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> alloc_stash_tgt == (stash_kept ? s_areq_stash_tgt : {AGENT_W{1'b0}}));

  a_stash_lookup :
  assert property (@(posedge clk) disable iff (rst) take_lookup |=> (m_aop_opcode == $past(
      alloc_opcode
  )) && (m_aop_agent == $past(
      stash_kept ? s_areq_stash_tgt : s_areq_src
  )));

  // ALLOCATION
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> free_found && trk_free[alloc_trk] && (alloc_trk < NUM_REQ_TRK));

  a_pred_with_alloc :
  assert property (@(posedge clk) disable iff (rst) alloc_pred_valid |-> alloc_valid && probe_hit);

  a_lookup_issued :
  assert property (@(posedge clk) disable iff (rst)
      take_lookup |=> m_aop_valid && (m_aop_kind == DOP_LOOKUP) && (m_aop_trk == $past(
      alloc_trk
  )));

  a_evict_issued :
  assert property (@(posedge clk) disable iff (rst)
      take_evict |=> m_aop_valid && (m_aop_kind == DOP_EVICT) && (m_aop_opcode == REQ_EVICT));

  a_newcomer_without_pending :
  assert property (@(posedge clk) disable iff (rst)
      take_alloc && !take_resv |-> !pend_any_high && !pend_any_low);

  // EVICT COMPLETION PLACES
  a_ecomp_bound :
  assert property (@(posedge clk) disable iff (rst) ecomp_used_reg <= ECOMP_DEPTH);

  a_ecomp_place_taken :
  assert property (@(posedge clk) disable iff (rst) take_evict |-> ecomp_used_reg < ECOMP_DEPTH);

  a_ecomp_release_owed :
  assert property (@(posedge clk) disable iff (rst) ecomp_release |-> ecomp_used_reg != 0);

  // RESERVATIONS AND GRANTS
  a_avail_never_negative :
  assert property (@(posedge clk) disable iff (rst) !avail_neg);

  a_resv_bound :
  assert property (@(posedge clk) disable iff (rst) resv_high + resv_low <= NUM_REQ_TRK);

  a_granted_has_resv :
  assert property (@(posedge clk) disable iff (rst)
      req_fire && s_areq_granted |-> (s_areq_qos == QOS_HIGH ? resv_high : resv_low) != 0);

  a_retry_count_overflow :
  assert property (@(posedge clk) disable iff (rst) !retry_overflow);

  a_one_class_commit :
  assert property (@(posedge clk) disable iff (rst) !(commit_high && commit_low));

  a_commit_high_pending :
  assert property (@(posedge clk) disable iff (rst) commit_high |-> pend_any_high);

  a_commit_low_pending :
  assert property (@(posedge clk) disable iff (rst) commit_low |-> pend_any_low);

  a_low_weight :
  assert property (@(posedge clk) disable iff (rst) commit_high |-> !(force_low && pend_any_low));

  // Software may write any HIGH_RESERVE. One at or above the request trackers stops the low class.
  a_reserve_stops_low :
  assert property (@(posedge clk) disable iff (rst) cfg_high_reserve >= NUM_REQ_TRK |-> !commit_low);

  // COVER
  c_stash_refused :
  cover property (@(posedge clk) disable iff (rst) req_fire && stash_refused);

  c_stash_kept :
  cover property (@(posedge clk) disable iff (rst) alloc_valid && stash_kept);

  c_stash_as_partial :
  cover property (@(posedge clk) disable iff (rst) alloc_valid && stash_op && !cfg_stash_en);

endmodule

bind mkh_admit mkh_admit_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_admit_sva (.*);
