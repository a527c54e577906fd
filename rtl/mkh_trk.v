// Transaction trackers: line CAM, wait chains, line locks and per-tracker flows.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_trk #(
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
    probe_tail_amo,
    trk_free,
    trk_line,
    alloc_valid,
    alloc_res,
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
    alloc_stash_tgt,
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
    bw_trk,
    bw_held,
    bw_own_wait,
    eop_want,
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
    s_rspi_state,
    s_rspi_txn,
    s_dati_valid,
    s_dati_opcode,
    s_dati_src,
    s_dati_htxn,
    s_dati_beat,
    s_dati_be,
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
    amo_iss_req,
    amo_iss_err,
    amo_iss_grant,
    amo_res_sent,
    amo_job_req,
    amo_job_kind,
    amo_job_done,
    amo_drop
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // admission
  input wire [LINE_W-1:0] probe_line;
  output wire probe_hit;
  output wire [TRK_W-1:0] probe_tail;
  output wire probe_tail_amo;  // the tail of the line is an atomic
  output wire [NUM_TRK-1:0] trk_free;
  output wire [NUM_TRK*LINE_W-1:0] trk_line;
  input wire alloc_valid;
  input wire alloc_res;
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
  input wire [AGENT_W-1:0] alloc_stash_tgt;

  // directory ops: replays, woken chain heads, fix-up and clear passes
  output wire m_top_valid;
  input wire m_top_ready;
  output wire [DOP_W-1:0] m_top_kind;
  output wire [TRK_W-1:0] m_top_trk;
  output wire [REQ_OP_W-1:0] m_top_opcode;
  output wire [LINE_W-1:0] m_top_line;
  output wire [AGENT_W-1:0] m_top_agent;
  output wire [TXN_W-1:0] m_top_txn;

  // busy-way query from D1
  input wire [SET_W-1:0] bw_set;
  output wire [NUM_WAYS-1:0] bw_mask;
  input wire [TRK_W-1:0] bw_trk;
  output wire bw_held;  // another tracker heads the queue of bw_set
  output wire bw_own_wait;  // the tracker of the op waits in a set queue

  // the far-atomic engine needs a home buffer line replaced
  input wire eop_want;

  // victim trackers seen by D3
  output wire [NUM_VIC-1:0] vic_free;
  output wire [NUM_VIC-1:0] vic_resv_valid;
  output wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  output wire [NUM_VIC-1:0] vic_live;
  output wire [NUM_VIC*LINE_W-1:0] vic_line;

  // lookup results from D4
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

  // victim creation from D4
  input wire vc_valid;
  input wire [NUM_VIC-1:0] vc_sel;
  input wire [LINE_W-1:0] vc_line;
  input wire [STATE_W-1:0] vc_state;
  input wire [SHR_W-1:0] vc_shr;

  // responses and data in
  input wire s_rspi_valid;
  input wire [RSPI_OP_W-1:0] s_rspi_opcode;
  input wire [AGENT_W-1:0] s_rspi_src;
  input wire [TRK_W-1:0] s_rspi_htxn;
  input wire [LST_W-1:0] s_rspi_state;
  input wire [TXN_W-1:0] s_rspi_txn;
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [AGENT_W-1:0] s_dati_src;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [BE_W-1:0] s_dati_be;

  // snoop jobs of victims and stash offers
  output wire m_tjob_valid;
  input wire m_tjob_ready;
  output wire [TRK_W-1:0] m_tjob_trk;
  output wire [SNP_OP_W-1:0] m_tjob_opcode;
  output wire [LINE_W-1:0] m_tjob_line;
  output wire [SJOB_MODE_W-1:0] m_tjob_mode;
  output wire [SHR_W-1:0] m_tjob_list;
  output wire m_tjob_excl_valid;
  output wire [AGENT_W-1:0] m_tjob_excl;
  output wire [AGENT_W-1:0] m_tjob_fwd_id;
  output wire [TXN_W-1:0] m_tjob_fwd_txn;

  // snoop completions
  input wire [NUM_TRK-1:0] snp_done;
  input wire [NUM_TRK*SUM_W-1:0] snp_sum;

  // memory requests, accepted when held in order
  output wire m_mreq_valid;
  input wire m_mreq_ready;
  output wire m_mreq_write;
  output wire m_mreq_partial;
  output wire [TRK_W-1:0] m_mreq_trk;
  output wire [LINE_W-1:0] m_mreq_line;
  input wire mrd_done_valid;
  input wire [TRK_W-1:0] mrd_done_trk;
  input wire mrd_done_err;
  input wire mwr_done_valid;
  input wire [TRK_W-1:0] mwr_done_trk;
  input wire mwr_done_err;

  // responses to the mesh port
  output wire m_trsp_valid;
  input wire m_trsp_ready;
  output wire [RSPO_OP_W-1:0] m_trsp_opcode;
  output wire [AGENT_W-1:0] m_trsp_tgt;
  output wire [TXN_W-1:0] m_trsp_txn;
  output wire [TRK_W-1:0] m_trsp_htxn;
  output wire [LST_W-1:0] m_trsp_state;
  output wire [STS_W-1:0] m_trsp_status;

  // CompData requests to the data buffer
  output wire m_cdreq_valid;
  input wire m_cdreq_ready;
  output wire [TRK_W-1:0] m_cdreq_trk;
  output wire [AGENT_W-1:0] m_cdreq_tgt;
  output wire [TXN_W-1:0] m_cdreq_txn;
  output wire [LST_W-1:0] m_cdreq_state;
  output wire [STS_W-1:0] m_cdreq_status;
  input wire [NUM_TRK-1:0] dbuf_busy;

  // far-atomic engine
  output wire [NUM_TRK-1:0] amo_iss_req;
  output wire [NUM_TRK-1:0] amo_iss_err;
  input wire [NUM_TRK-1:0] amo_iss_grant;
  input wire [NUM_TRK-1:0] amo_res_sent;
  output wire [NUM_TRK-1:0] amo_job_req;
  output wire [NUM_TRK*AJOB_W-1:0] amo_job_kind;
  input wire [NUM_TRK-1:0] amo_job_done;
  input wire [NUM_TRK-1:0] amo_drop;

  localparam TOP_W = DOP_W + AGENT_W + REQ_OP_W + LINE_W + TXN_W;
  localparam TRSP_W = RSPO_OP_W + AGENT_W + TXN_W + LST_W;
  localparam SJOB_W = PTR_W + LINE_W;
  localparam CD_W = AGENT_W + TXN_W + LST_W + STS_W;
  localparam MREQ_W = 2 + LINE_W;
  localparam [TRK_W-1:0] VIC0_TRK = NUM_REQ_TRK[TRK_W-1:0];
  localparam [TRK_W-1:0] VIC1_TRK = VIC0_TRK + 1'b1;
  localparam [TRK_W-1:0] EOP_TRK = VIC1_TRK;  // the index a home buffer replacement carries

  // The atomic engine keeps the atomic fields, and the QoS class only steers
  // admission.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_alloc = alloc_qos ^ (^alloc_amo_op) ^ (^alloc_amo_size) ^ (^alloc_addr[OFFSET_W-1:0]);
  // Write errors are logged by the memory port, and the tracker frees on B either way.
  wire unused_mwr = mwr_done_err;
  // Only the data, not-forwarded and was-evicting summary bits steer a flow.
  wire unused_sum = ^snp_sum;
  // verilator lint_on UNUSEDSIGNAL

  wire [LINE_W-1:0] alloc_line = alloc_addr[ADDR_W-1:OFFSET_W];
  wire dati_be_full = &s_dati_be;
  wire [TRK_W-1:0] vc_trk = vc_sel[1] ? VIC1_TRK : VIC0_TRK;

  // EVENT DECODE
  reg [NUM_REQ_TRK-1:0] alloc_me;
  reg [NUM_TRK-1:0] alloc_link;
  reg [NUM_REQ_TRK-1:0] res_me;
  reg [NUM_REQ_TRK-1:0] ack_me;
  reg [NUM_REQ_TRK-1:0] rspi_snp_me;
  reg [NUM_REQ_TRK-1:0] dati_wr_me;
  reg [NUM_REQ_TRK-1:0] dati_snp_me;
  reg [NUM_REQ_TRK-1:0] rd_done_me;
  reg [NUM_TRK-1:0] wr_done_me;
  reg [NUM_TRK-1:0] sum_data;
  reg [NUM_REQ_TRK-1:0] sum_not_fwd;
  reg [NUM_REQ_TRK-1:0] sum_evicting;
  integer t;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      alloc_link[t] = alloc_valid && alloc_pred_valid && (alloc_pred == t[TRK_W-1:0]);
      wr_done_me[t] = mwr_done_valid && (mwr_done_trk == t[TRK_W-1:0]);
      sum_data[t]   = snp_sum[t*SUM_W+SUM_DATA];
    end
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      alloc_me[t] = alloc_valid && (alloc_trk == t[TRK_W-1:0]);
      res_me[t] = res_valid && (res_trk == t[TRK_W-1:0]);
      ack_me[t] = s_rspi_valid && (s_rspi_opcode == RSPI_COMP_ACK) && (s_rspi_htxn == t[TRK_W-1:0]);
      rspi_snp_me[t] = s_rspi_valid && (s_rspi_opcode == RSPI_SNP_RESP)
          && (s_rspi_htxn == t[TRK_W-1:0]);
      dati_wr_me[t] = s_dati_valid && (s_dati_opcode == DATI_WRITE) && (s_dati_htxn == t[TRK_W-1:0]);
      dati_snp_me[t] = s_dati_valid && (s_dati_opcode == DATI_SNP_RESP)
          && (s_dati_htxn == t[TRK_W-1:0]);
      rd_done_me[t] = mrd_done_valid && (mrd_done_trk == t[TRK_W-1:0]);
      sum_not_fwd[t] = snp_sum[t*SUM_W+SUM_NOT_FWD];
      sum_evicting[t] = snp_sum[t*SUM_W+SUM_EVICTING];
    end
  end


  // ENTRY STATE
  wire [NUM_TRK-1:0] busy;
  wire [NUM_TRK-1:0] live;
  wire [NUM_TRK-1:0] chained;
  wire [NUM_TRK-1:0] lookup_pending;
  wire [NUM_TRK-1:0] has_succ;
  wire [NUM_TRK-1:0] probe_match;
  wire [NUM_REQ_TRK-1:0] vc_head;
  wire [NUM_TRK*LINE_W-1:0] line;
  wire [NUM_TRK*AGENT_W-1:0] src;
  wire [NUM_TRK*TXN_W-1:0] txn;
  wire [NUM_TRK*REQ_OP_W-1:0] opcode;
  wire [NUM_TRK*LST_W-1:0] grant;
  wire [NUM_TRK*NUM_WAYS-1:0] bw_ways;
  wire [NUM_TRK-1:0] set_wait;
  wire [NUM_REQ_TRK-1:0] set_join_me;
  wire [NUM_REQ_TRK-1:0] set_head_match;
  wire [NUM_REQ_TRK-1:0] set_tail_match;
  wire set_join = |set_join_me;
  wire set_join_pred_valid = |set_tail_match;
  reg [TRK_W-1:0] set_join_pred;

  wire [NUM_TRK-1:0] top_fix_req;
  wire [NUM_TRK-1:0] top_lkp_req;
  wire [NUM_TRK*AGENT_W-1:0] top_agent;
  wire [NUM_TRK*DOP_W-1:0] top_kind;
  wire [NUM_TRK-1:0] amo_res_mode;
  wire [NUM_TRK-1:0] trsp_req;
  wire [NUM_TRK*RSPO_OP_W-1:0] trsp_opcode;
  wire [NUM_TRK-1:0] cd_req;
  wire [NUM_TRK*AGENT_W-1:0] cd_tgt;
  wire [NUM_TRK*TXN_W-1:0] cd_txn;
  wire [NUM_TRK*LST_W-1:0] cd_state;
  wire [NUM_TRK*STS_W-1:0] cd_status;
  wire [NUM_TRK-1:0] mreq_req;
  wire [NUM_TRK-1:0] mreq_write;
  wire [NUM_TRK-1:0] mreq_partial;
  wire [NUM_TRK-1:0] rel_req;
  wire [NUM_TRK-1:0] sjob_req;
  wire [NUM_TRK*AGENT_W-1:0] stash_tgt;

  wire [NUM_TRK-1:0] top_grant;
  wire [NUM_TRK-1:0] top_held;
  wire [NUM_TRK-1:0] trsp_grant;
  wire [NUM_TRK-1:0] trsp_held;
  wire [NUM_TRK-1:0] cd_grant;
  wire [NUM_TRK-1:0] cd_held;
  wire [NUM_TRK-1:0] mreq_grant;
  wire [NUM_TRK-1:0] mreq_held;
  wire [NUM_TRK-1:0] rel_grant;
  wire [NUM_TRK-1:0] rel_held;
  wire [NUM_TRK-1:0] sjob_grant;
  wire [NUM_TRK-1:0] sjob_held;
  wire [NUM_REQ_TRK-1:0] resv_ready;

  wire rel_valid;
  wire [SET_W-1:0] rel_set;
  wire [NUM_VIC-1:0] vic_done;
  wire vic_done_any = |vic_done;

  // REQUEST TRACKERS
  genvar g;
  generate
    for (g = 0; g < NUM_REQ_TRK; g = g + 1) begin : g_trk
      mkh_trk_entry #(
          .NUM_CA  (NUM_CA),
          .NUM_IO  (NUM_IO),
          .NUM_PTRS(NUM_PTRS),
          .NUM_TRK (NUM_TRK),
          .NUM_SETS(NUM_SETS),
          .NUM_WAYS(NUM_WAYS),
          .MAX_RD  (MAX_RD)
      ) u_entry (
          .clk             (clk),
          .rst             (rst),
          .alloc_me        (alloc_me[g]),
          .alloc_res       (alloc_res),
          .alloc_link      (alloc_link[g]),
          .alloc_opcode    (alloc_opcode),
          .alloc_src       (alloc_src),
          .alloc_txn       (alloc_txn),
          .alloc_line      (alloc_line),
          .alloc_pred_valid(alloc_pred_valid),
          .alloc_pred      (alloc_pred),
          .alloc_stash_tgt (alloc_stash_tgt),
          .live_all        (live),
          .probe_line      (probe_line),
          .probe_match     (probe_match[g]),
          .vc_valid        (vc_valid),
          .vc_line         (vc_line),
          .vc_trk          (vc_trk),
          .vc_head         (vc_head[g]),
          .bw_set          (bw_set),
          .bw_ways         (bw_ways[g*NUM_WAYS+:NUM_WAYS]),
          .set_wait_all    (set_wait),
          .set_join        (set_join),
          .set_join_pred_valid(set_join_pred_valid),
          .set_join_pred   (set_join_pred),
          .res_set         (res_set),
          .set_wait        (set_wait[g]),
          .set_join_me     (set_join_me[g]),
          .set_head_match  (set_head_match[g]),
          .set_tail_match  (set_tail_match[g]),
          .res_me          (res_me[g]),
          .res_kind        (res_kind),
          .res_bounce      (res_bounce),
          .res_bounce_why  (res_bounce_why),
          .res_reply       (res_reply),
          .res_grant       (res_grant),
          .res_snoop       (res_snoop),
          .res_mem_rd      (res_mem_rd),
          .res_mem_wr      (res_mem_wr),
          .res_way_valid   (res_way_valid),
          .res_way         (res_way),
          .resv_ready      (resv_ready[g]),
          .rel_valid       (rel_valid),
          .rel_set         (rel_set),
          .vic_done        (vic_done_any),
          .snp_done_me     (snp_done[g]),
          .sum_data        (sum_data[g]),
          .sum_not_fwd     (sum_not_fwd[g]),
          .sum_evicting    (sum_evicting[g]),
          .ack_me          (ack_me[g]),
          .rspi_snp_me     (rspi_snp_me[g]),
          .rspi_src        (s_rspi_src),
          .rspi_state      (s_rspi_state),
          .rspi_txn        (s_rspi_txn),
          .dati_wr_me      (dati_wr_me[g]),
          .dati_snp_me     (dati_snp_me[g]),
          .dati_src        (s_dati_src),
          .dati_beat       (s_dati_beat),
          .dati_be_full    (dati_be_full),
          .rd_done_me      (rd_done_me[g]),
          .rd_err          (mrd_done_err),
          .wr_done_me      (wr_done_me[g]),
          .dbuf_busy_me    (dbuf_busy[g]),
          .amo_iss_grant   (amo_iss_grant[g]),
          .amo_res_sent    (amo_res_sent[g]),
          .amo_job_done    (amo_job_done[g]),
          .amo_drop        (amo_drop[g]),
          .amo_iss_req     (amo_iss_req[g]),
          .amo_iss_err     (amo_iss_err[g]),
          .amo_job_req     (amo_job_req[g]),
          .amo_job_kind    (amo_job_kind[g*AJOB_W+:AJOB_W]),
          .amo_res_mode    (amo_res_mode[g]),
          .top_fix_req     (top_fix_req[g]),
          .top_lkp_req     (top_lkp_req[g]),
          .top_agent       (top_agent[g*AGENT_W+:AGENT_W]),
          .top_kind        (top_kind[g*DOP_W+:DOP_W]),
          .top_grant       (top_grant[g]),
          .trsp_req        (trsp_req[g]),
          .trsp_opcode     (trsp_opcode[g*RSPO_OP_W+:RSPO_OP_W]),
          .trsp_grant      (trsp_grant[g]),
          .trsp_held       (trsp_held[g]),
          .cd_req          (cd_req[g]),
          .cd_tgt          (cd_tgt[g*AGENT_W+:AGENT_W]),
          .cd_txn          (cd_txn[g*TXN_W+:TXN_W]),
          .cd_state        (cd_state[g*LST_W+:LST_W]),
          .cd_status       (cd_status[g*STS_W+:STS_W]),
          .cd_grant        (cd_grant[g]),
          .cd_held         (cd_held[g]),
          .cd_fire         (cd_held[g] && m_cdreq_ready),
          .mreq_req        (mreq_req[g]),
          .mreq_write      (mreq_write[g]),
          .mreq_partial    (mreq_partial[g]),
          .mreq_grant      (mreq_grant[g]),
          .mreq_held       (mreq_held[g]),
          .rel_req         (rel_req[g]),
          .rel_grant       (rel_grant[g]),
          .sjob_req        (sjob_req[g]),
          .sjob_grant      (sjob_grant[g]),
          .stash_tgt       (stash_tgt[g*AGENT_W+:AGENT_W]),
          .busy            (busy[g]),
          .live            (live[g]),
          .chained         (chained[g]),
          .lookup_pending  (lookup_pending[g]),
          .has_succ        (has_succ[g]),
          .line            (line[g*LINE_W+:LINE_W]),
          .src             (src[g*AGENT_W+:AGENT_W]),
          .txn             (txn[g*TXN_W+:TXN_W]),
          .opcode          (opcode[g*REQ_OP_W+:REQ_OP_W]),
          .grant           (grant[g*LST_W+:LST_W])
      );
    end
  endgenerate

  // VICTIM TRACKERS
  wire [NUM_VIC-1:0] vic_mreq_req;
  wire [NUM_VIC-1:0] vic_has_succ;
  wire [NUM_VIC-1:0] vic_probe_match;
  wire vc_link = |vc_head;
  wire vjob_valid;
  wire vjob_ready;
  wire [TRK_W-1:0] vjob_trk;
  wire [SNP_OP_W-1:0] vjob_opcode;
  wire [LINE_W-1:0] vjob_line;
  wire [SJOB_MODE_W-1:0] vjob_mode;
  wire [SHR_W-1:0] vjob_list;
  wire vjob_excl_valid;
  wire [AGENT_W-1:0] vjob_excl;
  wire [AGENT_W-1:0] vjob_fwd_id;
  wire [TXN_W-1:0] vjob_fwd_txn;

  mkh_victim_eng #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_victim (
      .clk              (clk),
      .rst              (rst),
      .vc_valid         (vc_valid),
      .vc_sel           (vc_sel),
      .vc_line          (vc_line),
      .vc_state         (vc_state),
      .vc_shr           (vc_shr),
      .vc_link          (vc_link),
      .alloc_link       (alloc_link[NUM_TRK-1:NUM_REQ_TRK]),
      .probe_line       (probe_line),
      .probe_match      (vic_probe_match),
      .snp_done         (snp_done[NUM_TRK-1:NUM_REQ_TRK]),
      .snp_sum_data     (sum_data[NUM_TRK-1:NUM_REQ_TRK]),
      .wr_done          (wr_done_me[NUM_TRK-1:NUM_REQ_TRK]),
      .dbuf_busy        (dbuf_busy[NUM_TRK-1:NUM_REQ_TRK]),
      .amo_job_req      (amo_job_req[NUM_TRK-1:NUM_REQ_TRK]),
      .amo_job_done     (amo_job_done[NUM_TRK-1:NUM_REQ_TRK]),
      .m_tjob_valid     (vjob_valid),
      .m_tjob_ready     (vjob_ready),
      .m_tjob_trk       (vjob_trk),
      .m_tjob_opcode    (vjob_opcode),
      .m_tjob_line      (vjob_line),
      .m_tjob_mode      (vjob_mode),
      .m_tjob_list      (vjob_list),
      .m_tjob_excl_valid(vjob_excl_valid),
      .m_tjob_excl      (vjob_excl),
      .m_tjob_fwd_id    (vjob_fwd_id),
      .m_tjob_fwd_txn   (vjob_fwd_txn),
      .mreq_req         (vic_mreq_req),
      .mreq_grant       (mreq_grant[NUM_TRK-1:NUM_REQ_TRK]),
      .mreq_held        (mreq_held[NUM_TRK-1:NUM_REQ_TRK]),
      .vic_free         (vic_free),
      .vic_live         (vic_live),
      .vic_line         (vic_line),
      .vic_has_succ     (vic_has_succ),
      .vic_done         (vic_done)
  );

  // victim slots of the per-tracker vectors
  assign busy[NUM_TRK-1:NUM_REQ_TRK] = ~vic_free;
  assign live[NUM_TRK-1:NUM_REQ_TRK] = vic_live;
  assign chained[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign lookup_pending[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign has_succ[NUM_TRK-1:NUM_REQ_TRK] = vic_has_succ;
  assign probe_match[NUM_TRK-1:NUM_REQ_TRK] = vic_probe_match;
  assign line[NUM_TRK*LINE_W-1:NUM_REQ_TRK*LINE_W] = vic_line;
  assign src[NUM_TRK*AGENT_W-1:NUM_REQ_TRK*AGENT_W] = {(NUM_VIC * AGENT_W) {1'b0}};
  assign txn[NUM_TRK*TXN_W-1:NUM_REQ_TRK*TXN_W] = {(NUM_VIC * TXN_W) {1'b0}};
  assign opcode[NUM_TRK*REQ_OP_W-1:NUM_REQ_TRK*REQ_OP_W] = {(NUM_VIC * REQ_OP_W) {1'b0}};
  assign grant[NUM_TRK*LST_W-1:NUM_REQ_TRK*LST_W] = {(NUM_VIC * LST_W) {1'b0}};
  assign bw_ways[NUM_TRK*NUM_WAYS-1:NUM_REQ_TRK*NUM_WAYS] = {(NUM_VIC * NUM_WAYS) {1'b0}};
  assign set_wait[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign top_fix_req[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign top_lkp_req[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign top_agent[NUM_TRK*AGENT_W-1:NUM_REQ_TRK*AGENT_W] = {(NUM_VIC * AGENT_W) {1'b0}};
  assign top_kind[NUM_TRK*DOP_W-1:NUM_REQ_TRK*DOP_W] = {NUM_VIC{DOP_REMOVE}};
  assign amo_res_mode[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign amo_iss_req[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign amo_iss_err[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign amo_job_kind[NUM_TRK*AJOB_W-1:NUM_REQ_TRK*AJOB_W] = {NUM_VIC{AJOB_COPY_RELEASE}};
  assign trsp_req[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign trsp_opcode[NUM_TRK*RSPO_OP_W-1:NUM_REQ_TRK*RSPO_OP_W] = {(NUM_VIC * RSPO_OP_W) {1'b0}};
  assign cd_req[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign cd_tgt[NUM_TRK*AGENT_W-1:NUM_REQ_TRK*AGENT_W] = {(NUM_VIC * AGENT_W) {1'b0}};
  assign cd_txn[NUM_TRK*TXN_W-1:NUM_REQ_TRK*TXN_W] = {(NUM_VIC * TXN_W) {1'b0}};
  assign cd_state[NUM_TRK*LST_W-1:NUM_REQ_TRK*LST_W] = {(NUM_VIC * LST_W) {1'b0}};
  assign cd_status[NUM_TRK*STS_W-1:NUM_REQ_TRK*STS_W] = {(NUM_VIC * STS_W) {1'b0}};
  assign mreq_req[NUM_TRK-1:NUM_REQ_TRK] = vic_mreq_req;
  assign mreq_write[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b1}};
  assign mreq_partial[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign rel_req[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign sjob_req[NUM_TRK-1:NUM_REQ_TRK] = {NUM_VIC{1'b0}};
  assign stash_tgt[NUM_TRK*AGENT_W-1:NUM_REQ_TRK*AGENT_W] = {(NUM_VIC * AGENT_W) {1'b0}};

  // ADDRESS CAM
  // A victim created this cycle on a line nobody holds becomes the tail.
  wire vc_probe = vc_valid && (vc_line == probe_line);
  wire [NUM_TRK-1:0] tail_hit = probe_match & ~has_succ;
  reg [TRK_W-1:0] tail_idx;

  always @(*) begin
    tail_idx = {TRK_W{1'b0}};
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (tail_hit[t]) begin
        tail_idx = tail_idx | t[TRK_W-1:0];
      end
    end
  end

  assign probe_hit  = (|probe_match) || vc_probe;
  assign probe_tail = (|probe_match) ? tail_idx : vc_trk;

  // A victim created this cycle takes the line, so an atomic tail counts only without one.
  reg [NUM_TRK-1:0] amo_op;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      amo_op[t] = (opcode[t*REQ_OP_W+:REQ_OP_W] == REQ_ATOMIC_ALU)
          || (opcode[t*REQ_OP_W+:REQ_OP_W] == REQ_ATOMIC_CAS);
    end
  end

  assign probe_tail_amo = |(tail_hit & amo_op) && !vc_probe;
  assign trk_line = line;

  // BUSY WAYS
  reg [NUM_WAYS-1:0] bw_or;

  always @(*) begin
    bw_or = {NUM_WAYS{1'b0}};
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      bw_or = bw_or | bw_ways[t*NUM_WAYS+:NUM_WAYS];
    end
  end

  assign bw_mask  = bw_or;

  // SET QUEUES
  // Lookups bounced for want of a way or a victim tracker form one queue per set,
  // in bounce order. A joining tracker links behind the tail of its set's queue,
  // found by the set of the bounce result. The directory bounces every
  // way-claiming lookup on a set whose queue another tracker heads.
  reg [NUM_REQ_TRK-1:0] bw_own;

  always @(*) begin
    set_join_pred = {TRK_W{1'b0}};
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      bw_own[t] = bw_trk == t[TRK_W-1:0];
      if (set_tail_match[t]) begin
        set_join_pred = set_join_pred | t[TRK_W-1:0];
      end
    end
  end

  assign bw_held = |(set_head_match & ~bw_own);
  assign bw_own_wait = |(set_wait[NUM_REQ_TRK-1:0] & bw_own);

  // FREE ENTRIES
  assign trk_free = {{NUM_VIC{1'b0}}, ~busy[NUM_REQ_TRK-1:0]};

  // VICTIM RESERVATION
  // Trackers bounced for want of a victim queue in bounce order. A freed,
  // unreserved victim is reserved for the queue head until that tracker's
  // next lookup result, so a later bounce cannot take it first. A home buffer
  // replacement refused for want of a victim takes a place in the same queue
  // under its own index, once, and its reservation ends with its next result,
  // or when the engine no longer needs a line.
  reg eop_queued_reg;
  reg eop_want_reg;
  wire eop_resv;
  wire eop_bounce_nv = res_valid && (res_kind == DOP_REPLACE) && res_bounce
      && (res_bounce_why == BNC_NO_VICTIM);
  wire eop_push = eop_bounce_nv && !eop_queued_reg && !eop_resv;
  wire bounce_nv = (res_valid && (res_kind == DOP_LOOKUP) && res_bounce
      && (res_bounce_why == BNC_NO_VICTIM)) || eop_push;
  wire wait_valid;
  wire [TRK_W-1:0] wait_trk;
  wire wait_ready;
  wire [$clog2(NUM_TRK+1)-1:0] wait_count;
  wire wait_take;

  mkh_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(NUM_TRK)
  ) u_wait (
      .clk    (clk),
      .rst    (rst),
      .s_valid(bounce_nv),
      .s_ready(wait_ready),
      .s_data (res_trk),
      .m_valid(wait_valid),
      .m_ready(wait_take),
      .m_data (wait_trk),
      .count  (wait_count)
  );

  reg [NUM_VIC-1:0] resv_valid_reg;
  reg [NUM_VIC*TRK_W-1:0] resv_trk_reg;
  reg [NUM_VIC*NUM_REQ_TRK-1:0] resv_onehot_reg;  // resv_trk_reg decoded
  reg [NUM_VIC-1:0] resv_eop_reg;  // reserved for the home buffer replacement
  reg [NUM_REQ_TRK-1:0] wait_onehot;
  reg [NUM_VIC-1:0] resv_take;
  reg [NUM_REQ_TRK-1:0] resv_ready_all;
  integer v;

  always @(*) begin
    resv_take = {NUM_VIC{1'b0}};
    for (v = 0; v < NUM_VIC; v = v + 1) begin
      resv_take[v] = wait_valid && !resv_valid_reg[v] && vic_free[v]
          && !(vc_valid && vc_sel[v]) && !(|resv_take);
    end
  end

  assign wait_take = |resv_take;

  always @(*) begin
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin
      wait_onehot[t] = wait_trk == t[TRK_W-1:0];
    end
  end

  wire wait_eop = wait_trk == EOP_TRK;

  always @(posedge clk) begin
    for (v = 0; v < NUM_VIC; v = v + 1) begin
      if (rst) begin
        resv_valid_reg[v] <= 1'b0;
      end else if (resv_take[v]) begin
        resv_valid_reg[v] <= 1'b1;
      end else if (res_valid && ((res_kind == DOP_LOOKUP) || (res_kind == DOP_REPLACE))
          && (res_trk == resv_trk_reg[v*TRK_W+:TRK_W])) begin
        resv_valid_reg[v] <= 1'b0;
      end else if (resv_eop_reg[v] && !eop_want_reg) begin
        resv_valid_reg[v] <= 1'b0;
      end
      if (resv_take[v]) begin
        resv_trk_reg[v*TRK_W+:TRK_W] <= wait_trk;
        resv_onehot_reg[v*NUM_REQ_TRK+:NUM_REQ_TRK] <= wait_onehot;
        resv_eop_reg[v] <= wait_eop;
      end
    end
  end

  assign eop_resv = |(resv_valid_reg & resv_eop_reg);

  always @(posedge clk) begin
    if (rst) begin
      eop_queued_reg <= 1'b0;
      eop_want_reg <= 1'b0;
    end else begin
      eop_want_reg <= eop_want;
      if (eop_push) begin
        eop_queued_reg <= 1'b1;
      end else if (wait_take && wait_eop) begin
        eop_queued_reg <= 1'b0;
      end
    end
  end

  // The reserved tracker is kept decoded as well, to keep a compare off the
  // path from the reservation through the lookup request into the arbiter.
  always @(*) begin
    resv_ready_all = {NUM_REQ_TRK{1'b0}};
    for (v = 0; v < NUM_VIC; v = v + 1) begin
      if (resv_valid_reg[v] && vic_free[v]) begin
        resv_ready_all = resv_ready_all | resv_onehot_reg[v*NUM_REQ_TRK+:NUM_REQ_TRK];
      end
    end
  end

  assign resv_ready = resv_ready_all;

  // A reservation taken this cycle must already bind the op now in D3, or that op
  // could claim the victim tracker the oldest waiter was promised.
  reg [NUM_VIC*TRK_W-1:0] resv_trk_shown;

  always @(*) begin
    for (v = 0; v < NUM_VIC; v = v + 1) begin
      resv_trk_shown[v*TRK_W+:TRK_W] = resv_take[v] ? wait_trk : resv_trk_reg[v*TRK_W+:TRK_W];
    end
  end

  assign vic_resv_valid = resv_valid_reg | resv_take;
  assign vic_resv_trk   = resv_trk_shown;

  // WAY RELEASE BUS
  // One released way per cycle is announced with its set, to replay the
  // lookups that bounced on a busy set.
  reg [NUM_TRK*SET_W-1:0] rel_payload;
  wire rel_hi;
  wire [TRK_W-1:0] rel_idx;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      rel_payload[t*SET_W+:SET_W] = line[t*LINE_W+LINE_SET_LSB+:SET_W];
    end
  end

  mkh_trk_oarb #(
      .N(NUM_TRK),
      .W(SET_W),
      .TWO_CLASS(0)
  ) u_rel (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({NUM_TRK{1'b0}}),
      .req_lo (rel_req),
      .payload(rel_payload),
      .grant  (rel_grant),
      .held   (rel_held),
      .m_valid(rel_valid),
      .m_ready(1'b1),
      .m_hi   (rel_hi),
      .m_idx  (rel_idx),
      .m_data (rel_set)
  );

  // DIRECTORY OPS
  reg [NUM_TRK*TOP_W-1:0] top_payload;
  wire top_hi;
  wire [DOP_W-1:0] top_kind_out;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      top_payload[t*TOP_W+:TOP_W] = {
        top_kind[t*DOP_W+:DOP_W],
        top_agent[t*AGENT_W+:AGENT_W],
        opcode[t*REQ_OP_W+:REQ_OP_W],
        line[t*LINE_W+:LINE_W],
        txn[t*TXN_W+:TXN_W]
      };
    end
  end

  mkh_trk_oarb #(
      .N(NUM_TRK),
      .W(TOP_W),
      .TWO_CLASS(1),
      .PICK_STAGE(1)
  ) u_top (
      .clk    (clk),
      .rst    (rst),
      .req_hi (top_fix_req),
      .req_lo (top_lkp_req),
      .payload(top_payload),
      .grant  (top_grant),
      .held   (top_held),
      .m_valid(m_top_valid),
      .m_ready(m_top_ready),
      .m_hi   (top_hi),
      .m_idx  (m_top_trk),
      .m_data ({top_kind_out, m_top_agent, m_top_opcode, m_top_line, m_top_txn})
  );

  assign m_top_kind = top_hi ? top_kind_out : DOP_LOOKUP;

  // RESPONSES
  reg [NUM_TRK*TRSP_W-1:0] trsp_payload;
  wire trsp_hi;
  wire [TRK_W-1:0] trsp_trk;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      trsp_payload[t*TRSP_W+:TRSP_W] = {
        trsp_opcode[t*RSPO_OP_W+:RSPO_OP_W],
        src[t*AGENT_W+:AGENT_W],
        txn[t*TXN_W+:TXN_W],
        grant[t*LST_W+:LST_W]
      };
    end
  end

  mkh_trk_oarb #(
      .N(NUM_TRK),
      .W(TRSP_W),
      .TWO_CLASS(0),
      .PICK_STAGE(1)
  ) u_trsp (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({NUM_TRK{1'b0}}),
      .req_lo (trsp_req),
      .payload(trsp_payload),
      .grant  (trsp_grant),
      .held   (trsp_held),
      .m_valid(m_trsp_valid),
      .m_ready(m_trsp_ready),
      .m_hi   (trsp_hi),
      .m_idx  (trsp_trk),
      .m_data ({m_trsp_opcode, m_trsp_tgt, m_trsp_txn, m_trsp_state})
  );

  // Only the Comp that grants an Upgrade names its tracker, and it is the one
  // Comp a tracker sends in a state other than I. The select reads the
  // arbiter's output register, so the payload mux is left as it was.
  assign m_trsp_htxn = ((m_trsp_opcode == RSPO_COMP) && (m_trsp_state == LST_I)) ? {TRK_W{1'b0}}
      : trsp_trk;
  assign m_trsp_status = STS_OK;

  // COMPDATA REQUESTS
  reg [NUM_TRK*CD_W-1:0] cd_payload;
  wire cd_hi;
  wire [LST_W-1:0] cd_grant_state;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      cd_payload[t*CD_W+:CD_W] = {
        cd_tgt[t*AGENT_W+:AGENT_W],
        cd_txn[t*TXN_W+:TXN_W],
        cd_state[t*LST_W+:LST_W],
        cd_status[t*STS_W+:STS_W]
      };
    end
  end

  mkh_trk_oarb #(
      .N(NUM_TRK),
      .W(CD_W),
      .TWO_CLASS(0),
      .PICK_STAGE(1)
  ) u_cd (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({NUM_TRK{1'b0}}),
      .req_lo (cd_req),
      .payload(cd_payload),
      .grant  (cd_grant),
      .held   (cd_held),
      .m_valid(m_cdreq_valid),
      .m_ready(m_cdreq_ready),
      .m_hi   (cd_hi),
      .m_idx  (m_cdreq_trk),
      .m_data ({m_cdreq_tgt, m_cdreq_txn, cd_grant_state, m_cdreq_status})
  );

  // read error grants I
  assign m_cdreq_state = (m_cdreq_status == STS_DATA_ERR) ? LST_I : cd_grant_state;

  // STASH OFFERS
  reg [NUM_TRK*SJOB_W-1:0] sjob_payload;
  wire sjob_valid;
  wire sjob_ready;
  wire sjob_hi;
  wire [TRK_W-1:0] sjob_trk;
  wire [PTR_W-1:0] sjob_tgt;
  wire [LINE_W-1:0] sjob_line;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      sjob_payload[t*SJOB_W+:SJOB_W] = {stash_tgt[t*AGENT_W+:PTR_W], line[t*LINE_W+:LINE_W]};
    end
  end

  mkh_trk_oarb #(
      .N(NUM_TRK),
      .W(SJOB_W),
      .TWO_CLASS(0),
      .PICK_STAGE(1)
  ) u_sjob (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({NUM_TRK{1'b0}}),
      .req_lo (sjob_req),
      .payload(sjob_payload),
      .grant  (sjob_grant),
      .held   (sjob_held),
      .m_valid(sjob_valid),
      .m_ready(sjob_ready),
      .m_hi   (sjob_hi),
      .m_idx  (sjob_trk),
      .m_data ({sjob_tgt, sjob_line})
  );

  // TRACKER SNOOP JOBS
  // Stash offers and victim jobs take turns when both wait, so a stream of
  // either cannot hold the other off the snoop engine's job input.
  localparam JOB_STASH = 0;
  localparam JOB_VICTIM = 1;
  wire [1:0] job_req = {vjob_valid, sjob_valid};
  wire [1:0] job_grant;
  // verilator lint_off UNUSEDSIGNAL
  wire job_grant_idx;
  // verilator lint_on UNUSEDSIGNAL
  wire job_take = m_tjob_valid && m_tjob_ready;
  wire job_stash = job_grant[JOB_STASH];

  mkh_rr_arb #(
      .N(2)
  ) u_job_turn (
      .clk      (clk),
      .rst      (rst),
      .req      (job_req),
      .advance  (job_take),
      .grant    (job_grant),
      .grant_idx(job_grant_idx)
  );

  wire [SHR_W-1:0] sjob_list = {{(SHR_W - SLOT_W) {1'b0}}, 1'b1, sjob_tgt};

  assign sjob_ready = m_tjob_ready && job_stash;
  assign vjob_ready = m_tjob_ready && job_grant[JOB_VICTIM];
  assign m_tjob_valid = |job_req;
  assign m_tjob_trk = job_stash ? sjob_trk : vjob_trk;
  assign m_tjob_opcode = job_stash ? SNP_STASH : vjob_opcode;
  assign m_tjob_line = job_stash ? sjob_line : vjob_line;
  assign m_tjob_mode = job_stash ? SJOB_LIST : vjob_mode;
  assign m_tjob_list = job_stash ? sjob_list : vjob_list;
  assign m_tjob_excl_valid = job_stash ? 1'b0 : vjob_excl_valid;
  assign m_tjob_excl = job_stash ? {AGENT_W{1'b0}} : vjob_excl;
  assign m_tjob_fwd_id = job_stash ? {AGENT_W{1'b0}} : vjob_fwd_id;
  assign m_tjob_fwd_txn = job_stash ? {TXN_W{1'b0}} : vjob_fwd_txn;

  // MEMORY REQUESTS
  reg [NUM_TRK*MREQ_W-1:0] mreq_payload;
  wire mreq_hi;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      mreq_payload[t*MREQ_W+:MREQ_W] = {mreq_write[t], mreq_partial[t], line[t*LINE_W+:LINE_W]};
    end
  end

  mkh_trk_oarb #(
      .N(NUM_TRK),
      .W(MREQ_W),
      .TWO_CLASS(0),
      .PICK_STAGE(1)
  ) u_mreq (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({NUM_TRK{1'b0}}),
      .req_lo (mreq_req),
      .payload(mreq_payload),
      .grant  (mreq_grant),
      .held   (mreq_held),
      .m_valid(m_mreq_valid),
      .m_ready(m_mreq_ready),
      .m_hi   (mreq_hi),
      .m_idx  (m_mreq_trk),
      .m_data ({m_mreq_write, m_mreq_partial, m_mreq_line})
  );

  // Victim slots of the request-only streams never request, and the checker
  // alone reads the chain state.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_arb = rel_hi ^ (^rel_idx) ^ (^rel_held) ^ (^top_held) ^ trsp_hi ^ cd_hi ^ mreq_hi
      ^ wait_ready ^ (^wait_count) ^ (^chained) ^ (^lookup_pending)
      ^ (^busy[NUM_TRK-1:NUM_REQ_TRK]) ^ (^top_grant[NUM_TRK-1:NUM_REQ_TRK])
      ^ (^trsp_grant[NUM_TRK-1:NUM_REQ_TRK]) ^ (^trsp_held[NUM_TRK-1:NUM_REQ_TRK])
      ^ (^cd_grant[NUM_TRK-1:NUM_REQ_TRK]) ^ (^cd_held[NUM_TRK-1:NUM_REQ_TRK])
      ^ (^rel_grant[NUM_TRK-1:NUM_REQ_TRK]) ^ (^amo_res_mode)
      ^ (^amo_iss_grant[NUM_TRK-1:NUM_REQ_TRK]) ^ (^amo_res_sent[NUM_TRK-1:NUM_REQ_TRK])
      ^ (^amo_drop[NUM_TRK-1:NUM_REQ_TRK]) ^ sjob_hi ^ (^sjob_held)
      ^ (^sjob_grant[NUM_TRK-1:NUM_REQ_TRK]) ^ (^stash_tgt);
  // verilator lint_on UNUSEDSIGNAL

endmodule
