// Directory pipeline: five stages on the directory RAM with same-set forwarding.
module mkh_dir #(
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
    init_done,
    s_top_valid,
    s_top_ready,
    s_top_kind,
    s_top_trk,
    s_top_opcode,
    s_top_line,
    s_top_agent,
    s_top_txn,
    s_aop_valid,
    s_aop_ready,
    s_aop_kind,
    s_aop_trk,
    s_aop_opcode,
    s_aop_line,
    s_aop_agent,
    s_aop_txn,
    bw_set,
    bw_mask,
    vic_free,
    vic_resv_valid,
    vic_resv_trk,
    vic_live,
    vic_line,
    m_djob_valid,
    m_djob_trk,
    m_djob_opcode,
    m_djob_line,
    m_djob_mode,
    m_djob_list,
    m_djob_excl_valid,
    m_djob_excl,
    m_djob_fwd_id,
    m_djob_fwd_txn,
    m_mrd_valid,
    m_mrd_trk,
    m_mrd_line,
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
    m_ecomp_valid,
    m_ecomp_tgt,
    m_ecomp_txn,
    ecc_valid,
    ecc_fatal,
    ecc_set,
    ecc_way,
    ecc_syndrome
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  output wire init_done;

  // op sources, tracker ops ahead of admission
  input wire s_top_valid;
  output wire s_top_ready;
  input wire [DOP_W-1:0] s_top_kind;
  input wire [TRK_W-1:0] s_top_trk;
  input wire [REQ_OP_W-1:0] s_top_opcode;
  input wire [LINE_W-1:0] s_top_line;
  input wire [AGENT_W-1:0] s_top_agent;
  input wire [TXN_W-1:0] s_top_txn;
  input wire s_aop_valid;
  output wire s_aop_ready;
  input wire [DOP_W-1:0] s_aop_kind;
  input wire [TRK_W-1:0] s_aop_trk;
  input wire [REQ_OP_W-1:0] s_aop_opcode;
  input wire [LINE_W-1:0] s_aop_line;
  input wire [AGENT_W-1:0] s_aop_agent;
  input wire [TXN_W-1:0] s_aop_txn;

  // busy-way query in D1
  output wire [SET_W-1:0] bw_set;
  input wire [NUM_WAYS-1:0] bw_mask;

  // victim trackers
  input wire [NUM_VIC-1:0] vic_free;
  input wire [NUM_VIC-1:0] vic_resv_valid;
  input wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  input wire [NUM_VIC-1:0] vic_live;
  input wire [NUM_VIC*LINE_W-1:0] vic_line;

  // D3 snoop jobs, always accepted
  output wire m_djob_valid;
  output wire [TRK_W-1:0] m_djob_trk;
  output wire [SNP_OP_W-1:0] m_djob_opcode;
  output wire [LINE_W-1:0] m_djob_line;
  output wire m_djob_mode;
  output wire [SHR_W-1:0] m_djob_list;
  output wire m_djob_excl_valid;
  output wire [AGENT_W-1:0] m_djob_excl;
  output wire [AGENT_W-1:0] m_djob_fwd_id;
  output wire [TXN_W-1:0] m_djob_fwd_txn;

  // D3 memory reads, always accepted
  output wire m_mrd_valid;
  output wire [TRK_W-1:0] m_mrd_trk;
  output wire [LINE_W-1:0] m_mrd_line;

  // D4 results to trackers
  output wire res_valid;
  output wire [TRK_W-1:0] res_trk;
  output wire [DOP_W-1:0] res_kind;
  output wire res_bounce;
  output wire [BNC_W-1:0] res_bounce_why;
  output wire [RPL_W-1:0] res_reply;
  output wire [LST_W-1:0] res_grant;
  output wire res_snoop;
  output wire res_mem_rd;
  output wire res_mem_wr;
  output wire res_way_valid;
  output wire [SET_W-1:0] res_set;
  output wire [WAY_W-1:0] res_way;

  // D4 victim creation
  output wire vc_valid;
  output wire [NUM_VIC-1:0] vc_sel;
  output wire [LINE_W-1:0] vc_line;
  output wire [STATE_W-1:0] vc_state;
  output wire [SHR_W-1:0] vc_shr;

  // D4 Evict completions
  output wire m_ecomp_valid;
  output wire [AGENT_W-1:0] m_ecomp_tgt;
  output wire [TXN_W-1:0] m_ecomp_txn;

  // ECC events
  output wire ecc_valid;
  output wire ecc_fatal;
  output wire [SET_W-1:0] ecc_set;
  output wire [WAY_W-1:0] ecc_way;
  output wire [ECC_W-1:0] ecc_syndrome;

endmodule
