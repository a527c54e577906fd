// Mesh port: credited input buffers, output credit counters, flit pack and unpack.
module mkh_mesh_port #(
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
    s_req_valid,
    s_req_flit,
    s_req_credit,
    m_snp_valid,
    m_snp_flit,
    m_snp_credit,
    s_rsp_valid,
    s_rsp_flit,
    s_rsp_credit,
    m_rsp_valid,
    m_rsp_flit,
    m_rsp_credit,
    s_dat_valid,
    s_dat_flit,
    s_dat_credit,
    m_dat_valid,
    m_dat_flit,
    m_dat_credit,
    m_areq_valid,
    m_areq_ready,
    m_areq_opcode,
    m_areq_src,
    m_areq_txn,
    m_areq_addr,
    m_areq_qos,
    m_areq_granted,
    m_areq_amo_op,
    m_areq_amo_size,
    m_rspi_valid,
    m_rspi_opcode,
    m_rspi_src,
    m_rspi_htxn,
    m_rspi_state,
    m_rspi_fwd,
    m_rspi_evicting,
    m_dati_valid,
    m_dati_opcode,
    m_dati_src,
    m_dati_htxn,
    m_dati_beat,
    m_dati_state,
    m_dati_fwd,
    m_dati_evicting,
    m_dati_be,
    m_dati_data,
    s_snpo_valid,
    s_snpo_ready,
    s_snpo_opcode,
    s_snpo_tgt,
    s_snpo_htxn,
    s_snpo_line,
    s_snpo_fwd_id,
    s_snpo_fwd_txn,
    s_arsp_valid,
    s_arsp_ready,
    s_arsp_opcode,
    s_arsp_tgt,
    s_arsp_txn,
    s_arsp_status,
    s_arsp_qos,
    s_trsp_valid,
    s_trsp_ready,
    s_trsp_opcode,
    s_trsp_tgt,
    s_trsp_txn,
    s_trsp_htxn,
    s_trsp_state,
    s_trsp_status,
    s_ecomp_valid,
    s_ecomp_tgt,
    s_ecomp_txn,
    ecomp_release,
    s_cdat_valid,
    s_cdat_ready,
    s_cdat_tgt,
    s_cdat_txn,
    s_cdat_htxn,
    s_cdat_beat,
    s_cdat_state,
    s_cdat_status,
    s_cdat_be,
    s_cdat_data
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire init_done;

  // mesh request in
  input wire s_req_valid;
  input wire [REQ_FLIT_W-1:0] s_req_flit;
  output wire s_req_credit;

  // mesh snoop out
  output wire m_snp_valid;
  output wire [SNP_FLIT_W-1:0] m_snp_flit;
  input wire m_snp_credit;

  // mesh response in
  input wire s_rsp_valid;
  input wire [RSPI_FLIT_W-1:0] s_rsp_flit;
  output wire s_rsp_credit;

  // mesh response out
  output wire m_rsp_valid;
  output wire [RSPO_FLIT_W-1:0] m_rsp_flit;
  input wire m_rsp_credit;

  // mesh data in
  input wire s_dat_valid;
  input wire [DATI_FLIT_W-1:0] s_dat_flit;
  output wire s_dat_credit;

  // mesh data out
  output wire m_dat_valid;
  output wire [DATO_FLIT_W-1:0] m_dat_flit;
  input wire m_dat_credit;

  // requests to admission
  output wire m_areq_valid;
  input wire m_areq_ready;
  output wire [REQ_OP_W-1:0] m_areq_opcode;
  output wire [AGENT_W-1:0] m_areq_src;
  output wire [TXN_W-1:0] m_areq_txn;
  output wire [ADDR_W-1:0] m_areq_addr;
  output wire m_areq_qos;
  output wire m_areq_granted;
  output wire [AMO_OP_W-1:0] m_areq_amo_op;
  output wire [AMO_SIZE_W-1:0] m_areq_amo_size;

  // responses in, always sunk
  output wire m_rspi_valid;
  output wire [RSPI_OP_W-1:0] m_rspi_opcode;
  output wire [AGENT_W-1:0] m_rspi_src;
  output wire [TRK_W-1:0] m_rspi_htxn;
  output wire [LST_W-1:0] m_rspi_state;
  output wire m_rspi_fwd;
  output wire m_rspi_evicting;

  // data in, always sunk
  output wire m_dati_valid;
  output wire [DATI_OP_W-1:0] m_dati_opcode;
  output wire [AGENT_W-1:0] m_dati_src;
  output wire [TRK_W-1:0] m_dati_htxn;
  output wire m_dati_beat;
  output wire [LST_W-1:0] m_dati_state;
  output wire m_dati_fwd;
  output wire m_dati_evicting;
  output wire [BE_W-1:0] m_dati_be;
  output wire [DATA_W-1:0] m_dati_data;

  // snoops from the snoop engine
  input wire s_snpo_valid;
  output wire s_snpo_ready;
  input wire [SNP_OP_W-1:0] s_snpo_opcode;
  input wire [AGENT_W-1:0] s_snpo_tgt;
  input wire [TRK_W-1:0] s_snpo_htxn;
  input wire [LINE_W-1:0] s_snpo_line;
  input wire [AGENT_W-1:0] s_snpo_fwd_id;
  input wire [TXN_W-1:0] s_snpo_fwd_txn;

  // responses from admission
  input wire s_arsp_valid;
  output wire s_arsp_ready;
  input wire [RSPO_OP_W-1:0] s_arsp_opcode;
  input wire [AGENT_W-1:0] s_arsp_tgt;
  input wire [TXN_W-1:0] s_arsp_txn;
  input wire [STS_W-1:0] s_arsp_status;
  input wire s_arsp_qos;

  // responses from trackers
  input wire s_trsp_valid;
  output wire s_trsp_ready;
  input wire [RSPO_OP_W-1:0] s_trsp_opcode;
  input wire [AGENT_W-1:0] s_trsp_tgt;
  input wire [TXN_W-1:0] s_trsp_txn;
  input wire [TRK_W-1:0] s_trsp_htxn;
  input wire [LST_W-1:0] s_trsp_state;
  input wire [STS_W-1:0] s_trsp_status;

  // Evict completions from D4, space reserved by admission
  input wire s_ecomp_valid;
  input wire [AGENT_W-1:0] s_ecomp_tgt;
  input wire [TXN_W-1:0] s_ecomp_txn;
  output wire ecomp_release;

  // CompData beats from the data buffer
  input wire s_cdat_valid;
  output wire s_cdat_ready;
  input wire [AGENT_W-1:0] s_cdat_tgt;
  input wire [TXN_W-1:0] s_cdat_txn;
  input wire [TRK_W-1:0] s_cdat_htxn;
  input wire s_cdat_beat;
  input wire [LST_W-1:0] s_cdat_state;
  input wire [STS_W-1:0] s_cdat_status;
  input wire [BE_W-1:0] s_cdat_be;
  input wire [DATA_W-1:0] s_cdat_data;

endmodule
