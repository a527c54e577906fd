// Transaction trackers: line CAM, wait chains, line locks and per-tracker flows.
module mkh_trk #(
    parameter NUM_CA = 64,
    parameter NUM_IO = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD = 48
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
    dbuf_busy
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;

  // admission
  input wire [LINE_W-1:0] probe_line;
  output wire probe_hit;
  output wire [TRK_W-1:0] probe_tail;
  output wire [NUM_TRK-1:0] trk_free;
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
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;

  // snoop jobs of victims
  output wire m_tjob_valid;
  input wire m_tjob_ready;
  output wire [TRK_W-1:0] m_tjob_trk;
  output wire [SNP_OP_W-1:0] m_tjob_opcode;
  output wire [LINE_W-1:0] m_tjob_line;
  output wire m_tjob_mode;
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

endmodule
