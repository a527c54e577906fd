module mkh_dbuf_sva #(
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
    alloc_valid,
    alloc_trk,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_beat,
    s_dati_be,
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
    m_wdat_strb,
    mask_reg,
    write_en,
    write_row,
    read_en,
    read_row,
    read_grant,
    dati_operand,
    cd_inflight,
    wd_inflight,
    cd_out_ready,
    wd_out_ready,
    cd_out_count,
    wd_out_count,
    cd_queue_count,
    wd_queue_count,
    cd_pop,
    wd_pop,
    cd_head_trk,
    wd_head_trk,
    pend_reg
);
  `include "mkh_defs.vh"

  localparam ROW_ADDR_W = TRK_W + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam QUEUE_DEPTH = 2;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam PEND_W = $clog2(2 * QUEUE_DEPTH + 1);

  input wire clk;
  input wire rst;
  input wire alloc_valid;
  input wire [TRK_W-1:0] alloc_trk;
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [BE_W-1:0] s_dati_be;
  input wire s_cdreq_valid;
  input wire s_cdreq_ready;
  input wire [TRK_W-1:0] s_cdreq_trk;
  input wire [AGENT_W-1:0] s_cdreq_tgt;
  input wire [TXN_W-1:0] s_cdreq_txn;
  input wire [LST_W-1:0] s_cdreq_state;
  input wire [STS_W-1:0] s_cdreq_status;
  input wire [NUM_TRK-1:0] dbuf_busy;
  input wire m_cdat_valid;
  input wire m_cdat_ready;
  input wire [AGENT_W-1:0] m_cdat_tgt;
  input wire [TXN_W-1:0] m_cdat_txn;
  input wire [TRK_W-1:0] m_cdat_htxn;
  input wire m_cdat_beat;
  input wire [LST_W-1:0] m_cdat_state;
  input wire [STS_W-1:0] m_cdat_status;
  input wire [BE_W-1:0] m_cdat_be;
  input wire [DATA_W-1:0] m_cdat_data;
  input wire s_rdat_valid;
  input wire s_rdat_ready;
  input wire [TRK_W-1:0] s_rdat_trk;
  input wire s_rdat_beat;
  input wire [DATA_W-1:0] s_rdat_data;
  input wire s_wrd_valid;
  input wire s_wrd_ready;
  input wire [TRK_W-1:0] s_wrd_trk;
  input wire s_wrd_beat;
  input wire s_wrd_partial;
  input wire m_wdat_valid;
  input wire m_wdat_ready;
  input wire [DATA_W-1:0] m_wdat_data;
  input wire [BE_W-1:0] m_wdat_strb;
  input wire [2*NUM_TRK*BE_W-1:0] mask_reg;
  input wire write_en;
  input wire [ROW_ADDR_W-1:0] write_row;
  input wire read_en;
  input wire [ROW_ADDR_W-1:0] read_row;
  input wire [2:0] read_grant;  // CompData, W, atomic engine
  input wire dati_operand;  // an atomic operand, which sets no mask
  input wire cd_inflight;
  input wire wd_inflight;
  input wire cd_out_ready;
  input wire wd_out_ready;
  input wire [OUT_COUNT_W-1:0] cd_out_count;
  input wire [OUT_COUNT_W-1:0] wd_out_count;
  input wire [QUEUE_COUNT_W-1:0] cd_queue_count;
  input wire [QUEUE_COUNT_W-1:0] wd_queue_count;
  input wire cd_pop;
  input wire wd_pop;
  input wire [TRK_W-1:0] cd_head_trk;
  input wire [TRK_W-1:0] wd_head_trk;
  input wire [NUM_TRK*PEND_W-1:0] pend_reg;

  // CHECKER STATE
  reg cdat_beat_expect;
  reg [TRK_W-1:0] cdat_htxn_first;
  reg [TRK_W-1:0] cdreq_trk_last;
  reg [TRK_W-1:0] wrd_trk_last;
  reg [TRK_W-1:0] alloc_trk_last;
  reg [ROW_ADDR_W-1:0] dati_row_last;
  reg [BE_W-1:0] dati_be_last;

  always @(posedge clk) begin
    if (rst) begin
      cdat_beat_expect <= 1'b0;
    end else if (m_cdat_valid && m_cdat_ready) begin
      cdat_beat_expect <= !cdat_beat_expect;
    end
    if (m_cdat_valid && m_cdat_ready && !m_cdat_beat) begin
      cdat_htxn_first <= m_cdat_htxn;
    end
    cdreq_trk_last <= s_cdreq_trk;
    wrd_trk_last   <= s_wrd_trk;
    alloc_trk_last <= alloc_trk;
    dati_row_last  <= {s_dati_htxn, s_dati_beat};
    dati_be_last   <= s_dati_be;
  end

  // INPUT HANDSHAKES
  a_cdreq_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_cdreq_valid && !s_cdreq_ready |=> s_cdreq_valid && $stable(
      s_cdreq_trk
  ) && $stable(
      s_cdreq_tgt
  ) && $stable(
      s_cdreq_txn
  ) && $stable(
      s_cdreq_state
  ) && $stable(
      s_cdreq_status
  ));
  a_wrd_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_wrd_valid && !s_wrd_ready |=> s_wrd_valid && $stable(
      s_wrd_trk
  ) && $stable(
      s_wrd_beat
  ) && $stable(
      s_wrd_partial
  ));
  a_rdat_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_rdat_valid && !s_rdat_ready |=> s_rdat_valid && $stable(
      s_rdat_trk
  ) && $stable(
      s_rdat_beat
  ) && $stable(
      s_rdat_data
  ));

  // OUTPUT HANDSHAKES
  a_cdat_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cdat_valid && !m_cdat_ready |=> m_cdat_valid && $stable(
      m_cdat_tgt
  ) && $stable(
      m_cdat_txn
  ) && $stable(
      m_cdat_htxn
  ) && $stable(
      m_cdat_beat
  ) && $stable(
      m_cdat_state
  ) && $stable(
      m_cdat_status
  ) && $stable(
      m_cdat_data
  ));
  a_wdat_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_wdat_valid && !m_wdat_ready |=> m_wdat_valid && $stable(
      m_wdat_data
  ) && $stable(
      m_wdat_strb
  ));
  a_cdat_full_be :
  assert property (@(posedge clk) disable iff (rst) m_cdat_valid |-> &m_cdat_be);
  a_cdat_beat_order :
  assert property (@(posedge clk) disable iff (rst)
      m_cdat_valid |-> m_cdat_beat == cdat_beat_expect);
  a_cdat_same_line :
  assert property (@(posedge clk) disable iff (rst)
      m_cdat_valid && m_cdat_beat |-> m_cdat_htxn == cdat_htxn_first);

  // REQUESTER-BYTE MASK
  a_mask_set :
  assert property (@(posedge clk) disable iff (rst)
      s_dati_valid && (s_dati_opcode == DATI_WRITE) && !alloc_valid && !dati_operand |=>
      (mask_reg[dati_row_last*BE_W+:BE_W] & dati_be_last) == dati_be_last);
  a_alloc_clears :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |=> mask_reg[alloc_trk_last*2*BE_W+:2*BE_W] == {2 * BE_W{1'b0}});

  // PORT SHARING
  a_dati_wins :
  assert property (@(posedge clk) disable iff (rst) s_dati_valid && !dati_operand |-> !s_rdat_ready);
  a_operand_passes_read :
  assert property (@(posedge clk) disable iff (rst) s_dati_valid && dati_operand |-> s_rdat_ready);
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) $onehot0(read_grant));
  a_read_after_write :
  assert property (@(posedge clk) disable iff (rst) read_en && write_en |-> read_row != write_row);

  // QUEUES
  a_cd_out_room :
  assert property (@(posedge clk) disable iff (rst) cd_inflight |-> cd_out_ready);
  a_wd_out_room :
  assert property (@(posedge clk) disable iff (rst) wd_inflight |-> wd_out_ready);
  a_cd_out_count :
  assert property (@(posedge clk) disable iff (rst) cd_out_count <= OUT_DEPTH);
  a_wd_out_count :
  assert property (@(posedge clk) disable iff (rst) wd_out_count <= OUT_DEPTH);
  a_cd_queue_count :
  assert property (@(posedge clk) disable iff (rst) cd_queue_count <= QUEUE_DEPTH);
  a_wd_queue_count :
  assert property (@(posedge clk) disable iff (rst) wd_queue_count <= QUEUE_DEPTH);

  // BUSY
  a_cdreq_busy :
  assert property (@(posedge clk) disable iff (rst)
      s_cdreq_valid && s_cdreq_ready |=> dbuf_busy[cdreq_trk_last]);
  a_wrd_busy :
  assert property (@(posedge clk) disable iff (rst)
      s_wrd_valid && s_wrd_ready |=> dbuf_busy[wrd_trk_last]);
  a_alloc_idle :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> !dbuf_busy[alloc_trk]);

  genvar t;
  generate
    for (t = 0; t < NUM_TRK; t = t + 1) begin : g_pend
      a_pend_bound :
      assert property (@(posedge clk) disable iff (rst)
          pend_reg[t*PEND_W+:PEND_W] <= 2 * QUEUE_DEPTH);
      a_pend_no_underflow :
      assert property (@(posedge clk) disable iff (rst)
          (cd_pop && (cd_head_trk == t)) || (wd_pop && (wd_head_trk == t)) |->
          pend_reg[t*PEND_W+:PEND_W] != 0);
    end
  endgenerate

endmodule

bind mkh_dbuf mkh_dbuf_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_dbuf_sva (.*);
