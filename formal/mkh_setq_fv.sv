module mkh_setq_fv #(
    parameter NUM_CA   = 4,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 6,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14
) (
    input wire clk,
    input wire rst,

    // admission
    input wire alloc_want,
    input wire [$clog2(NUM_TRK)-1:0] alloc_pick,
    input wire [3:0] alloc_opcode,
    input wire [$clog2(NUM_SETS)-1:0] alloc_set,
    input wire [1:0] alloc_tag,
    input wire [2:0] alloc_src,
    input wire [7:0] alloc_txn,
    input wire [5:0] alloc_amo,
    input wire alloc_qos,

    // directory pipeline
    input wire top_ready,
    input wire aop_go,  // off while a replacement takes the slot
    input wire other_want,  // a replacement or a flush step enters an idle slot
    input wire other_flush,
    input wire [$clog2(NUM_SETS)-1:0] other_set,
    input wire [1:0] other_tag,
    input wire eop_want,
    input wire dir_match,  // the line is a live victim's
    input wire dir_claim,  // a hit, or a miss that allocates
    input wire dir_need_victim,  // the allocation replaces a valid entry
    input wire dir_full,  // every way of the set is busy
    input wire dir_fix_bounce,
    input wire dir_fix_way,
    input wire dir_replace_ok,
    input wire dir_flush_victim,
    input wire [1:0] dir_victim_tag,
    input wire [3:0] res_reply,
    input wire [2:0] res_grant,
    input wire res_snoop,
    input wire res_mem_rd,
    input wire res_mem_wr,
    input wire res_way,
    input wire [2:0] vc_state,
    input wire [5:0] vc_shr,

    // answers and completions
    input wire s_rspi_valid,
    input wire [2:0] s_rspi_opcode,
    input wire [2:0] s_rspi_src,
    input wire [$clog2(NUM_TRK)-1:0] s_rspi_htxn,
    input wire s_dati_valid,
    input wire [2:0] s_dati_opcode,
    input wire [2:0] s_dati_src,
    input wire [$clog2(NUM_TRK)-1:0] s_dati_htxn,
    input wire s_dati_beat,
    input wire m_tjob_ready,
    input wire [NUM_TRK-1:0] snp_done,
    input wire [NUM_TRK*4-1:0] snp_sum,
    input wire m_mreq_ready,
    input wire mrd_done_valid,
    input wire [$clog2(NUM_TRK)-1:0] mrd_done_trk,
    input wire mrd_done_err,
    input wire mwr_done_valid,
    input wire [$clog2(NUM_TRK)-1:0] mwr_done_trk,
    input wire mwr_done_err,
    input wire m_trsp_ready,
    input wire m_cdreq_ready,
    input wire [NUM_TRK-1:0] dbuf_busy,
    input wire [NUM_TRK-1:0] amo_iss_grant,
    input wire [NUM_TRK-1:0] amo_res_sent,
    input wire [NUM_TRK-1:0] amo_job_done
);
  `include "mkh_defs.vh"

  localparam COUNT_W = $clog2(NUM_REQ_TRK + 1);
  localparam [TRK_W-1:0] EOP_TRK = NUM_REQ_TRK + 1;

  // LINES
  // Slice bits are zero and two tag bits are free, so four lines share each set,
  // enough for three waiters of different lines in one queue.
  function automatic [LINE_W-1:0] make_line(input [SET_W-1:0] set, input [1:0] tag);
    make_line = {LINE_W{1'b0}};
    make_line[LINE_SET_LSB+:SET_W] = set;
    make_line[LINE_TAG_LSB+:2] = tag;
  endfunction

  // DESIGN PORTS
  wire probe_hit;
  wire [TRK_W-1:0] probe_tail;
  wire probe_tail_amo;
  wire [NUM_TRK-1:0] trk_free;
  wire [NUM_TRK*LINE_W-1:0] trk_line;
  wire m_top_valid;
  wire [DOP_W-1:0] m_top_kind;
  wire [TRK_W-1:0] m_top_trk;
  wire [REQ_OP_W-1:0] m_top_opcode;
  wire [LINE_W-1:0] m_top_line;
  wire [AGENT_W-1:0] m_top_agent;
  wire [TXN_W-1:0] m_top_txn;
  wire [NUM_WAYS-1:0] bw_mask;
  wire bw_held;
  wire bw_own_wait;
  wire [NUM_VIC-1:0] vic_free;
  wire [NUM_VIC-1:0] vic_resv_valid;
  wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  wire [NUM_VIC-1:0] vic_live;
  wire [NUM_VIC*LINE_W-1:0] vic_line;
  wire m_tjob_valid;
  wire [TRK_W-1:0] m_tjob_trk;
  wire [SNP_OP_W-1:0] m_tjob_opcode;
  wire [LINE_W-1:0] m_tjob_line;
  wire [SJOB_MODE_W-1:0] m_tjob_mode;
  wire [SHR_W-1:0] m_tjob_list;
  wire m_tjob_excl_valid;
  wire [AGENT_W-1:0] m_tjob_excl;
  wire [AGENT_W-1:0] m_tjob_fwd_id;
  wire [TXN_W-1:0] m_tjob_fwd_txn;
  wire m_mreq_valid;
  wire m_mreq_write;
  wire m_mreq_partial;
  wire [TRK_W-1:0] m_mreq_trk;
  wire [LINE_W-1:0] m_mreq_line;
  wire m_trsp_valid;
  wire [RSPO_OP_W-1:0] m_trsp_opcode;
  wire [AGENT_W-1:0] m_trsp_tgt;
  wire [TXN_W-1:0] m_trsp_txn;
  wire [TRK_W-1:0] m_trsp_htxn;
  wire [LST_W-1:0] m_trsp_state;
  wire [STS_W-1:0] m_trsp_status;
  wire m_cdreq_valid;
  wire [TRK_W-1:0] m_cdreq_trk;
  wire [AGENT_W-1:0] m_cdreq_tgt;
  wire [TXN_W-1:0] m_cdreq_txn;
  wire [LST_W-1:0] m_cdreq_state;
  wire [STS_W-1:0] m_cdreq_status;
  wire [NUM_TRK-1:0] amo_iss_req;
  wire [NUM_TRK-1:0] amo_iss_err;
  wire [NUM_TRK-1:0] amo_job_req;
  wire [NUM_TRK*AJOB_W-1:0] amo_job_kind;

  // ADMISSION
  // The probe looks at the line being admitted, and a hit chains the new tracker
  // behind the line's tail in the same cycle. The first lookup of a tracker that
  // chains behind no other comes from admission, which holds one op until the
  // directory takes it and admits nothing new meanwhile.
  wire [LINE_W-1:0] alloc_line = make_line(alloc_set, alloc_tag);
  wire [ADDR_W-1:0] alloc_addr = {alloc_line, {OFFSET_W{1'b0}}};
  reg aop_valid_reg;
  reg [TRK_W-1:0] aop_trk_reg;
  reg [LINE_W-1:0] aop_line_reg;
  wire top_fire = m_top_valid && top_ready;
  wire aop_fire = !top_fire && aop_valid_reg && aop_go;
  wire aop_free = !aop_valid_reg || aop_fire;
  wire alloc_valid = alloc_want && aop_free && alloc_pick < NUM_REQ_TRK && trk_free[alloc_pick];

  always @(posedge clk) begin
    if (rst) begin
      aop_valid_reg <= 1'b0;
    end else if (alloc_valid && !probe_hit) begin
      aop_valid_reg <= 1'b1;
      aop_trk_reg <= alloc_pick;
      aop_line_reg <= alloc_line;
    end else if (aop_fire) begin
      aop_valid_reg <= 1'b0;
    end
  end

  // DIRECTORY PIPELINE
  // An op taken from the trackers is in D1 the next cycle and gives its result
  // from D4, three cycles later. Idle slots may carry a home buffer replacement
  // or a flush step, which the trackers see only through their results.
  wire other_fire = !top_fire && !aop_fire && other_want;

  reg [4:1] stage_valid;
  reg [DOP_W-1:0] stage_kind[1:4];
  reg [TRK_W-1:0] stage_trk[1:4];
  reg [LINE_W-1:0] stage_line[1:4];
  reg [3:2] stage_held;  // set-queue answer of the D1 query
  reg [3:2] stage_own;
  reg [3:2] stage_window;  // a same-set lookup joined a queue since D1
  reg held4_reg;
  reg query4_reg;  // the D1 answer alone
  reg [NUM_VIC-1:0] usable4_reg;
  integer s;

  wire [SET_W-1:0] set1 = stage_line[1][LINE_SET_LSB+:SET_W];
  wire [SET_W-1:0] set2 = stage_line[2][LINE_SET_LSB+:SET_W];
  wire [SET_W-1:0] set3 = stage_line[3][LINE_SET_LSB+:SET_W];
  wire [SET_W-1:0] set4 = stage_line[4][LINE_SET_LSB+:SET_W];
  wire [1:0] tag4 = stage_line[4][LINE_TAG_LSB+:2];
  wire [DOP_W-1:0] kind4 = stage_kind[4];

  wire join_now;
  wire [SET_W-1:0] res_set = set4;

  // victim trackers usable by the op in D3
  wire vc_valid;
  wire [NUM_VIC-1:0] vc_sel;
  reg [NUM_VIC-1:0] usable3;
  always @* begin
    for (s = 0; s < NUM_VIC; s = s + 1) begin
      usable3[s] = vic_free[s]
          && (!vic_resv_valid[s] || vic_resv_trk[s*TRK_W+:TRK_W] == stage_trk[3])
          && !(vc_valid && vc_sel[s]);
    end
  end

  wire held3 = stage_held[3]
      || ((stage_window[3] || (join_now && res_set == set3)) && !stage_own[3]);

  always @(posedge clk) begin
    if (rst) begin
      stage_valid <= 4'b0;
    end else begin
      stage_valid <= {stage_valid[3:1], top_fire || aop_fire || other_fire};
    end
    stage_kind[1] <= (top_fire ? m_top_kind : aop_fire ? DOP_LOOKUP
        : other_flush ? DOP_FLUSH : DOP_REPLACE);
    stage_trk[1] <= top_fire ? m_top_trk : aop_fire ? aop_trk_reg
        : other_flush ? {TRK_W{1'b0}} : EOP_TRK;
    stage_line[1] <= top_fire ? m_top_line : aop_fire ? aop_line_reg
        : make_line(other_set, other_tag);
    for (s = 2; s <= 4; s = s + 1) begin
      stage_kind[s] <= stage_kind[s-1];
      stage_trk[s]  <= stage_trk[s-1];
      stage_line[s] <= stage_line[s-1];
    end
    stage_held[2] <= bw_held;
    stage_own[2] <= bw_own_wait;
    stage_window[2] <= join_now && res_set == set1;
    stage_held[3] <= stage_held[2];
    stage_own[3] <= stage_own[2];
    stage_window[3] <= stage_window[2] || (join_now && res_set == set2);
    held4_reg <= held3;
    query4_reg <= stage_held[3];
    usable4_reg <= usable3;
  end

  // D4 RESULT
  // The bounce follows the directory's rule: a victim match first, then a full
  // set or a set whose queue another tracker heads, then want of a victim tracker.
  wire valid4 = stage_valid[4];
  wire lookup4 = valid4 && kind4 == DOP_LOOKUP;
  wire fix4 = valid4 && (kind4 == DOP_REMOVE || kind4 == DOP_CLEAR);
  wire replace4 = valid4 && kind4 == DOP_REPLACE;
  wire flush4 = valid4 && kind4 == DOP_FLUSH;
  wire need_victim4 = dir_claim && dir_need_victim;
  wire bounce_busy4 = (need_victim4 && dir_full) || (dir_claim && held4_reg);
  wire bounce_none4 = need_victim4 && !(|usable4_reg);
  wire replace_go4 = dir_replace_ok && (|usable4_reg);

  wire res_valid = lookup4 || fix4 || replace4;
  wire res_bounce = lookup4 ? (dir_match || bounce_busy4 || bounce_none4)
      : fix4 ? dir_fix_bounce : !replace_go4;
  wire [BNC_W-1:0] res_bounce_why = lookup4 ? (dir_match ? BNC_VICTIM_MATCH
      : bounce_busy4 ? BNC_SET_BUSY : BNC_NO_VICTIM)
      : (replace4 && !dir_replace_ok) ? BNC_SET_BUSY : BNC_NO_VICTIM;
  wire res_way_valid = lookup4 ? (!res_bounce && dir_claim) : (fix4 && dir_fix_way);

  assign join_now = lookup4 && res_bounce && res_bounce_why != BNC_VICTIM_MATCH;

  assign vc_valid = (lookup4 && !res_bounce && need_victim4) || (replace4 && replace_go4)
      || (flush4 && dir_flush_victim && (|usable4_reg));
  assign vc_sel = usable4_reg & ~(usable4_reg - 1'b1);
  wire [1:0] victim_tag = (!flush4 && dir_victim_tag == tag4) ? ~tag4 : dir_victim_tag;
  wire [LINE_W-1:0] vc_line = make_line(set4, victim_tag);

  // ANSWERS AND COMPLETIONS
  // Every answer names a tracker that holds a transaction. The atomic engine grants
  // only what a tracker asks for, and no atomic is queued on a resident line.
  reg [NUM_TRK-1:0] holds;
  always @* begin
    for (s = 0; s < NUM_TRK; s = s + 1) begin
      holds[s] = (s < NUM_REQ_TRK) ? !trk_free[s] : !vic_free[s-NUM_REQ_TRK];
    end
  end

  mkh_trk #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .probe_line       (alloc_line),
      .probe_hit        (probe_hit),
      .probe_tail       (probe_tail),
      .probe_tail_amo   (probe_tail_amo),
      .trk_free         (trk_free),
      .trk_line         (trk_line),
      .alloc_valid      (alloc_valid),
      .alloc_res        (1'b0),
      .alloc_trk        (alloc_pick),
      .alloc_opcode     (alloc_opcode),
      .alloc_src        (alloc_src),
      .alloc_txn        (alloc_txn),
      .alloc_addr       (alloc_addr),
      .alloc_qos        (alloc_qos),
      .alloc_amo_op     (alloc_amo[3:0]),
      .alloc_amo_size   (alloc_amo[5:4]),
      .alloc_pred_valid (alloc_valid && probe_hit),
      .alloc_pred       (probe_tail),
      .alloc_stash_tgt  ({AGENT_W{1'b0}}),
      .m_top_valid      (m_top_valid),
      .m_top_ready      (top_ready),
      .m_top_kind       (m_top_kind),
      .m_top_trk        (m_top_trk),
      .m_top_opcode     (m_top_opcode),
      .m_top_line       (m_top_line),
      .m_top_agent      (m_top_agent),
      .m_top_txn        (m_top_txn),
      .bw_set           (set1),
      .bw_mask          (bw_mask),
      .bw_trk           (stage_trk[1]),
      .bw_held          (bw_held),
      .bw_own_wait      (bw_own_wait),
      .eop_want         (eop_want),
      .vic_free         (vic_free),
      .vic_resv_valid   (vic_resv_valid),
      .vic_resv_trk     (vic_resv_trk),
      .vic_live         (vic_live),
      .vic_line         (vic_line),
      .res_valid        (res_valid),
      .res_trk          (stage_trk[4]),
      .res_kind         (kind4),
      .res_bounce       (res_bounce),
      .res_bounce_why   (res_bounce_why),
      .res_reply        (res_reply[RPL_W-1:0]),
      .res_grant        (res_grant[LST_W-1:0]),
      .res_snoop        (res_snoop),
      .res_mem_rd       (res_mem_rd),
      .res_mem_wr       (res_mem_wr),
      .res_way_valid    (res_way_valid),
      .res_set          (res_set),
      .res_way          (res_way),
      .vc_valid         (vc_valid),
      .vc_sel           (vc_sel),
      .vc_line          (vc_line),
      .vc_state         (vc_state[STATE_W-1:0]),
      .vc_shr           (vc_shr[SHR_W-1:0]),
      .s_rspi_valid     (s_rspi_valid),
      .s_rspi_opcode    (s_rspi_opcode[RSPI_OP_W-1:0]),
      .s_rspi_src       (s_rspi_src[AGENT_W-1:0]),
      .s_rspi_htxn      (s_rspi_htxn),
      .s_rspi_state     (LST_I),
      .s_rspi_txn       ({TXN_W{1'b0}}),
      .s_dati_valid     (s_dati_valid),
      .s_dati_opcode    (s_dati_opcode[DATI_OP_W-1:0]),
      .s_dati_src       (s_dati_src[AGENT_W-1:0]),
      .s_dati_htxn      (s_dati_htxn),
      .s_dati_beat      (s_dati_beat),
      .s_dati_be        ({BE_W{1'b1}}),
      .m_tjob_valid     (m_tjob_valid),
      .m_tjob_ready     (m_tjob_ready),
      .m_tjob_trk       (m_tjob_trk),
      .m_tjob_opcode    (m_tjob_opcode),
      .m_tjob_line      (m_tjob_line),
      .m_tjob_mode      (m_tjob_mode),
      .m_tjob_list      (m_tjob_list),
      .m_tjob_excl_valid(m_tjob_excl_valid),
      .m_tjob_excl      (m_tjob_excl),
      .m_tjob_fwd_id    (m_tjob_fwd_id),
      .m_tjob_fwd_txn   (m_tjob_fwd_txn),
      .snp_done         (snp_done),
      .snp_sum          (snp_sum),
      .m_mreq_valid     (m_mreq_valid),
      .m_mreq_ready     (m_mreq_ready),
      .m_mreq_write     (m_mreq_write),
      .m_mreq_partial   (m_mreq_partial),
      .m_mreq_trk       (m_mreq_trk),
      .m_mreq_line      (m_mreq_line),
      .mrd_done_valid   (mrd_done_valid),
      .mrd_done_trk     (mrd_done_trk),
      .mrd_done_err     (mrd_done_err),
      .mwr_done_valid   (mwr_done_valid),
      .mwr_done_trk     (mwr_done_trk),
      .mwr_done_err     (mwr_done_err),
      .m_trsp_valid     (m_trsp_valid),
      .m_trsp_ready     (m_trsp_ready),
      .m_trsp_opcode    (m_trsp_opcode),
      .m_trsp_tgt       (m_trsp_tgt),
      .m_trsp_txn       (m_trsp_txn),
      .m_trsp_htxn      (m_trsp_htxn),
      .m_trsp_state     (m_trsp_state),
      .m_trsp_status    (m_trsp_status),
      .m_cdreq_valid    (m_cdreq_valid),
      .m_cdreq_ready    (m_cdreq_ready),
      .m_cdreq_trk      (m_cdreq_trk),
      .m_cdreq_tgt      (m_cdreq_tgt),
      .m_cdreq_txn      (m_cdreq_txn),
      .m_cdreq_state    (m_cdreq_state),
      .m_cdreq_status   (m_cdreq_status),
      .dbuf_busy        (dbuf_busy),
      .amo_iss_req      (amo_iss_req),
      .amo_iss_err      (amo_iss_err),
      .amo_iss_grant    (amo_iss_grant),
      .amo_res_sent     (amo_res_sent),
      .amo_job_req      (amo_job_req),
      .amo_job_kind     (amo_job_kind),
      .amo_job_done     (amo_job_done),
      .amo_drop         ({NUM_TRK{1'b0}})
  );

  // QUEUE STATE IN THE TRACKERS
  reg [NUM_REQ_TRK-1:0] q_wait;
  reg [NUM_REQ_TRK-1:0] q_chained;
  reg [NUM_REQ_TRK-1:0] q_succ;
  reg [NUM_REQ_TRK-1:0] q_head;
  reg [NUM_REQ_TRK-1:0] q_busy;
  reg [TRK_W-1:0] q_pred[0:NUM_REQ_TRK-1];
  reg [SET_W-1:0] q_set[0:NUM_REQ_TRK-1];
  wire [NUM_REQ_TRK-1:0] join_me = dut.set_join_me;

  reg [NUM_REQ_TRK-1:0] e_live;
  reg [NUM_REQ_TRK-1:0] e_pend;
  reg [NUM_REQ_TRK-1:0] e_fly;
  reg [NUM_REQ_TRK-1:0] e_bounced;
  reg [NUM_REQ_TRK-1:0] e_why_busy;
  reg [NUM_REQ_TRK-1:0] e_issued;
  reg [NUM_REQ_TRK-1:0] e_res_mode;
  reg [NUM_REQ_TRK-1:0] e_read_due;

  genvar g;
  generate
    for (g = 0; g < NUM_REQ_TRK; g = g + 1) begin : g_state
      always @* begin
        q_wait[g] = dut.g_trk[g].u_entry.set_wait_reg;
        q_chained[g] = dut.g_trk[g].u_entry.set_chained_reg;
        q_succ[g] = dut.g_trk[g].u_entry.set_succ_reg;
        q_head[g] = dut.g_trk[g].u_entry.set_head;
        q_busy[g] = dut.g_trk[g].u_entry.busy_reg;
        q_pred[g] = dut.g_trk[g].u_entry.set_pred_reg;
        q_set[g] = dut.g_trk[g].u_entry.line_set;
        e_live[g] = dut.g_trk[g].u_entry.live_reg;
        e_pend[g] = dut.g_trk[g].u_entry.lk_pend_reg;
        e_fly[g] = dut.g_trk[g].u_entry.lk_fly_reg;
        e_bounced[g] = dut.g_trk[g].u_entry.bnc_reg;
        e_why_busy[g] = dut.g_trk[g].u_entry.bnc_why_reg == BNC_SET_BUSY;
        e_issued[g] = dut.g_trk[g].u_entry.u_amo.issued_reg;
        e_res_mode[g] = dut.g_trk[g].u_entry.u_amo.res_reg;
        e_read_due[g] = dut.g_trk[g].u_entry.rd_exp_reg;
      end
    end
  endgenerate

  // QUEUE MODEL
  // Kept from the lookup results alone. older_reg[t] holds the trackers that
  // waited when t joined and have not joined again since, and passed_reg[t]
  // counts the accepted lookups of t's set's queue since then.
  reg [NUM_REQ_TRK-1:0] m_wait_reg;
  wire [TRK_W-1:0] res_trk = stage_trk[4];
  wire res_req = res_trk < NUM_REQ_TRK;
  wire lookup_ok = lookup4 && !res_bounce;
  wire lookup_claim = lookup_ok && res_way_valid;
  wire res_waits = res_req && m_wait_reg[res_trk];
  wire model_join = join_now && res_req && !res_waits;

  reg [SET_W-1:0] m_set_reg[0:NUM_REQ_TRK-1];
  reg [NUM_REQ_TRK-1:0] older_reg[0:NUM_REQ_TRK-1];
  reg [COUNT_W-1:0] ahead_join_reg[0:NUM_REQ_TRK-1];
  reg [COUNT_W-1:0] passed_reg[0:NUM_REQ_TRK-1];
  reg [NUM_REQ_TRK-1:0] same_set[0:NUM_REQ_TRK-1];
  reg [NUM_REQ_TRK-1:0] ahead_vec[0:NUM_REQ_TRK-1];
  reg [NUM_REQ_TRK-1:0] behind_vec[0:NUM_REQ_TRK-1];
  reg [COUNT_W-1:0] ahead[0:NUM_REQ_TRK-1];
  reg [COUNT_W-1:0] res_set_count;  // waiters in the queue of res_set
  integer t;
  integer u;

  always @* begin
    res_set_count = {COUNT_W{1'b0}};
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      if (m_wait_reg[t] && m_set_reg[t] == res_set) res_set_count = res_set_count + 1'b1;
    end
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      ahead[t] = {COUNT_W{1'b0}};
      for (u = 0; u < NUM_REQ_TRK; u = u + 1) begin
        same_set[t][u] = m_wait_reg[u] && m_set_reg[u] == m_set_reg[t] && u != t;
        ahead_vec[t][u] = same_set[t][u] && older_reg[t][u];
        behind_vec[t][u] = same_set[t][u] && !older_reg[t][u];
        if (ahead_vec[t][u]) ahead[t] = ahead[t] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      if (rst) begin
        m_wait_reg[t] <= 1'b0;
      end else if (model_join && res_trk == t) begin
        m_wait_reg[t] <= 1'b1;
        m_set_reg[t] <= res_set;
        older_reg[t] <= m_wait_reg;
        ahead_join_reg[t] <= res_set_count;
        passed_reg[t] <= {COUNT_W{1'b0}};
      end else if (lookup_ok && res_trk == t) begin
        m_wait_reg[t] <= 1'b0;
      end else if (lookup_ok && res_waits && m_set_reg[res_trk] == m_set_reg[t]
          && passed_reg[t] != NUM_REQ_TRK) begin
        passed_reg[t] <= passed_reg[t] + 1'b1;
      end
      if (model_join && res_trk != t) begin
        older_reg[t] <= older_reg[t] & ~(1 << res_trk);
      end
    end
  end

  // CHECKED FACTS
  reg ok_members;
  reg ok_busy;
  reg ok_set;
  reg ok_head;
  reg ok_link;
  reg ok_tail;
  reg ok_served;
  reg ok_accept_head;
  reg ok_claim;
  always @* begin
    ok_members = q_wait == m_wait_reg;
    ok_busy = 1'b1;
    ok_set = 1'b1;
    ok_head = 1'b1;
    ok_link = 1'b1;
    ok_tail = 1'b1;
    ok_served = 1'b1;
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      if (q_wait[t] && !q_busy[t]) ok_busy = 1'b0;
      if (m_wait_reg[t] && q_set[t] != m_set_reg[t]) ok_set = 1'b0;

      // the head is the oldest waiter of its set
      if (q_head[t] != (m_wait_reg[t] && ahead[t] == 0)) ok_head = 1'b0;

      // every other waiter links to the waiter just ahead of it
      if (m_wait_reg[t] && ahead[t] != 0) begin
        if (!q_chained[t] || q_pred[t] >= NUM_REQ_TRK) ok_link = 1'b0;
        else if (!ahead_vec[t][q_pred[t]] || ahead[q_pred[t]] + 1'b1 != ahead[t]) ok_link = 1'b0;
      end

      // the tail is the youngest waiter, and a chain has no other end
      if (m_wait_reg[t] && q_succ[t] != (|behind_vec[t])) ok_tail = 1'b0;

      // a waiter reaches the head after exactly as many acceptances in its queue
      // as there were waiters ahead of it when it joined
      if (m_wait_reg[t] && (ahead[t] + passed_reg[t] != ahead_join_reg[t]
          || ahead_join_reg[t] > NUM_REQ_TRK - 1)) ok_served = 1'b0;
    end
  end

  always @* begin
    ok_accept_head = !(lookup_ok && res_req && q_wait[res_trk]) || q_head[res_trk];
    ok_claim = !(lookup_claim && res_set_count != 0)
        || (res_waits && ahead[res_trk] == 0 && m_set_reg[res_trk] == res_set);
  end

  // SCENARIOS
  reg [COUNT_W-1:0] deepest;
  always @* begin
    deepest = {COUNT_W{1'b0}};
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      if (m_wait_reg[t] && ahead[t] > deepest) deepest = ahead[t];
    end
  end

  wire seen_three_waiters = deepest >= 2;
  wire seen_join_behind = model_join && res_set_count != 0;
  wire seen_head_claims = lookup_claim && res_waits && res_set_count >= 2;
  wire seen_join_as_head_window = model_join && res_set_count == 0 && held4_reg;
  wire seen_rebounce = join_now && res_waits;
  wire seen_window_bounce = lookup4 && !dir_match && dir_claim && held4_reg && !query4_reg
      && !res_waits;
  wire seen_victim_ahead = |(q_wait & dut.vc_head);
  wire seen_joins_back_to_back;
  reg join_past_reg;
  reg [SET_W-1:0] join_set_past_reg;
  always @(posedge clk) begin
    join_past_reg <= !rst && model_join;
    join_set_past_reg <= res_set;
  end
  assign seen_joins_back_to_back = model_join && join_past_reg && join_set_past_reg == res_set;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire checking = started && !rst;

`ifdef FORMAL
  // ENVIRONMENT
  reg [NUM_TRK-1:0] issued_reg;  // the atomic engine granted this tracker's issue
  always @(posedge clk) begin
    for (s = 0; s < NUM_TRK; s = s + 1) begin
      if (rst || (alloc_valid && alloc_pick == s)) issued_reg[s] <= 1'b0;
      else if (amo_iss_grant[s]) issued_reg[s] <= 1'b1;
    end
  end

  always @* begin
    if (!started) assume (rst);
    if (checking) begin
      // Evicts take no tracker
      assume (alloc_opcode <= REQ_ATOMIC_CAS && alloc_opcode != REQ_EVICT);
      assume (!s_rspi_valid || holds[s_rspi_htxn]);
      assume (!s_dati_valid || holds[s_dati_htxn]);
      assume (!mrd_done_valid || holds[mrd_done_trk]);
      assume (!mwr_done_valid || holds[mwr_done_trk]);
      assume ((snp_done & ~holds) == 0);
      assume ((amo_iss_grant & ~(amo_iss_req | amo_iss_err)) == 0);
      assume ((amo_iss_grant & (amo_iss_grant - 1'b1)) == 0);
      assume ((amo_job_done & ~amo_job_req) == 0);
      assume ((amo_res_sent & ~issued_reg) == 0);
    end
  end

  // PROPERTIES
  always @* begin
    if (checking) begin
      a_setq_members: assert (ok_members);
      a_setq_busy: assert (ok_busy);
      a_setq_set: assert (ok_set);
      a_setq_head: assert (ok_head);
      a_setq_link: assert (ok_link);
      a_setq_tail: assert (ok_tail);
      a_setq_served: assert (ok_served);
      a_setq_accept_head: assert (ok_accept_head);
      a_setq_claim: assert (ok_claim);
      a_setq_one_join: assert ((join_me & (join_me - 1'b1)) == 0);
    end
  end

`ifdef LEMMAS
  // INDUCTION LEMMAS
  // Where each tracker's lookup is: held by admission, in the op stage of the
  // arbiter, or in one of the four directory stages. A waiter that is not the
  // head never has one, and the answers carried down the pipeline still cover
  // the waiters of the op's set.
  reg [NUM_REQ_TRK-1:0] at_aop;
  reg [NUM_REQ_TRK-1:0] at_top;
  reg [NUM_REQ_TRK-1:0] at_stage[1:4];
  reg [NUM_REQ_TRK-1:0] set_has_waiter[1:4];
  reg [2:0] places[0:NUM_REQ_TRK-1];
  reg ok_wait_live;
  reg ok_live_busy;
  reg ok_free_idle;
  reg ok_fly_pending;
  reg ok_pending_unissued;
  reg ok_chained_quiet;
  reg ok_places;
  reg ok_one_place;
  reg ok_own_answer;
  reg ok_held_answer;
  reg ok_order;
  reg ok_op_line;
  integer k;

  wire top_slot_lookup = dut.u_top.valid_reg && !dut.u_top.hi_reg;
  wire [TRK_W-1:0] top_slot_trk = dut.u_top.idx_reg;
  wire [NUM_TRK-1:0] top_pick = dut.u_top.pick_reg;
  wire ok_one_pick = (top_pick & (top_pick - 1'b1)) == 0;
  // A fix-up, clear or stash pass carries its own kind, which is never a lookup.
  wire ok_pass_kind = !(dut.u_top.valid_reg && dut.u_top.hi_reg) || (m_top_kind != DOP_LOOKUP);

  always @* begin
    ok_wait_live = 1'b1;
    ok_live_busy = 1'b1;
    ok_free_idle = 1'b1;
    ok_fly_pending = 1'b1;
    ok_pending_unissued = 1'b1;
    ok_chained_quiet = 1'b1;
    ok_places = 1'b1;
    ok_one_place = 1'b1;
    ok_own_answer = 1'b1;
    ok_held_answer = 1'b1;
    ok_order = 1'b1;
    ok_op_line = 1'b1;
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      at_aop[t] = aop_valid_reg && aop_trk_reg == t;
      at_top[t] = top_slot_lookup && top_slot_trk == t;
      for (k = 1; k <= 4; k = k + 1) begin
        at_stage[k][t] = stage_valid[k] && stage_kind[k] == DOP_LOOKUP && stage_trk[k] == t;
        set_has_waiter[k][t] = m_wait_reg[t]
            && m_set_reg[t] == stage_line[k][LINE_SET_LSB+:SET_W];
      end
      places[t] = at_aop[t] + at_top[t] + at_stage[1][t] + at_stage[2][t] + at_stage[3][t]
          + at_stage[4][t];

      if (q_wait[t] && !(q_busy[t] && e_live[t] && e_pend[t])) ok_wait_live = 1'b0;
      if (e_live[t] && !q_busy[t]) ok_live_busy = 1'b0;
      if (!q_busy[t] && (e_pend[t] || e_fly[t])) ok_free_idle = 1'b0;
      if (q_busy[t] && e_pend[t] && !e_live[t]) ok_free_idle = 1'b0;
      if (e_fly[t] && !e_pend[t]) ok_fly_pending = 1'b0;
      if ((e_pend[t] && (e_issued[t] || e_read_due[t])) || e_res_mode[t]) ok_pending_unissued = 1'b0;
      if (q_wait[t] && q_chained[t] && !(e_bounced[t] && e_why_busy[t] && !e_fly[t]))
        ok_chained_quiet = 1'b0;
      if (e_fly[t] != (places[t] != 0)) ok_places = 1'b0;
      if ((at_aop[t] && aop_line_reg != trk_line[t*LINE_W+:LINE_W])
          || (at_top[t] && m_top_line != trk_line[t*LINE_W+:LINE_W])) ok_op_line = 1'b0;
      for (k = 1; k <= 4; k = k + 1) begin
        if (at_stage[k][t] && stage_line[k] != trk_line[t*LINE_W+:LINE_W]) ok_op_line = 1'b0;
      end
      if (places[t] > 1) ok_one_place = 1'b0;

      for (k = 2; k <= 3; k = k + 1) begin
        if (at_stage[k][t] && stage_own[k] != m_wait_reg[t]) ok_own_answer = 1'b0;
        if (at_stage[k][t] && !m_wait_reg[t] && (|set_has_waiter[k])
            && !(stage_held[k] || stage_window[k])) ok_held_answer = 1'b0;
      end
      if (at_stage[4][t] && !m_wait_reg[t] && (|set_has_waiter[4]) && !held4_reg)
        ok_held_answer = 1'b0;

      if (m_wait_reg[t] && older_reg[t][t]) ok_order = 1'b0;
      if (m_wait_reg[t] && passed_reg[t] > ahead_join_reg[t]) ok_order = 1'b0;
      for (u = 0; u < NUM_REQ_TRK; u = u + 1) begin
        if (m_wait_reg[t] && same_set[t][u] && older_reg[t][u] == older_reg[u][t]) ok_order = 1'b0;
      end
    end
  end

  always @* begin
    if (checking) begin
      l_wait_live: assert (ok_wait_live);
      l_live_busy: assert (ok_live_busy);
      l_free_idle: assert (ok_free_idle);
      l_fly_pending: assert (ok_fly_pending);
      l_pending_unissued: assert (ok_pending_unissued);
      l_chained_quiet: assert (ok_chained_quiet);
      l_places: assert (ok_places);
      l_one_place: assert (ok_one_place);
      l_own_answer: assert (ok_own_answer);
      l_held_answer: assert (ok_held_answer);
      l_order: assert (ok_order);
      l_one_pick: assert (ok_one_pick);
      l_pass_kind: assert (ok_pass_kind);
      l_op_line: assert (ok_op_line);
    end
  end
`endif

  // REACHABILITY
  always @* begin
    if (checking) begin
      c_three_waiters: cover (seen_three_waiters);
      c_join_behind: cover (seen_join_behind);
      c_head_claims: cover (seen_head_claims);
      c_join_as_head_window: cover (seen_join_as_head_window);
      c_rebounce: cover (seen_rebounce);
      c_window_bounce: cover (seen_window_bounce);
      c_victim_ahead: cover (seen_victim_ahead);
      c_joins_back_to_back: cover (seen_joins_back_to_back);
    end
  end
`endif

endmodule
