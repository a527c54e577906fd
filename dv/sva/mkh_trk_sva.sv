module mkh_trk_sva #(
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
    probe_line,
    probe_hit,
    probe_tail,
    trk_free,
    alloc_valid,
    alloc_trk,
    alloc_opcode,
    alloc_src,
    alloc_txn,
    alloc_addr,
    alloc_qos,
    alloc_amo_op,
    alloc_amo_size,
    alloc_pred_valid,
    alloc_pred,
    m_top_valid,
    m_top_ready,
    m_top_kind,
    m_top_trk,
    m_top_opcode,
    m_top_line,
    m_top_agent,
    m_top_txn,
    bw_set,
    bw_mask,
    vic_free,
    vic_resv_valid,
    vic_resv_trk,
    vic_live,
    vic_line,
    res_valid,
    res_trk,
    res_kind,
    res_bounce,
    res_bounce_why,
    res_reply,
    res_grant,
    res_snoop,
    res_mem_rd,
    res_mem_wr,
    res_way_valid,
    res_set,
    res_way,
    vc_valid,
    vc_sel,
    vc_line,
    vc_state,
    vc_shr,
    s_rspi_valid,
    s_rspi_opcode,
    s_rspi_src,
    s_rspi_htxn,
    s_dati_valid,
    s_dati_opcode,
    s_dati_src,
    s_dati_htxn,
    s_dati_beat,
    m_tjob_valid,
    m_tjob_ready,
    m_tjob_trk,
    m_tjob_opcode,
    m_tjob_line,
    m_tjob_mode,
    m_tjob_list,
    m_tjob_excl_valid,
    m_tjob_excl,
    m_tjob_fwd_id,
    m_tjob_fwd_txn,
    snp_done,
    snp_sum,
    m_mreq_valid,
    m_mreq_ready,
    m_mreq_write,
    m_mreq_partial,
    m_mreq_trk,
    m_mreq_line,
    mrd_done_valid,
    mrd_done_trk,
    mrd_done_err,
    mwr_done_valid,
    mwr_done_trk,
    mwr_done_err,
    m_trsp_valid,
    m_trsp_ready,
    m_trsp_opcode,
    m_trsp_tgt,
    m_trsp_txn,
    m_trsp_htxn,
    m_trsp_state,
    m_trsp_status,
    m_cdreq_valid,
    m_cdreq_ready,
    m_cdreq_trk,
    m_cdreq_tgt,
    m_cdreq_txn,
    m_cdreq_state,
    m_cdreq_status,
    dbuf_busy,
    busy,
    live,
    chained,
    lookup_pending,
    has_succ,
    line,
    vc_probe,
    bounce_nv,
    wait_valid,
    wait_ready,
    wait_take,
    eop_queued_reg,
    eop_resv,
    eop_want_reg,
    resv_valid_reg,
    resv_eop_reg,
    resv_trk_reg,
    mreq_held,
    cd_held,
    trsp_held,
    trsp_trk,
    sjob_valid,
    vjob_valid,
    job_take,
    job_stash
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [LINE_W-1:0] probe_line;
  input wire probe_hit;
  input wire [TRK_W-1:0] probe_tail;
  input wire [NUM_TRK-1:0] trk_free;
  input wire alloc_valid;
  input wire [TRK_W-1:0] alloc_trk;
  input wire [REQ_OP_W-1:0] alloc_opcode;
  input wire [AGENT_W-1:0] alloc_src;
  input wire [TXN_W-1:0] alloc_txn;
  input wire [ADDR_W-1:0] alloc_addr;
  input wire alloc_qos;
  input wire [AMO_OP_W-1:0] alloc_amo_op;
  input wire [AMO_SIZE_W-1:0] alloc_amo_size;
  input wire alloc_pred_valid;
  input wire [TRK_W-1:0] alloc_pred;
  input wire m_top_valid;
  input wire m_top_ready;
  input wire [DOP_W-1:0] m_top_kind;
  input wire [TRK_W-1:0] m_top_trk;
  input wire [REQ_OP_W-1:0] m_top_opcode;
  input wire [LINE_W-1:0] m_top_line;
  input wire [AGENT_W-1:0] m_top_agent;
  input wire [TXN_W-1:0] m_top_txn;
  input wire [SET_W-1:0] bw_set;
  input wire [NUM_WAYS-1:0] bw_mask;
  input wire [NUM_VIC-1:0] vic_free;
  input wire [NUM_VIC-1:0] vic_resv_valid;
  input wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  input wire [NUM_VIC-1:0] vic_live;
  input wire [NUM_VIC*LINE_W-1:0] vic_line;
  input wire res_valid;
  input wire [TRK_W-1:0] res_trk;
  input wire [DOP_W-1:0] res_kind;
  input wire res_bounce;
  input wire [BNC_W-1:0] res_bounce_why;
  input wire [RPL_W-1:0] res_reply;
  input wire [LST_W-1:0] res_grant;
  input wire res_snoop;
  input wire res_mem_rd;
  input wire res_mem_wr;
  input wire res_way_valid;
  input wire [SET_W-1:0] res_set;
  input wire [WAY_W-1:0] res_way;
  input wire vc_valid;
  input wire [NUM_VIC-1:0] vc_sel;
  input wire [LINE_W-1:0] vc_line;
  input wire [STATE_W-1:0] vc_state;
  input wire [SHR_W-1:0] vc_shr;
  input wire s_rspi_valid;
  input wire [RSPI_OP_W-1:0] s_rspi_opcode;
  input wire [AGENT_W-1:0] s_rspi_src;
  input wire [TRK_W-1:0] s_rspi_htxn;
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [AGENT_W-1:0] s_dati_src;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire m_tjob_valid;
  input wire m_tjob_ready;
  input wire [TRK_W-1:0] m_tjob_trk;
  input wire [SNP_OP_W-1:0] m_tjob_opcode;
  input wire [LINE_W-1:0] m_tjob_line;
  input wire [SJOB_MODE_W-1:0] m_tjob_mode;
  input wire [SHR_W-1:0] m_tjob_list;
  input wire m_tjob_excl_valid;
  input wire [AGENT_W-1:0] m_tjob_excl;
  input wire [AGENT_W-1:0] m_tjob_fwd_id;
  input wire [TXN_W-1:0] m_tjob_fwd_txn;
  input wire [NUM_TRK-1:0] snp_done;
  input wire [NUM_TRK*SUM_W-1:0] snp_sum;
  input wire m_mreq_valid;
  input wire m_mreq_ready;
  input wire m_mreq_write;
  input wire m_mreq_partial;
  input wire [TRK_W-1:0] m_mreq_trk;
  input wire [LINE_W-1:0] m_mreq_line;
  input wire mrd_done_valid;
  input wire [TRK_W-1:0] mrd_done_trk;
  input wire mrd_done_err;
  input wire mwr_done_valid;
  input wire [TRK_W-1:0] mwr_done_trk;
  input wire mwr_done_err;
  input wire m_trsp_valid;
  input wire m_trsp_ready;
  input wire [RSPO_OP_W-1:0] m_trsp_opcode;
  input wire [AGENT_W-1:0] m_trsp_tgt;
  input wire [TXN_W-1:0] m_trsp_txn;
  input wire [TRK_W-1:0] m_trsp_htxn;
  input wire [LST_W-1:0] m_trsp_state;
  input wire [STS_W-1:0] m_trsp_status;
  input wire m_cdreq_valid;
  input wire m_cdreq_ready;
  input wire [TRK_W-1:0] m_cdreq_trk;
  input wire [AGENT_W-1:0] m_cdreq_tgt;
  input wire [TXN_W-1:0] m_cdreq_txn;
  input wire [LST_W-1:0] m_cdreq_state;
  input wire [STS_W-1:0] m_cdreq_status;
  input wire [NUM_TRK-1:0] dbuf_busy;
  input wire [NUM_TRK-1:0] busy;
  input wire [NUM_TRK-1:0] live;
  input wire [NUM_TRK-1:0] chained;
  input wire [NUM_TRK-1:0] lookup_pending;
  input wire [NUM_TRK-1:0] has_succ;
  input wire [NUM_TRK*LINE_W-1:0] line;
  input wire vc_probe;
  input wire bounce_nv;
  input wire wait_valid;
  input wire wait_ready;
  input wire wait_take;
  input wire eop_queued_reg;
  input wire eop_resv;
  input wire eop_want_reg;
  input wire [NUM_VIC-1:0] resv_valid_reg;
  input wire [NUM_VIC-1:0] resv_eop_reg;
  input wire [NUM_VIC*TRK_W-1:0] resv_trk_reg;
  input wire [NUM_TRK-1:0] mreq_held;
  input wire [NUM_TRK-1:0] cd_held;
  input wire [NUM_TRK-1:0] trsp_held;
  input wire [TRK_W-1:0] trsp_trk;  // tracker of the response, also when htxn is zero
  input wire sjob_valid;  // a stash offer waits for the job input
  input wire vjob_valid;  // a victim job waits for the job input
  input wire job_take;
  input wire job_stash;  // the job input's turn is the stash offer's

  localparam [TRK_W-1:0] LAST_REQ = NUM_REQ_TRK[TRK_W-1:0] - 1'b1;

  // CHECKER STATE
  // holder: on its line and past its lookup (victims hold from creation)
  wire [NUM_TRK-1:0] holder = live & ~chained & ~lookup_pending;
  reg [LINE_W-1:0] res_line;
  reg res_conflict;
  reg vc_conflict;
  reg vc_looked_up;
  integer i;

  always @(*) begin
    res_line = {LINE_W{1'b0}};
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      if (res_trk == i[TRK_W-1:0]) begin
        res_line = line[i*LINE_W+:LINE_W];
      end
    end
    res_conflict = 1'b0;
    vc_conflict  = 1'b0;
    vc_looked_up = 1'b0;
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      if (holder[i] && (res_trk != i[TRK_W-1:0]) && (line[i*LINE_W+:LINE_W] == res_line)) begin
        res_conflict = 1'b1;
      end
      if (holder[i] && (line[i*LINE_W+:LINE_W] == vc_line)) begin
        vc_conflict = 1'b1;
      end
      if (live[i] && !lookup_pending[i] && (i < NUM_REQ_TRK)
          && (line[i*LINE_W+:LINE_W] == vc_line)) begin
        vc_looked_up = 1'b1;
      end
    end
  end

  wire lookup_ok = res_valid && (res_kind == DOP_LOOKUP) && !res_bounce;
  wire [NUM_VIC-1:0] vc_target_free = vc_sel & vic_free;

  // LINE LOCKS
  a_one_lock_at_lookup :
  assert property (@(posedge clk) disable iff (rst) lookup_ok |-> !res_conflict);

  a_one_lock_at_victim :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> !vc_conflict);

  a_victim_not_looked_up :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> !vc_looked_up);

  a_res_set_matches :
  assert property (@(posedge clk) disable iff (rst)
      lookup_ok && res_way_valid |-> res_set == res_line[LINE_SET_LSB+:SET_W]);

  // VICTIM CREATION
  a_vc_sel_onehot :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> $onehot0(vc_sel) && (vc_sel != 0));

  a_vc_target_free :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> vc_target_free == vc_sel);

  a_vc_valid_entry :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> vc_state != DIR_INV);

  a_vic_live_busy :
  assert property (@(posedge clk) disable iff (rst) (vic_live & vic_free) == 0);

  // ALLOCATION
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> alloc_trk <= LAST_REQ && !busy[alloc_trk]);

  a_alloc_trk_free_out :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> trk_free[alloc_trk]);

  a_alloc_opcode :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> alloc_opcode != REQ_EVICT);

  a_alloc_pred_live :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid && alloc_pred_valid |-> live[alloc_pred] || (vc_probe && alloc_pred > LAST_REQ));

  a_victims_never_free_out :
  assert property (@(posedge clk) disable iff (rst) trk_free[NUM_TRK-1:NUM_REQ_TRK] == 0);

  // CAM
  a_probe_tail :
  assert property (@(posedge clk) disable iff (rst)
      probe_hit && !(vc_probe && (probe_tail > LAST_REQ))
      |-> live[probe_tail] && !has_succ[probe_tail]
      && line[probe_tail*LINE_W+:LINE_W] == probe_line);

  // RESULTS AND EVENTS
  a_res_busy :
  assert property (@(posedge clk) disable iff (rst)
      res_valid && (res_kind != DOP_REPLACE) |-> busy[res_trk]);

  a_res_lookup_pending :
  assert property (@(posedge clk) disable iff (rst)
      res_valid && res_kind == DOP_LOOKUP |-> lookup_pending[res_trk]);

  a_ack_busy :
  assert property (@(posedge clk) disable iff (rst)
      s_rspi_valid && s_rspi_opcode == RSPI_COMP_ACK |-> busy[s_rspi_htxn]);

  a_data_busy :
  assert property (@(posedge clk) disable iff (rst) s_dati_valid |-> busy[s_dati_htxn]);

  a_mrd_busy :
  assert property (@(posedge clk) disable iff (rst) mrd_done_valid |-> busy[mrd_done_trk]);

  a_mwr_busy :
  assert property (@(posedge clk) disable iff (rst) mwr_done_valid |-> busy[mwr_done_trk]);

  // VICTIM RESERVATION
  a_wait_not_full :
  assert property (@(posedge clk) disable iff (rst) bounce_nv |-> wait_ready);

  a_wait_take :
  assert property (@(posedge clk) disable iff (rst) wait_take |-> wait_valid);

  // The home buffer replacement has one place at most, in the queue or reserved.
  localparam [TRK_W-1:0] EOP_TRK = NUM_TRK - 1;

  a_eop_one_place :
  assert property (@(posedge clk) disable iff (rst) !(eop_queued_reg && eop_resv));
  a_eop_one_resv :
  assert property (@(posedge clk) disable iff (rst)
      !(vic_resv_valid[0] && vic_resv_valid[1] && (vic_resv_trk[0+:TRK_W] == EOP_TRK)
      && (vic_resv_trk[TRK_W+:TRK_W] == EOP_TRK)));

  genvar v;
  generate
    for (v = 0; v < NUM_VIC; v = v + 1) begin : g_resv
      a_resv_waiting :
      assert property (@(posedge clk) disable iff (rst)
          vic_resv_valid[v] && (vic_resv_trk[v*TRK_W+:TRK_W] != EOP_TRK)
          |-> busy[vic_resv_trk[v*TRK_W+:TRK_W]] && lookup_pending[vic_resv_trk[v*TRK_W+:TRK_W]]);

      // No reservation is lost: it ends only with its holder's next result, or for the
      // replacement when no line is needed any more.
      a_resv_kept :
      assert property (@(posedge clk) disable iff (rst)
          resv_valid_reg[v] && !(res_valid && ((res_kind == DOP_LOOKUP) || (res_kind == DOP_REPLACE))
          && (res_trk == resv_trk_reg[v*TRK_W+:TRK_W])) && !(resv_eop_reg[v] && !eop_want_reg)
          |=> resv_valid_reg[v]);
      a_resv_eop_index :
      assert property (@(posedge clk) disable iff (rst)
          resv_valid_reg[v] |-> resv_eop_reg[v] == (resv_trk_reg[v*TRK_W+:TRK_W] == EOP_TRK));
    end
  endgenerate

  // DATA BEATS
  // Each write beat arrives once per transaction, and only for a write or an
  // atomic's operand.
  reg [NUM_TRK-1:0] beat0_seen;
  reg [NUM_TRK-1:0] beat1_seen;
  reg [NUM_TRK*REQ_OP_W-1:0] op_seen;

  always @(posedge clk) begin
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      if (rst || (alloc_valid && alloc_trk == i[TRK_W-1:0])) begin
        beat0_seen[i] <= 1'b0;
        beat1_seen[i] <= 1'b0;
      end else if (s_dati_valid && s_dati_opcode == DATI_WRITE && s_dati_htxn == i[TRK_W-1:0]) begin
        if (s_dati_beat) begin
          beat1_seen[i] <= 1'b1;
        end else begin
          beat0_seen[i] <= 1'b1;
        end
      end
      if (alloc_valid && alloc_trk == i[TRK_W-1:0]) begin
        op_seen[i*REQ_OP_W+:REQ_OP_W] <= alloc_opcode;
      end
    end
  end

  wire dati_write = s_dati_valid && s_dati_opcode == DATI_WRITE;
  wire [REQ_OP_W-1:0] dati_op = op_seen[s_dati_htxn*REQ_OP_W+:REQ_OP_W];

  a_beat_once :
  assert property (@(posedge clk) disable iff (rst)
      dati_write |-> !(s_dati_beat ? beat1_seen[s_dati_htxn] : beat0_seen[s_dati_htxn]));

  a_beat_for_write :
  assert property (@(posedge clk) disable iff (rst)
      dati_write |-> dati_op == REQ_WRITE_BACK || dati_op == REQ_WRITE_PARTIAL
      || dati_op == REQ_WRITE_STASH || dati_op == REQ_ATOMIC_ALU || dati_op == REQ_ATOMIC_CAS);

  // OUTPUT HANDSHAKES
  a_top_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_top_valid && !m_top_ready |=> m_top_valid && $stable(
      m_top_kind
  ) && $stable(
      m_top_trk
  ) && $stable(
      m_top_opcode
  ) && $stable(
      m_top_line
  ) && $stable(
      m_top_agent
  ) && $stable(
      m_top_txn
  ));

  a_trsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_trsp_valid && !m_trsp_ready |=> m_trsp_valid && $stable(
      m_trsp_opcode
  ) && $stable(
      m_trsp_tgt
  ) && $stable(
      m_trsp_txn
  ) && $stable(
      m_trsp_htxn
  ) && $stable(
      m_trsp_state
  ) && $stable(
      m_trsp_status
  ));

  a_cdreq_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cdreq_valid && !m_cdreq_ready |=> m_cdreq_valid && $stable(
      m_cdreq_trk
  ) && $stable(
      m_cdreq_tgt
  ) && $stable(
      m_cdreq_txn
  ) && $stable(
      m_cdreq_state
  ) && $stable(
      m_cdreq_status
  ));

  a_mreq_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_mreq_valid && !m_mreq_ready |=> m_mreq_valid && $stable(
      m_mreq_write
  ) && $stable(
      m_mreq_partial
  ) && $stable(
      m_mreq_trk
  ) && $stable(
      m_mreq_line
  ));

  a_tjob_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_tjob_valid && !m_tjob_ready |=> m_tjob_valid && $stable(
      m_tjob_trk
  ) && $stable(
      m_tjob_opcode
  ) && $stable(
      m_tjob_line
  ) && $stable(
      m_tjob_mode
  ) && $stable(
      m_tjob_list
  ));

  // OUTPUT CONTENTS
  a_top_lookup_head :
  assert property (@(posedge clk) disable iff (rst)
      m_top_valid && m_top_kind == DOP_LOOKUP |-> lookup_pending[m_top_trk]);

  a_top_from_busy :
  assert property (@(posedge clk) disable iff (rst) m_top_valid |-> busy[m_top_trk]);

  a_trsp_from_busy :
  assert property (@(posedge clk) disable iff (rst) m_trsp_valid |-> busy[trsp_trk]);

  a_trsp_dbid_htxn :
  assert property (@(posedge clk) disable iff (rst)
      m_trsp_valid && m_trsp_opcode != RSPO_COMP |-> m_trsp_htxn == trsp_trk);

  a_cdreq_from_busy :
  assert property (@(posedge clk) disable iff (rst) m_cdreq_valid |-> busy[m_cdreq_trk]);

  a_mreq_from_busy :
  assert property (@(posedge clk) disable iff (rst) m_mreq_valid |-> busy[m_mreq_trk]);

  // A request tracker sends only its stash offer, to the target alone.
  a_tjob_victim_fields :
  assert property (@(posedge clk) disable iff (rst)
      m_tjob_valid && m_tjob_trk > LAST_REQ |-> !m_tjob_excl_valid && m_tjob_opcode != SNP_STASH);

  a_tjob_stash_fields :
  assert property (@(posedge clk) disable iff (rst)
      m_tjob_valid && m_tjob_trk <= LAST_REQ |-> m_tjob_opcode == SNP_STASH
      && m_tjob_mode == SJOB_LIST && !m_tjob_excl_valid && m_tjob_excl == 0
      && m_tjob_fwd_id == 0 && m_tjob_fwd_txn == 0
      && m_tjob_list[SLOT_VALID_BIT] && (m_tjob_list >> SLOT_W) == 0
      && m_tjob_list[PTR_W-1:0] < NUM_CA);

  a_tjob_stash_line :
  assert property (@(posedge clk) disable iff (rst)
      m_tjob_valid && m_tjob_trk <= LAST_REQ |-> live[m_tjob_trk] && !lookup_pending[m_tjob_trk]
      && m_tjob_line == line[m_tjob_trk*LINE_W+:LINE_W]);

  // Offers and victim jobs alternate at the job input while both wait.
  a_job_turns_stash :
  assert property (@(posedge clk) disable iff (rst)
      (job_take && job_stash && vjob_valid) ##1 (job_take && sjob_valid && vjob_valid)
      |-> !job_stash);

  a_job_turns_victim :
  assert property (@(posedge clk) disable iff (rst)
      (job_take && !job_stash && sjob_valid) ##1 (job_take && sjob_valid && vjob_valid)
      |-> job_stash);

  a_job_valid :
  assert property (@(posedge clk) disable iff (rst) m_tjob_valid == (sjob_valid || vjob_valid));

  c_job_both_wait :
  cover property (@(posedge clk) disable iff (rst) sjob_valid && vjob_valid && job_take);

  a_victim_writes_full :
  assert property (@(posedge clk) disable iff (rst)
      m_mreq_valid && m_mreq_trk > LAST_REQ |-> m_mreq_write && !m_mreq_partial);

  // FREEING
  // An entry leaves only with nothing of its own left in an output register
  // or in the data buffer, and after its last AXI response.
  genvar t;
  generate
    for (t = 0; t < NUM_TRK; t = t + 1) begin : g_free
      a_free_drained :
      assert property (@(posedge clk) disable iff (rst) busy[t] ##1 !busy[t] |-> $past(
          !dbuf_busy[t] && !mreq_held[t] && !cd_held[t] && !trsp_held[t] && !live[t]
      ));

      a_live_busy :
      assert property (@(posedge clk) disable iff (rst) live[t] |-> busy[t]);
    end
  endgenerate

  // RESET
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !m_top_valid && !m_trsp_valid && !m_cdreq_valid
      && !m_mreq_valid && !m_tjob_valid && (busy == 0));

endmodule

bind mkh_trk mkh_trk_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_trk_sva (
    .clk(clk),
    .rst(rst),
    .probe_line(probe_line),
    .probe_hit(probe_hit),
    .probe_tail(probe_tail),
    .trk_free(trk_free),
    .alloc_valid(alloc_valid),
    .alloc_trk(alloc_trk),
    .alloc_opcode(alloc_opcode),
    .alloc_src(alloc_src),
    .alloc_txn(alloc_txn),
    .alloc_addr(alloc_addr),
    .alloc_qos(alloc_qos),
    .alloc_amo_op(alloc_amo_op),
    .alloc_amo_size(alloc_amo_size),
    .alloc_pred_valid(alloc_pred_valid),
    .alloc_pred(alloc_pred),
    .m_top_valid(m_top_valid),
    .m_top_ready(m_top_ready),
    .m_top_kind(m_top_kind),
    .m_top_trk(m_top_trk),
    .m_top_opcode(m_top_opcode),
    .m_top_line(m_top_line),
    .m_top_agent(m_top_agent),
    .m_top_txn(m_top_txn),
    .bw_set(bw_set),
    .bw_mask(bw_mask),
    .vic_free(vic_free),
    .vic_resv_valid(vic_resv_valid),
    .vic_resv_trk(vic_resv_trk),
    .vic_live(vic_live),
    .vic_line(vic_line),
    .res_valid(res_valid),
    .res_trk(res_trk),
    .res_kind(res_kind),
    .res_bounce(res_bounce),
    .res_bounce_why(res_bounce_why),
    .res_reply(res_reply),
    .res_grant(res_grant),
    .res_snoop(res_snoop),
    .res_mem_rd(res_mem_rd),
    .res_mem_wr(res_mem_wr),
    .res_way_valid(res_way_valid),
    .res_set(res_set),
    .res_way(res_way),
    .vc_valid(vc_valid),
    .vc_sel(vc_sel),
    .vc_line(vc_line),
    .vc_state(vc_state),
    .vc_shr(vc_shr),
    .s_rspi_valid(s_rspi_valid),
    .s_rspi_opcode(s_rspi_opcode),
    .s_rspi_src(s_rspi_src),
    .s_rspi_htxn(s_rspi_htxn),
    .s_dati_valid(s_dati_valid),
    .s_dati_opcode(s_dati_opcode),
    .s_dati_src(s_dati_src),
    .s_dati_htxn(s_dati_htxn),
    .s_dati_beat(s_dati_beat),
    .m_tjob_valid(m_tjob_valid),
    .m_tjob_ready(m_tjob_ready),
    .m_tjob_trk(m_tjob_trk),
    .m_tjob_opcode(m_tjob_opcode),
    .m_tjob_line(m_tjob_line),
    .m_tjob_mode(m_tjob_mode),
    .m_tjob_list(m_tjob_list),
    .m_tjob_excl_valid(m_tjob_excl_valid),
    .m_tjob_excl(m_tjob_excl),
    .m_tjob_fwd_id(m_tjob_fwd_id),
    .m_tjob_fwd_txn(m_tjob_fwd_txn),
    .snp_done(snp_done),
    .snp_sum(snp_sum),
    .m_mreq_valid(m_mreq_valid),
    .m_mreq_ready(m_mreq_ready),
    .m_mreq_write(m_mreq_write),
    .m_mreq_partial(m_mreq_partial),
    .m_mreq_trk(m_mreq_trk),
    .m_mreq_line(m_mreq_line),
    .mrd_done_valid(mrd_done_valid),
    .mrd_done_trk(mrd_done_trk),
    .mrd_done_err(mrd_done_err),
    .mwr_done_valid(mwr_done_valid),
    .mwr_done_trk(mwr_done_trk),
    .mwr_done_err(mwr_done_err),
    .m_trsp_valid(m_trsp_valid),
    .m_trsp_ready(m_trsp_ready),
    .m_trsp_opcode(m_trsp_opcode),
    .m_trsp_tgt(m_trsp_tgt),
    .m_trsp_txn(m_trsp_txn),
    .m_trsp_htxn(m_trsp_htxn),
    .m_trsp_state(m_trsp_state),
    .m_trsp_status(m_trsp_status),
    .m_cdreq_valid(m_cdreq_valid),
    .m_cdreq_ready(m_cdreq_ready),
    .m_cdreq_trk(m_cdreq_trk),
    .m_cdreq_tgt(m_cdreq_tgt),
    .m_cdreq_txn(m_cdreq_txn),
    .m_cdreq_state(m_cdreq_state),
    .m_cdreq_status(m_cdreq_status),
    .dbuf_busy(dbuf_busy),
    .busy(busy),
    .live(live),
    .chained(chained),
    .lookup_pending(lookup_pending),
    .has_succ(has_succ),
    .line(line),
    .vc_probe(vc_probe),
    .bounce_nv(bounce_nv),
    .wait_valid(wait_valid),
    .wait_ready(wait_ready),
    .wait_take(wait_take),
    .eop_queued_reg(eop_queued_reg),
    .eop_resv(eop_resv),
    .eop_want_reg(eop_want_reg),
    .resv_valid_reg(resv_valid_reg),
    .resv_eop_reg(resv_eop_reg),
    .resv_trk_reg(resv_trk_reg),
    .mreq_held(mreq_held),
    .cd_held(cd_held),
    .trsp_held(trsp_held),
    .trsp_trk(trsp_trk),
    .sjob_valid(sjob_valid),
    .vjob_valid(vjob_valid),
    .job_take(job_take),
    .job_stash(job_stash)
);

module mkh_trk_stash_sva #(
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
    is_ws,
    looked,
    recall,
    offer,
    data_full,
    snp_ok,
    full_line,
    dirty,
    rd_seen_reg,
    rd_err_reg,
    rspi_snp_me,
    rspi_state,
    sjob_req,
    sjob_grant,
    job_sent,
    answered,
    accept,
    fail,
    pass_done,
    ack_seen_reg,
    top_lkp_req,
    top_fix_req,
    top_kind,
    top_agent,
    stash_tgt,
    cd_req,
    cd_tgt,
    cd_state,
    cd_status,
    rd_req,
    wr_req,
    mreq_partial,
    rsp_req,
    wr_done,
    rsp_done,
    cd_done,
    release_lock
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire is_ws;
  input wire looked;
  input wire recall;
  input wire offer;
  input wire data_full;
  input wire snp_ok;
  input wire full_line;  // every byte of both beats written
  input wire dirty;  // the owner's data came with the answers
  input wire rd_seen_reg;
  input wire rd_err_reg;
  input wire rspi_snp_me;
  input wire [LST_W-1:0] rspi_state;
  input wire sjob_req;
  input wire sjob_grant;
  input wire job_sent;
  input wire answered;
  input wire accept;
  input wire fail;
  input wire pass_done;
  input wire ack_seen_reg;
  input wire top_lkp_req;
  input wire top_fix_req;
  input wire [DOP_W-1:0] top_kind;
  input wire [AGENT_W-1:0] top_agent;
  input wire [AGENT_W-1:0] stash_tgt;
  input wire cd_req;
  input wire [AGENT_W-1:0] cd_tgt;
  input wire [LST_W-1:0] cd_state;
  input wire [STS_W-1:0] cd_status;
  input wire rd_req;
  input wire wr_req;
  input wire mreq_partial;
  input wire rsp_req;
  input wire wr_done;
  input wire rsp_done;
  input wire cd_done;
  input wire release_lock;

  wire line_built = data_full && snp_ok && (full_line || dirty || (rd_seen_reg && !rd_err_reg));

  // OFFER
  a_offer_from_stash :
  assert property (@(posedge clk) disable iff (rst) sjob_req |-> is_ws && looked && !recall);

  a_offer_line_complete :
  assert property (@(posedge clk) disable iff (rst) sjob_req |-> offer && line_built);

  a_offer_once :
  assert property (@(posedge clk) disable iff (rst) sjob_grant |-> sjob_req && !job_sent);

  a_no_offer_after_error :
  assert property (@(posedge clk) disable iff (rst) is_ws && fail |-> !sjob_req && !job_sent);

  a_answer_state :
  assert property (@(posedge clk) disable iff (rst)
      offer && rspi_snp_me && job_sent && !answered |-> rspi_state == LST_M || rspi_state == LST_I);

  // MEMORY
  // The merge read leaves once, after both beats and every answer without data.
  a_read_after_build :
  assert property (@(posedge clk) disable iff (rst)
      is_ws && !recall && rd_req |-> offer && data_full && snp_ok && !full_line && !dirty);

  a_no_write_on_accept :
  assert property (@(posedge clk) disable iff (rst) offer && accept |-> !wr_req);

  a_write_after_decline :
  assert property (@(posedge clk) disable iff (rst)
      offer && wr_req |-> (answered && !accept && !mreq_partial) || (fail && mreq_partial));

  // COMPLETION TO THE WRITER AND DATA TO THE TARGET
  a_comp_after_build :
  assert property (@(posedge clk) disable iff (rst)
      offer && rsp_req |-> line_built || (fail && wr_done));

  a_data_after_accept :
  assert property (@(posedge clk) disable iff (rst) is_ws && cd_req |-> offer && accept);

  a_data_to_target :
  assert property (@(posedge clk) disable iff (rst)
      is_ws && cd_req |-> cd_tgt == stash_tgt && cd_state == LST_M && cd_status == STS_OK);

  // DIRECTORY PASSES
  a_target_in_ops :
  assert property (@(posedge clk) disable iff (rst)
      is_ws && (top_lkp_req || top_fix_req) |-> top_agent == stash_tgt);

  a_confirm_after_accept :
  assert property (@(posedge clk) disable iff (rst)
      is_ws && top_fix_req && top_kind == DOP_STASH_CONFIRM |-> offer && accept);

  a_free_after_decline :
  assert property (@(posedge clk) disable iff (rst)
      is_ws && top_fix_req && top_kind == DOP_STASH_FREE |-> offer && ((answered && !accept) || fail));

  a_pass_kind :
  assert property (@(posedge clk) disable iff (rst)
      is_ws && top_fix_req |-> top_kind == DOP_STASH_CONFIRM || top_kind == DOP_STASH_FREE);

  // LINE LOCK
  // The lock is held until the stash ends: confirm and CompAck on an accept, free
  // and the write taken otherwise, and the writer's Comp sent.
  a_lock_held :
  assert property (@(posedge clk) disable iff (rst)
      offer && release_lock |-> pass_done && rsp_done
      && (accept ? (ack_seen_reg && cd_done) : wr_done));

  c_stash_accept :
  cover property (@(posedge clk) disable iff (rst) offer && accept && release_lock);
  c_stash_decline :
  cover property (@(posedge clk) disable iff (rst) offer && answered && !accept && release_lock);
  c_stash_read_error :
  cover property (@(posedge clk) disable iff (rst) offer && fail && release_lock);
  c_stash_merge_read :
  cover property (@(posedge clk) disable iff (rst) offer && rd_req);

endmodule

bind mkh_trk_entry mkh_trk_stash_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_trk_stash_sva (
    .clk         (clk),
    .rst         (rst),
    .is_ws       (is_ws),
    .looked      (looked),
    .recall      (recall),
    .offer       (offer),
    .data_full   (data_full),
    .snp_ok      (snp_ok),
    .full_line   (u_stash.full0_reg && u_stash.full1_reg),
    .dirty       (u_stash.dirty_reg),
    .rd_seen_reg (rd_seen_reg),
    .rd_err_reg  (rd_err_reg),
    .rspi_snp_me (rspi_snp_me),
    .rspi_state  (rspi_state),
    .sjob_req    (sjob_req),
    .sjob_grant  (sjob_grant),
    .job_sent    (st_job_sent),
    .answered    (st_answered),
    .accept      (st_accept),
    .fail        (st_fail),
    .pass_done   (st_pass_done),
    .ack_seen_reg(ack_seen_reg),
    .top_lkp_req (top_lkp_req),
    .top_fix_req (top_fix_req),
    .top_kind    (top_kind),
    .top_agent   (top_agent),
    .stash_tgt   (stash_tgt),
    .cd_req      (cd_req),
    .cd_tgt      (cd_tgt),
    .cd_state    (cd_state),
    .cd_status   (cd_status),
    .rd_req      (rd_req),
    .wr_req      (wr_req),
    .mreq_partial(mreq_partial),
    .rsp_req     (rsp_req),
    .wr_done     (wr_done),
    .rsp_done    (rsp_done),
    .cd_done     (cd_done),
    .release_lock(release_lock)
);

module mkh_trk_release_sva #(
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
    busy_reg,
    release_lock,
    free_ok,
    lkp_ok,
    res_snoop,
    snp_exp_reg,
    snp_seen_reg,
    snp_done_me,
    offer_sent,
    offer_answered
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire busy_reg;
  input wire release_lock;
  input wire free_ok;
  input wire lkp_ok;
  input wire res_snoop;
  input wire snp_exp_reg;
  input wire snp_seen_reg;
  input wire snp_done_me;
  input wire offer_sent;  // the stash offer's job has been granted
  input wire offer_answered;

  wire answers_out = snp_exp_reg && !snp_seen_reg;

  // LINE LOCK
  // Whatever the opcode and whatever its read returned, the line stays held until
  // the lookup's job has closed.
  a_lock_kept_for_answers :
  assert property (@(posedge clk) disable iff (rst) release_lock |-> !answers_out);

  // FREEING
  a_free_after_answers :
  assert property (@(posedge clk) disable iff (rst)
      free_ok |-> !answers_out && (!offer_sent || offer_answered));

  // A completion lands only on a tracker with a job out. One left over from a tracker
  // freed too early would land on the next transaction of the same index.
  a_done_owned :
  assert property (@(posedge clk) disable iff (rst)
      snp_done_me |-> busy_reg && (answers_out || (lkp_ok && res_snoop) || offer_sent));

endmodule

bind mkh_trk_entry mkh_trk_release_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_trk_release_sva (
    .clk           (clk),
    .rst           (rst),
    .busy_reg      (busy_reg),
    .release_lock  (release_lock),
    .free_ok       (free_ok),
    .lkp_ok        (lkp_ok),
    .res_snoop     (res_snoop),
    .snp_exp_reg   (snp_exp_reg),
    .snp_seen_reg  (snp_seen_reg),
    .snp_done_me   (snp_done_me),
    .offer_sent    (st_job_sent),
    .offer_answered(st_answered)
);

module mkh_trk_snoop_sva #(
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
    busy,
    live,
    counting
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] busy;  // request and victim trackers
  input wire [NUM_TRK-1:0] live;
  input wire [NUM_TRK-1:0] counting;  // the snoop engine still expects answers

  // LOCKS AND ENTRIES AGAINST THE SNOOP ENGINE
  // The previous cycle is kept in registers, so one check covers every tracker.
  reg [NUM_TRK-1:0] held_counting;
  reg [NUM_TRK-1:0] busy_counting;

  always @(posedge clk) begin
    if (rst) begin
      held_counting <= {NUM_TRK{1'b0}};
      busy_counting <= {NUM_TRK{1'b0}};
    end else begin
      held_counting <= live & counting;
      busy_counting <= busy & counting;
    end
  end

  a_lock_kept_while_counting :
  assert property (@(posedge clk) disable iff (rst) (held_counting & ~live) == {NUM_TRK{1'b0}});

  a_busy_kept_while_counting :
  assert property (@(posedge clk) disable iff (rst) (busy_counting & ~busy) == {NUM_TRK{1'b0}});

endmodule

bind mkh_home mkh_trk_snoop_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_trk_snoop_sva (
    .clk     (clk),
    .rst     (rst),
    .busy    (u_trk.busy),
    .live    (u_trk.live),
    .counting(u_snoop_eng.busy)
);
