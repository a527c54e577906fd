module mkh_snoop_eng_sva #(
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
    s_djob_valid,
    s_djob_trk,
    s_djob_mode,
    s_djob_list,
    s_djob_excl_valid,
    s_djob_excl,
    s_tjob_valid,
    s_tjob_ready,
    s_tjob_trk,
    s_tjob_opcode,
    s_tjob_line,
    s_tjob_mode,
    s_tjob_list,
    s_tjob_excl_valid,
    s_tjob_excl,
    s_tjob_fwd_id,
    s_tjob_fwd_txn,
    m_snpo_valid,
    m_snpo_ready,
    m_snpo_opcode,
    m_snpo_tgt,
    m_snpo_htxn,
    m_snpo_line,
    m_snpo_fwd_id,
    m_snpo_fwd_txn,
    s_rspi_htxn,
    s_dati_htxn,
    snp_done,
    busy,
    list_pend,
    bcast_pend,
    rsp_counts,
    dat_counts,
    hold_valid_reg,
    issue_valid_reg,
    pass_offer,
    engine_idle,
    stage_free,
    issue,
    serve_list,
    serve_bcast,
    turn_req,
    bcast_sel,
    dload_valid_reg,
    dload_trk_reg,
    s_djob_opcode,
    tjob_fire,
    tjob_vic,
    issue_req_tjob_reg,
    coarse_left
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_djob_valid;
  input wire [TRK_W-1:0] s_djob_trk;
  input wire [SJOB_MODE_W-1:0] s_djob_mode;
  input wire [SHR_W-1:0] s_djob_list;
  input wire s_djob_excl_valid;
  input wire [AGENT_W-1:0] s_djob_excl;
  input wire s_tjob_valid;
  input wire s_tjob_ready;
  input wire [TRK_W-1:0] s_tjob_trk;
  input wire [SNP_OP_W-1:0] s_tjob_opcode;
  input wire [LINE_W-1:0] s_tjob_line;
  input wire [SJOB_MODE_W-1:0] s_tjob_mode;
  input wire [SHR_W-1:0] s_tjob_list;
  input wire s_tjob_excl_valid;
  input wire [AGENT_W-1:0] s_tjob_excl;
  input wire [AGENT_W-1:0] s_tjob_fwd_id;
  input wire [TXN_W-1:0] s_tjob_fwd_txn;
  input wire m_snpo_valid;
  input wire m_snpo_ready;
  input wire [SNP_OP_W-1:0] m_snpo_opcode;
  input wire [AGENT_W-1:0] m_snpo_tgt;
  input wire [TRK_W-1:0] m_snpo_htxn;
  input wire [LINE_W-1:0] m_snpo_line;
  input wire [AGENT_W-1:0] m_snpo_fwd_id;
  input wire [TXN_W-1:0] m_snpo_fwd_txn;
  input wire [TRK_W-1:0] s_rspi_htxn;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire [NUM_TRK-1:0] snp_done;
  input wire [NUM_TRK-1:0] busy;
  input wire [NUM_TRK-1:0] list_pend;
  input wire [NUM_TRK-1:0] bcast_pend;
  input wire rsp_counts;
  input wire dat_counts;
  input wire hold_valid_reg;
  input wire issue_valid_reg;
  input wire pass_offer;
  input wire engine_idle;
  input wire stage_free;
  input wire issue;
  input wire serve_list;
  input wire serve_bcast;
  input wire [1:0] turn_req;
  input wire [TRK_W-1:0] bcast_sel;
  input wire dload_valid_reg;
  input wire [TRK_W-1:0] dload_trk_reg;
  input wire [SNP_OP_W-1:0] s_djob_opcode;
  input wire tjob_fire;
  input wire tjob_vic;
  input wire issue_req_tjob_reg;
  input wire [NUM_TRK-1:0] coarse_left;

  // HANDSHAKES
  a_snpo_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_snpo_valid && !m_snpo_ready |=> m_snpo_valid &&
      $stable(
      {m_snpo_opcode, m_snpo_tgt, m_snpo_htxn, m_snpo_line, m_snpo_fwd_id, m_snpo_fwd_txn}
  ));

  a_tjob_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_tjob_valid && !s_tjob_ready |=> s_tjob_valid && $stable(
      {
    s_tjob_trk,
    s_tjob_opcode,
    s_tjob_line,
    s_tjob_mode,
    s_tjob_list,
    s_tjob_excl_valid,
    s_tjob_excl,
    s_tjob_fwd_id,
    s_tjob_fwd_txn
  }
  ));

  a_snoop_to_caching_agent :
  assert property (@(posedge clk) disable iff (rst) m_snpo_valid |-> m_snpo_tgt < NUM_CA);

  // ONE JOB PER TRACKER
  a_djob_tracker_kind :
  assert property (@(posedge clk) disable iff (rst) s_djob_valid |-> s_djob_trk < NUM_REQ_TRK);

  // Victims send any job, and request trackers only a stash offer to one target.
  a_tjob_tracker_kind :
  assert property (@(posedge clk) disable iff (rst)
      s_tjob_valid |-> (s_tjob_trk < NUM_TRK) && ((s_tjob_trk >= NUM_REQ_TRK)
      || ((s_tjob_opcode == SNP_STASH) && (s_tjob_mode == SJOB_LIST) && !s_tjob_excl_valid
      && s_tjob_list[SLOT_VALID_BIT] && ((s_tjob_list >> SLOT_W) == 0))));

  a_djob_no_stash :
  assert property (@(posedge clk) disable iff (rst) s_djob_valid |-> s_djob_opcode != SNP_STASH);

  // STASH OFFERS
  // The offer leaves from the issue stage with the target and line its job carried.
  reg [NUM_TRK*PTR_W-1:0] offer_tgt;
  reg [NUM_TRK*LINE_W-1:0] offer_line;

  always @(posedge clk) begin
    if (tjob_fire && !tjob_vic) begin
      offer_tgt[s_tjob_trk*PTR_W+:PTR_W] <= s_tjob_list[PTR_W-1:0];
      offer_line[s_tjob_trk*LINE_W+:LINE_W] <= s_tjob_line;
    end
  end

  a_offer_from_job :
  assert property (@(posedge clk) disable iff (rst)
      m_snpo_valid && (m_snpo_opcode == SNP_STASH) |-> !hold_valid_reg && !pass_offer
      && issue_valid_reg && issue_req_tjob_reg && (m_snpo_htxn < NUM_REQ_TRK));

  a_offer_fields :
  assert property (@(posedge clk) disable iff (rst)
      m_snpo_valid && (m_snpo_opcode == SNP_STASH) |->
      (m_snpo_tgt == offer_tgt[m_snpo_htxn*PTR_W+:PTR_W])
      && (m_snpo_line == offer_line[m_snpo_htxn*LINE_W+:LINE_W])
      && (m_snpo_fwd_id == 0) && (m_snpo_fwd_txn == 0));

  a_request_tracker_job_stash :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid_reg && issue_req_tjob_reg && (m_snpo_htxn < NUM_REQ_TRK)
      |-> m_snpo_opcode == SNP_STASH);

  c_offer_out :
  cover property (@(posedge clk) disable iff (rst)
      m_snpo_valid && m_snpo_ready && (m_snpo_opcode == SNP_STASH));

  a_djob_idle_tracker :
  assert property (@(posedge clk) disable iff (rst)
      s_djob_valid |-> !busy[s_djob_trk] && !list_pend[s_djob_trk] && !bcast_pend[s_djob_trk]);

  a_tjob_idle_tracker :
  assert property (@(posedge clk) disable iff (rst)
      s_tjob_valid && s_tjob_ready |->
      !busy[s_tjob_trk] && !list_pend[s_tjob_trk] && !bcast_pend[s_tjob_trk]);

  a_pending_is_busy :
  assert property (@(posedge clk) disable iff (rst) ((list_pend | bcast_pend) & ~busy) == 0);

  a_one_mode :
  assert property (@(posedge clk) disable iff (rst) (list_pend & bcast_pend) == 0);

  // ACK COUNTING
  a_snp_resp_expected :
  assert property (@(posedge clk) disable iff (rst) rsp_counts |-> busy[s_rspi_htxn]);

  a_snp_data_expected :
  assert property (@(posedge clk) disable iff (rst) dat_counts |-> busy[s_dati_htxn]);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) (snp_done != 0) |=> (snp_done & $past(
      snp_done
  )) == 0);

  a_done_idle :
  assert property (@(posedge clk) disable iff (rst) (snp_done & busy) == 0);

  // ISSUE PIPELINE
  a_hold_issue_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(hold_valid_reg && issue_valid_reg));

  a_pass_when_idle :
  assert property (@(posedge clk) disable iff (rst) pass_offer |-> engine_idle);

  a_issue_room :
  assert property (@(posedge clk) disable iff (rst) issue |-> stage_free);

  a_staged_snoop_live :
  assert property (@(posedge clk) disable iff (rst)
      (hold_valid_reg || issue_valid_reg) |-> busy[m_snpo_htxn]);

  a_skip_loaded_before_serve :
  assert property (@(posedge clk) disable iff (rst)
      serve_bcast |-> !(dload_valid_reg && (dload_trk_reg == bcast_sel)));

  a_turns_alternate_list :
  assert property (@(posedge clk) disable iff (rst)
      (serve_list && turn_req == 2'b11) ##1 (turn_req == 2'b11) |-> serve_bcast);

  a_turns_alternate_bcast :
  assert property (@(posedge clk) disable iff (rst)
      (serve_bcast && turn_req == 2'b11) ##1 (turn_req == 2'b11) |-> serve_list);

  // JOB MODES
  a_djob_mode_known :
  assert property (@(posedge clk) disable iff (rst) s_djob_valid |-> s_djob_mode != 2'd3);

  a_tjob_mode_known :
  assert property (@(posedge clk) disable iff (rst) s_tjob_valid |-> s_tjob_mode != 2'd3);

  a_djob_groups_used :
  assert property (@(posedge clk) disable iff (rst)
      s_djob_valid && (s_djob_mode == SJOB_COARSE) |->
      (s_djob_list[NUM_GROUPS-1:0] >> GROUPS_USED) == 0);

  a_tjob_groups_used :
  assert property (@(posedge clk) disable iff (rst)
      s_tjob_valid && (s_tjob_mode == SJOB_COARSE) |->
      (s_tjob_list[NUM_GROUPS-1:0] >> GROUPS_USED) == 0);

  a_coarse_pending_only :
  assert property (@(posedge clk) disable iff (rst) (coarse_left & ~bcast_pend) == 0);

  // COARSE JOB MODEL
  // The checker keeps its own copy of each tracker's job from the job inputs: the agents a
  // coarse job must snoop, those it has snooped, and its snoops and answers so far.
  wire snoop_taken = m_snpo_valid && m_snpo_ready;
  wire tjob_start = s_tjob_valid && s_tjob_ready;

  function automatic logic [NUM_CA-1:0] coarse_targets(input logic [NUM_GROUPS-1:0] vector,
                                                       input logic excl_valid,
                                                       input logic [AGENT_W-1:0] excl);
    for (int a = 0; a < NUM_CA; a++) begin
      coarse_targets[a] = vector[a>>GROUP_SHIFT] && !(excl_valid && (excl == a));
    end
  endfunction

  logic [NUM_TRK-1:0] job_coarse;
  logic [NUM_GROUPS-1:0] job_groups[NUM_TRK];
  logic [NUM_TRK-1:0] job_excl_valid;
  logic [AGENT_W-1:0] job_excl[NUM_TRK];
  logic [NUM_CA-1:0] job_targets[NUM_TRK];
  logic [NUM_CA-1:0] job_snooped[NUM_TRK];
  int job_last[NUM_TRK];  // last agent snooped, -1 before the first
  int job_sent[NUM_TRK];
  int job_answered[NUM_TRK];
  int job_limit[NUM_TRK];  // channel cycles the job may wait while in the broadcast group
  int job_waited[NUM_TRK];

  always @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      logic start;
      logic from_d3;
      logic [SJOB_MODE_W-1:0] mode;
      logic [NUM_GROUPS-1:0] vector;
      logic excl_valid;
      logic [AGENT_W-1:0] excl;
      from_d3 = s_djob_valid && (s_djob_trk == t);
      start = from_d3 || (tjob_start && (s_tjob_trk == t));
      mode = from_d3 ? s_djob_mode : s_tjob_mode;
      vector = from_d3 ? s_djob_list[NUM_GROUPS-1:0] : s_tjob_list[NUM_GROUPS-1:0];
      excl_valid = from_d3 ? s_djob_excl_valid : s_tjob_excl_valid;
      excl = from_d3 ? s_djob_excl : s_tjob_excl;
      if (rst) begin
        job_coarse[t] <= 1'b0;
        job_waited[t] <= 0;
      end else if (start) begin
        job_coarse[t] <= mode == SJOB_COARSE;
        job_groups[t] <= vector;
        job_excl_valid[t] <= excl_valid;
        job_excl[t] <= excl;
        job_targets[t] <= coarse_targets(vector, excl_valid, excl);
        job_snooped[t] <= '0;
        job_last[t] <= -1;
        job_sent[t] <= 0;
        job_answered[t] <= 0;
        job_limit[t] <= 2 * NUM_TRK * (((mode == SJOB_COARSE) ?
            $countones(coarse_targets(vector, excl_valid, excl)) : NUM_CA) + 1);
        job_waited[t] <= 0;
      end else begin
        if (snoop_taken && (m_snpo_htxn == t)) begin
          if (m_snpo_tgt < NUM_CA) job_snooped[t][m_snpo_tgt] <= 1'b1;
          job_last[t] <= int'(m_snpo_tgt);
          job_sent[t] <= job_sent[t] + 1;
        end
        job_answered[t] <= job_answered[t] + int'(rsp_counts && (s_rspi_htxn == t)) +
            int'(dat_counts && (s_dati_htxn == t));
        if (bcast_pend[t] && stage_free) job_waited[t] <= job_waited[t] + 1;
      end
    end
  end

  // COARSE SNOOPS
  // A snoop passed through from D3 belongs to the job that starts in its cycle, whatever the
  // tracker's last job was.
  wire snoop_passed = s_djob_valid && (s_djob_trk == m_snpo_htxn);
  wire snoop_coarse = snoop_taken && !snoop_passed && job_coarse[m_snpo_htxn];
  wire [AGENT_W-1:0] snoop_group = m_snpo_tgt >> GROUP_SHIFT;

  a_coarse_below_num_ca :
  assert property (@(posedge clk) disable iff (rst) snoop_coarse |-> m_snpo_tgt < NUM_CA);

  a_coarse_in_set_group :
  assert property (@(posedge clk) disable iff (rst)
      snoop_coarse |-> (snoop_group < NUM_GROUPS) && job_groups[m_snpo_htxn][snoop_group]);

  a_coarse_not_excluded :
  assert property (@(posedge clk) disable iff (rst)
      snoop_coarse |-> !(job_excl_valid[m_snpo_htxn] && (job_excl[m_snpo_htxn] == m_snpo_tgt)));

  a_coarse_once :
  assert property (@(posedge clk) disable iff (rst)
      snoop_coarse && (m_snpo_tgt < NUM_CA) |-> !job_snooped[m_snpo_htxn][m_snpo_tgt]);

  a_coarse_ascending :
  assert property (@(posedge clk) disable iff (rst)
      snoop_coarse |-> int'(m_snpo_tgt) > job_last[m_snpo_htxn]);

  a_coarse_answer_owed :
  assert property (@(posedge clk) disable iff (rst)
      rsp_counts && job_coarse[s_rspi_htxn] |->
      job_answered[s_rspi_htxn] + int'(dat_counts && (s_dati_htxn == s_rspi_htxn))
      < job_sent[s_rspi_htxn]);

  a_coarse_data_owed :
  assert property (@(posedge clk) disable iff (rst)
      dat_counts && job_coarse[s_dati_htxn] |-> job_answered[s_dati_htxn] < job_sent[s_dati_htxn]);

  // COARSE COMPLETION AND BOUND
  // A job of the broadcast group waits at most two channel cycles for each of its snoops in
  // each round of the group, plus one round to start. For a coarse job that is within the
  // broadcast bound, because it has at most NUM_CA snoops.
  genvar t;
  generate
    for (t = 0; t < NUM_TRK; t = t + 1) begin : g_trk
      a_coarse_all_sent :
      assert property (@(posedge clk) disable iff (rst)
          snp_done[t] && job_coarse[t] |->
          (job_sent[t] == $countones(job_targets[t])) && (job_snooped[t] == job_targets[t]));

      a_coarse_acks :
      assert property (@(posedge clk) disable iff (rst)
          snp_done[t] && job_coarse[t] |-> job_answered[t] == job_sent[t]);

      a_group_bound :
      assert property (@(posedge clk) disable iff (rst)
          bcast_pend[t] |-> job_waited[t] <= job_limit[t]);
    end
  endgenerate

  c_coarse_done :
  cover property (@(posedge clk) disable iff (rst) (snp_done & job_coarse) != 0);

  c_coarse_beside_broadcast :
  cover property (@(posedge clk) disable iff (rst)
      (coarse_left != 0) && ((bcast_pend & ~coarse_left) != 0));

endmodule

bind mkh_snoop_eng mkh_snoop_eng_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_snoop_eng_sva (.*);
