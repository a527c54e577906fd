module mkh_dir_fv_sva #(
    parameter NUM_CA   = 4,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14
) (
    clk,
    rst,
    s_top_valid,
    s_top_ready,
    s_aop_valid,
    s_aop_ready,
    s_aop_kind,
    s_aop_agent,
    s_aop_txn,
    res_valid,
    res_bounce,
    res_way_valid,
    res_way,
    vc_valid,
    m_ecomp_valid,
    m_ecomp_tgt,
    m_ecomp_txn,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_mask,
    set4,
    target_way,
    lookup4,
    hit,
    hit_way,
    bounced,
    alloc,
    any_free,
    free_ways,
    needs_way,
    replace,
    changes,
    victim_match4,
    queue_held,
    held4,
    own_wait4,
    pass4,
    pass_found,
    stash4,
    res_mem_rd,
    res_mem_wr,
    ok_no_duplicate,
    ok_frees,
    ok_mode,
    ok_tag,
    ok_pointer_exact,
    ok_owner_form,
    ok_count_exact,
    ok_count_holders,
    ok_groups,
    ok_groups_cover,
    ok_coarse_form,
    coarse_hit4,
    invalidates4,
    unique4,
    agent4,
    cur_groups,
    m_djob_valid,
    m_djob_mode,
    m_djob_list,
    m_djob_excl_valid,
    m_djob_excl,
    opcode4,
    res_reply,
    ok_victim_entry,
    ok_rows,
    ok_codes,
    ok_count_range,
    ok_tags_unique,
    ok_states,
    ok_sweep,
    ok_sharer_ops,
    ok_victim_line,
    ok_lock,
    ok_pipe,
    ops_legal,
    sweep_match,
    ok_history,
    ok_read1,
    ok_read2,
    ok_read3,
    ok_clean3,
    ok_flags3,
    ok_flags4,
    ok_write4
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_top_valid;
  input wire s_top_ready;
  input wire s_aop_valid;
  input wire s_aop_ready;
  input wire [DOP_W-1:0] s_aop_kind;
  input wire [AGENT_W-1:0] s_aop_agent;
  input wire [TXN_W-1:0] s_aop_txn;
  input wire res_valid;
  input wire res_bounce;
  input wire res_way_valid;
  input wire [WAY_W-1:0] res_way;
  input wire vc_valid;
  input wire m_ecomp_valid;
  input wire [AGENT_W-1:0] m_ecomp_tgt;
  input wire [TXN_W-1:0] m_ecomp_txn;
  input wire ram_wr_en;
  input wire [SET_W-1:0] ram_wr_addr;
  input wire [ROW_W-1:0] ram_wr_mask;
  input wire [SET_W-1:0] set4;
  input wire [WAY_W-1:0] target_way;
  input wire lookup4;
  input wire hit;
  input wire [WAY_W-1:0] hit_way;
  input wire bounced;
  input wire alloc;
  input wire any_free;
  input wire [NUM_WAYS-1:0] free_ways;
  input wire needs_way;
  input wire replace;
  input wire changes;
  input wire victim_match4;
  input wire queue_held;  // a same-set lookup joined the set's queue in the last four cycles
  input wire held4;  // the busy-way query of the op in D4 reported another head
  input wire own_wait4;  // and reported that the op's own tracker waits
  input wire pass4;  // a stash confirm or free in D4
  input wire pass_found;  // the model's entry of its line is offered
  input wire stash4;  // the op in D4 carries WriteStash
  input wire res_mem_rd;
  input wire res_mem_wr;
  input wire ok_no_duplicate;
  input wire ok_frees;
  input wire ok_mode;
  input wire ok_tag;
  input wire ok_pointer_exact;
  input wire ok_owner_form;
  input wire ok_count_exact;
  input wire ok_count_holders;
  input wire ok_groups;
  input wire ok_groups_cover;
  input wire ok_coarse_form;
  input wire coarse_hit4;  // a lookup taken on a coarse entry in D4
  input wire invalidates4;  // the lookup in D4 invalidates the line
  input wire unique4;  // ReadUnique or Upgrade in D4
  input wire [AGENT_W-1:0] agent4;
  input wire [NUM_GROUPS-1:0] cur_groups;  // the model's groups of that entry
  input wire m_djob_valid;
  input wire [SJOB_MODE_W-1:0] m_djob_mode;
  input wire [SHR_W-1:0] m_djob_list;
  input wire m_djob_excl_valid;
  input wire [AGENT_W-1:0] m_djob_excl;
  input wire [REQ_OP_W-1:0] opcode4;
  input wire [RPL_W-1:0] res_reply;
  input wire ok_victim_entry;
  input wire ok_rows;
  input wire ok_codes;
  input wire ok_count_range;
  input wire ok_tags_unique;
  input wire ok_states;
  input wire ok_sweep;
  input wire ok_sharer_ops;
  input wire ok_victim_line;
  input wire ok_lock;
  input wire ok_pipe;
  input wire ops_legal;
  input wire sweep_match;
  input wire ok_history;
  input wire ok_read1;
  input wire ok_read2;
  input wire ok_read3;
  input wire ok_clean3;
  input wire ok_flags3;
  input wire ok_flags4;
  input wire ok_write4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  wire top_fire = s_top_valid && s_top_ready;
  wire aop_fire = s_aop_valid && s_aop_ready;
  wire evict_fire = aop_fire && s_aop_kind == DOP_EVICT;
  wire result_fire = top_fire || (aop_fire && s_aop_kind != DOP_EVICT);

  // ENTRIES WRITTEN IN D4
  a_no_duplicate :
  assert property (ram_wr_en |-> ok_no_duplicate);

  a_frees_at_zero :
  assert property (ram_wr_en |-> ok_frees);

  a_mode :
  assert property (ram_wr_en |-> ok_mode);

  a_tag :
  assert property (ram_wr_en |-> ok_tag);

  a_pointer_exact :
  assert property (ram_wr_en |-> ok_pointer_exact);

  a_owner_form :
  assert property (ram_wr_en |-> ok_owner_form);

  a_count_exact :
  assert property (ram_wr_en |-> ok_count_exact);

  a_count_holders :
  assert property (ram_wr_en |-> ok_count_holders);

  // COARSE ENTRIES WRITTEN IN D4
  a_groups :
  assert property (ram_wr_en |-> ok_groups);

  a_groups_cover :
  assert property (ram_wr_en |-> ok_groups_cover);

  a_coarse_form :
  assert property (ram_wr_en |-> ok_coarse_form);

  // SNOOP JOBS OF COARSE ENTRIES
  // The job leaves D3 one cycle before the op's result.
  a_coarse_job :
  assert property (coarse_hit4 && invalidates4 |-> $past(m_djob_valid) &&
      $past(m_djob_mode) == SJOB_COARSE && $past(m_djob_list) == {{(SHR_W - NUM_GROUPS) {1'b0}}, cur_groups} &&
      $past(m_djob_excl_valid) == (unique4 && agent4 < NUM_CA) &&
      (!$past(m_djob_excl_valid) || $past(m_djob_excl) == agent4));

  a_coarse_job_source :
  assert property (m_djob_valid && m_djob_mode == SJOB_COARSE |=> coarse_hit4 && invalidates4);

  a_coarse_upgrade :
  assert property (coarse_hit4 && opcode4 == REQ_UPGRADE |-> res_mem_rd && res_reply == RPL_COMP_DATA);

  a_no_lost_update :
  assert property (changes |-> ram_wr_en && ram_wr_addr == set4 && ram_wr_mask[target_way*CODE_W]);

  // WAYS
  a_hit_way :
  assert property (lookup4 && hit && !bounced |-> res_way_valid && res_way == hit_way);

  a_alloc_way :
  assert property (alloc |-> res_way_valid && (!any_free || free_ways[res_way]));

  // VICTIMS AND BOUNCES
  a_victim :
  assert property (replace |-> vc_valid && ok_victim_entry);

  a_victim_needed :
  assert property (vc_valid |-> replace);

  a_bounce_cause :
  assert property (bounced |-> victim_match4 || (needs_way && !any_free) ||
      ((hit || needs_way) && (held4 || (queue_held && !own_wait4))));

  a_bounce_match :
  assert property (lookup4 && victim_match4 |-> res_bounce);

  // STORED ROWS AND HARNESS INVARIANTS
  a_rows :
  assert property (ok_rows);

  a_codes :
  assert property (ok_codes);

  a_count_range :
  assert property (ok_count_range);

  a_tags_unique :
  assert property (ok_tags_unique);

  a_states :
  assert property (ok_states);

  a_sweep :
  assert property (ok_sweep);

  a_sharer_ops :
  assert property (ok_sharer_ops);

  a_victim_line :
  assert property (ok_victim_line);

  a_lock :
  assert property (ok_lock);

  a_pipe :
  assert property (ok_pipe);

  // PIPELINE INVARIANTS OF THE INDUCTION
  a_ops_legal :
  assert property (ops_legal);

  a_sweep_match :
  assert property (sweep_match);

  a_history :
  assert property (ok_history);

  a_read1 :
  assert property (ok_read1);

  a_read2 :
  assert property (ok_read2);

  a_read3 :
  assert property (ok_read3);

  a_clean3 :
  assert property (ok_clean3);

  a_flags3 :
  assert property (ok_flags3);

  a_flags4 :
  assert property (ok_flags4);

  a_write4 :
  assert property (ok_write4);

  // HELD SET
  a_claim_held :
  assert property (lookup4 && (hit || needs_way) && (held4 || (queue_held && !own_wait4)) |->
      res_bounce);

  // STASH OFFERS
  a_stash_pass :
  assert property (pass4 |-> !res_bounce && res_way_valid == pass_found &&
      (!pass_found || res_way == hit_way));

  a_stash_memory :
  assert property (lookup4 && stash4 |-> !res_mem_rd && !res_mem_wr);

  // RESULTS AND EVICT COMPLETIONS
  a_result :
  assert property (result_fire |-> ##4 res_valid);

  a_result_source :
  assert property (res_valid |-> $past(result_fire, 4));

  a_evict_comp :
  assert property (evict_fire |-> ##4 m_ecomp_valid && m_ecomp_tgt == $past(s_aop_agent, 4) &&
      m_ecomp_txn == $past(s_aop_txn, 4));

  a_evict_comp_source :
  assert property (m_ecomp_valid |-> $past(evict_fire, 4));

endmodule

bind mkh_dir_fv mkh_dir_fv_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_sva (
    .clk             (clk),
    .rst             (!checking),
    .s_top_valid     (s_top_valid),
    .s_top_ready     (s_top_ready),
    .s_aop_valid     (s_aop_valid),
    .s_aop_ready     (s_aop_ready),
    .s_aop_kind      (s_aop_kind),
    .s_aop_agent     (s_aop_agent),
    .s_aop_txn       (s_aop_txn),
    .res_valid       (res_valid),
    .res_bounce      (res_bounce),
    .res_way_valid   (res_way_valid),
    .res_way         (res_way),
    .vc_valid        (vc_valid),
    .m_ecomp_valid   (m_ecomp_valid),
    .m_ecomp_tgt     (m_ecomp_tgt),
    .m_ecomp_txn     (m_ecomp_txn),
    .ram_wr_en       (ram_wr_en),
    .ram_wr_addr     (ram_wr_addr),
    .ram_wr_mask     (ram_wr_mask),
    .set4            (set4),
    .target_way      (target_way),
    .lookup4         (lookup4),
    .hit             (hit),
    .hit_way         (hit_way),
    .bounced         (bounced),
    .alloc           (alloc),
    .any_free        (any_free),
    .free_ways       (free_ways),
    .needs_way       (needs_way),
    .replace         (replace),
    .changes         (changes),
    .victim_match4   (victim_match4),
    .queue_held      (queue_held),
    .held4           (held4),
    .own_wait4       (own_wait4),
    .pass4           (pass4),
    .pass_found      (pass_found),
    .stash4          (stash4),
    .res_mem_rd      (res_mem_rd),
    .res_mem_wr      (res_mem_wr),
    .ok_no_duplicate (ok_no_duplicate),
    .ok_frees        (ok_frees),
    .ok_mode         (ok_mode),
    .ok_tag          (ok_tag),
    .ok_pointer_exact(ok_pointer_exact),
    .ok_owner_form   (ok_owner_form),
    .ok_count_exact  (ok_count_exact),
    .ok_count_holders(ok_count_holders),
    .ok_groups       (ok_groups),
    .ok_groups_cover (ok_groups_cover),
    .ok_coarse_form  (ok_coarse_form),
    .coarse_hit4     (coarse_hit4),
    .invalidates4    (invalidates4),
    .unique4         (unique4),
    .agent4          (agent4),
    .cur_groups      (cur_groups),
    .m_djob_valid    (m_djob_valid),
    .m_djob_mode     (m_djob_mode),
    .m_djob_list     (m_djob_list),
    .m_djob_excl_valid(m_djob_excl_valid),
    .m_djob_excl     (m_djob_excl),
    .opcode4         (opcode4),
    .res_reply       (res_reply),
    .ok_victim_entry (ok_victim_entry),
    .ok_rows         (ok_rows),
    .ok_codes        (ok_codes),
    .ok_count_range  (ok_count_range),
    .ok_tags_unique  (ok_tags_unique),
    .ok_states       (ok_states),
    .ok_sweep        (ok_sweep),
    .ok_sharer_ops   (ok_sharer_ops),
    .ok_victim_line  (ok_victim_line),
    .ok_lock         (ok_lock),
    .ok_pipe         (ok_pipe),
    .ops_legal       (ops_legal),
    .sweep_match     (sweep_match),
    .ok_history      (ok_history),
    .ok_read1        (ok_read1),
    .ok_read2        (ok_read2),
    .ok_read3        (ok_read3),
    .ok_clean3       (ok_clean3),
    .ok_flags3       (ok_flags3),
    .ok_flags4       (ok_flags4),
    .ok_write4       (ok_write4)
);
