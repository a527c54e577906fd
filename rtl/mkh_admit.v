// Admission: request checks, tracker allocation, protocol retry and credit grants.
module mkh_admit #(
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
    slice_id,
    init_done,
    cfg_low_weight,
    cfg_high_reserve,
    s_areq_valid,
    s_areq_ready,
    s_areq_opcode,
    s_areq_src,
    s_areq_txn,
    s_areq_addr,
    s_areq_qos,
    s_areq_granted,
    s_areq_amo_op,
    s_areq_amo_size,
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
    aerr_src,
    aerr_addr
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [SLICE_W-1:0] slice_id;
  input wire init_done;

  // configuration
  input wire [QOS_WEIGHT_W-1:0] cfg_low_weight;
  input wire [TRK_W-1:0] cfg_high_reserve;

  // requests from the mesh port
  input wire s_areq_valid;
  output wire s_areq_ready;
  input wire [REQ_OP_W-1:0] s_areq_opcode;
  input wire [AGENT_W-1:0] s_areq_src;
  input wire [TXN_W-1:0] s_areq_txn;
  input wire [ADDR_W-1:0] s_areq_addr;
  input wire s_areq_qos;
  input wire s_areq_granted;
  input wire [AMO_OP_W-1:0] s_areq_amo_op;
  input wire [AMO_SIZE_W-1:0] s_areq_amo_size;

  // tracker CAM probe
  output wire [LINE_W-1:0] probe_line;
  input wire probe_hit;
  input wire [TRK_W-1:0] probe_tail;

  // tracker allocation
  input wire [NUM_TRK-1:0] trk_free;
  output wire alloc_valid;
  output wire [TRK_W-1:0] alloc_trk;
  output wire [REQ_OP_W-1:0] alloc_opcode;
  output wire [AGENT_W-1:0] alloc_src;
  output wire [TXN_W-1:0] alloc_txn;
  output wire [ADDR_W-1:0] alloc_addr;
  output wire alloc_qos;
  output wire [AMO_OP_W-1:0] alloc_amo_op;
  output wire [AMO_SIZE_W-1:0] alloc_amo_size;
  output wire alloc_pred_valid;
  output wire [TRK_W-1:0] alloc_pred;

  // directory ops, new lookups and Evicts
  output wire m_aop_valid;
  input wire m_aop_ready;
  output wire [DOP_W-1:0] m_aop_kind;
  output wire [TRK_W-1:0] m_aop_trk;
  output wire [REQ_OP_W-1:0] m_aop_opcode;
  output wire [LINE_W-1:0] m_aop_line;
  output wire [AGENT_W-1:0] m_aop_agent;
  output wire [TXN_W-1:0] m_aop_txn;

  // Evict completion space
  input wire ecomp_release;

  // responses to the mesh port
  output wire m_arsp_valid;
  input wire m_arsp_ready;
  output wire [RSPO_OP_W-1:0] m_arsp_opcode;
  output wire [AGENT_W-1:0] m_arsp_tgt;
  output wire [TXN_W-1:0] m_arsp_txn;
  output wire [STS_W-1:0] m_arsp_status;
  output wire m_arsp_qos;

  // request error log
  output wire aerr_valid;
  output wire [AERR_W-1:0] aerr_code;
  output wire [AGENT_W-1:0] aerr_src;
  output wire [ADDR_W-1:0] aerr_addr;

endmodule
