// Snoop engine: snoop jobs, pointer and broadcast fan-out, ack counting.
module mkh_snoop_eng #(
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
    s_djob_valid,
    s_djob_trk,
    s_djob_opcode,
    s_djob_line,
    s_djob_mode,
    s_djob_list,
    s_djob_excl_valid,
    s_djob_excl,
    s_djob_fwd_id,
    s_djob_fwd_txn,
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
    s_rspi_valid,
    s_rspi_opcode,
    s_rspi_src,
    s_rspi_htxn,
    s_rspi_state,
    s_rspi_fwd,
    s_rspi_evicting,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_beat,
    s_dati_state,
    s_dati_fwd,
    s_dati_evicting,
    snp_done,
    snp_sum
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;

  // jobs from D3, always accepted
  input wire s_djob_valid;
  input wire [TRK_W-1:0] s_djob_trk;
  input wire [SNP_OP_W-1:0] s_djob_opcode;
  input wire [LINE_W-1:0] s_djob_line;
  input wire s_djob_mode;
  input wire [SHR_W-1:0] s_djob_list;
  input wire s_djob_excl_valid;
  input wire [AGENT_W-1:0] s_djob_excl;
  input wire [AGENT_W-1:0] s_djob_fwd_id;
  input wire [TXN_W-1:0] s_djob_fwd_txn;

  // jobs from victim trackers
  input wire s_tjob_valid;
  output wire s_tjob_ready;
  input wire [TRK_W-1:0] s_tjob_trk;
  input wire [SNP_OP_W-1:0] s_tjob_opcode;
  input wire [LINE_W-1:0] s_tjob_line;
  input wire s_tjob_mode;
  input wire [SHR_W-1:0] s_tjob_list;
  input wire s_tjob_excl_valid;
  input wire [AGENT_W-1:0] s_tjob_excl;
  input wire [AGENT_W-1:0] s_tjob_fwd_id;
  input wire [TXN_W-1:0] s_tjob_fwd_txn;

  // snoops to the mesh port
  output wire m_snpo_valid;
  input wire m_snpo_ready;
  output wire [SNP_OP_W-1:0] m_snpo_opcode;
  output wire [AGENT_W-1:0] m_snpo_tgt;
  output wire [TRK_W-1:0] m_snpo_htxn;
  output wire [LINE_W-1:0] m_snpo_line;
  output wire [AGENT_W-1:0] m_snpo_fwd_id;
  output wire [TXN_W-1:0] m_snpo_fwd_txn;

  // snoop responses
  input wire s_rspi_valid;
  input wire [RSPI_OP_W-1:0] s_rspi_opcode;
  input wire [AGENT_W-1:0] s_rspi_src;
  input wire [TRK_W-1:0] s_rspi_htxn;
  input wire [LST_W-1:0] s_rspi_state;
  input wire s_rspi_fwd;
  input wire s_rspi_evicting;
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [LST_W-1:0] s_dati_state;
  input wire s_dati_fwd;
  input wire s_dati_evicting;

  // completions to trackers
  output wire [NUM_TRK-1:0] snp_done;
  output wire [NUM_TRK*SUM_W-1:0] snp_sum;

endmodule
