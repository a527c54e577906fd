// Line data buffer: one line per tracker with requester-byte merge.
module mkh_dbuf #(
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
    alloc_valid,
    alloc_trk,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_beat,
    s_dati_be,
    s_dati_data,
    s_cdreq_valid,
    s_cdreq_ready,
    s_cdreq_trk,
    s_cdreq_tgt,
    s_cdreq_txn,
    s_cdreq_state,
    s_cdreq_status,
    dbuf_busy,
    m_cdat_valid,
    m_cdat_ready,
    m_cdat_tgt,
    m_cdat_txn,
    m_cdat_htxn,
    m_cdat_beat,
    m_cdat_state,
    m_cdat_status,
    m_cdat_be,
    m_cdat_data,
    s_rdat_valid,
    s_rdat_ready,
    s_rdat_trk,
    s_rdat_beat,
    s_rdat_data,
    s_wrd_valid,
    s_wrd_ready,
    s_wrd_trk,
    s_wrd_beat,
    s_wrd_partial,
    m_wdat_valid,
    m_wdat_ready,
    m_wdat_data,
    m_wdat_strb
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;

  // allocation clears the requester-byte mask
  input wire alloc_valid;
  input wire [TRK_W-1:0] alloc_trk;

  // data in, always accepted
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [BE_W-1:0] s_dati_be;
  input wire [DATA_W-1:0] s_dati_data;

  // CompData requests from trackers
  input wire s_cdreq_valid;
  output wire s_cdreq_ready;
  input wire [TRK_W-1:0] s_cdreq_trk;
  input wire [AGENT_W-1:0] s_cdreq_tgt;
  input wire [TXN_W-1:0] s_cdreq_txn;
  input wire [LST_W-1:0] s_cdreq_state;
  input wire [STS_W-1:0] s_cdreq_status;
  output wire [NUM_TRK-1:0] dbuf_busy;

  // CompData beats to the mesh port
  output wire m_cdat_valid;
  input wire m_cdat_ready;
  output wire [AGENT_W-1:0] m_cdat_tgt;
  output wire [TXN_W-1:0] m_cdat_txn;
  output wire [TRK_W-1:0] m_cdat_htxn;
  output wire m_cdat_beat;
  output wire [LST_W-1:0] m_cdat_state;
  output wire [STS_W-1:0] m_cdat_status;
  output wire [BE_W-1:0] m_cdat_be;
  output wire [DATA_W-1:0] m_cdat_data;

  // memory read data
  input wire s_rdat_valid;
  output wire s_rdat_ready;
  input wire [TRK_W-1:0] s_rdat_trk;
  input wire s_rdat_beat;
  input wire [DATA_W-1:0] s_rdat_data;

  // memory write data
  input wire s_wrd_valid;
  output wire s_wrd_ready;
  input wire [TRK_W-1:0] s_wrd_trk;
  input wire s_wrd_beat;
  input wire s_wrd_partial;
  output wire m_wdat_valid;
  input wire m_wdat_ready;
  output wire [DATA_W-1:0] m_wdat_data;
  output wire [BE_W-1:0] m_wdat_strb;

endmodule
