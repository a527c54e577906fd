module amo_home_return (
    clk,
    rst,
    s_iss_valid,
    s_iss_slot,
    s_iss_offset,
    s_iss_cas,
    s_iss_op,
    s_iss_size,
    s_iss_operand,
    s_iss_trk,
    s_wr_valid,
    s_wr_slot,
    s_wr_beat,
    s_wr_data,
    s_rd_valid,
    s_rd_slot,
    s_rd_beat,
    s_rd_tag
);

  parameter NUM_CA   = 8;
  parameter NUM_IO   = 1;
  parameter NUM_PTRS = 1;
  parameter NUM_TRK  = 16;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 4;
  parameter MAX_RD   = 14;

  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_iss_valid;
  input wire [AMO_SLOT_W-1:0] s_iss_slot;
  input wire [OFFSET_W-1:0] s_iss_offset;
  input wire s_iss_cas;
  input wire [AMO_OP_W-1:0] s_iss_op;
  input wire [AMO_SIZE_W-1:0] s_iss_size;
  input wire [DATA_W-1:0] s_iss_operand;
  input wire [TRK_W-1:0] s_iss_trk;
  input wire s_wr_valid;
  input wire [AMO_SLOT_W-1:0] s_wr_slot;
  input wire s_wr_beat;
  input wire [DATA_W-1:0] s_wr_data;
  input wire s_rd_valid;
  input wire [AMO_SLOT_W-1:0] s_rd_slot;
  input wire s_rd_beat;
  input wire [TRK_W-1:0] s_rd_tag;

  wire m_res_valid;
  wire [TRK_W-1:0] m_res_trk;
  wire m_res_beat;
  wire [BE_W-1:0] m_res_be;
  wire [DATA_W-1:0] m_res_data;
  wire s_wr_ready;
  wire s_rd_ready;
  wire m_rd_valid;
  wire [DATA_W-1:0] m_rd_data;
  wire [TRK_W-1:0] m_rd_tag;
  wire [AMO_LINES-1:0] busy;

  mkh_amo_exec #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u (
      .clk(clk),
      .rst(rst),
      .s_iss_valid(s_iss_valid),
      .s_iss_slot(s_iss_slot),
      .s_iss_offset(s_iss_offset),
      .s_iss_cas(s_iss_cas),
      .s_iss_op(s_iss_op),
      .s_iss_size(s_iss_size),
      .s_iss_operand(s_iss_operand),
      .s_iss_trk(s_iss_trk),
      .m_res_valid(m_res_valid),
      .m_res_trk(m_res_trk),
      .m_res_beat(m_res_beat),
      .m_res_be(m_res_be),
      .m_res_data(m_res_data),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_slot(s_wr_slot),
      .s_wr_beat(s_wr_beat),
      .s_wr_data(s_wr_data),
      .s_rd_valid(s_rd_valid),
      .s_rd_ready(s_rd_ready),
      .s_rd_slot(s_rd_slot),
      .s_rd_beat(s_rd_beat),
      .s_rd_tag(s_rd_tag),
      .m_rd_valid(m_rd_valid),
      .m_rd_data(m_rd_data),
      .m_rd_tag(m_rd_tag),
      .busy(busy)
  );

  // RESET AND POWER-UP
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (rst);
  end

  // FIRST READ REQUEST
  reg asked_reg;

  always @(posedge clk) begin
    if (rst) begin
      asked_reg <= 1'b0;
    end else if (s_rd_valid && s_rd_ready) begin
      asked_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!first && !asked_reg) a_home_no_early_return : assert (!m_rd_valid);
  end

  always @(*) begin
    if (!first && !rst) c_home_return : cover (m_rd_valid);
  end

endmodule

module amo_data_return (
    clk,
    rst,
    alloc_valid,
    alloc_trk,
    alloc_amo,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_beat,
    s_dati_be,
    s_dati_data,
    s_cdreq_valid,
    s_cdreq_trk,
    s_cdreq_tgt,
    s_cdreq_txn,
    s_cdreq_state,
    s_cdreq_status,
    m_cdat_ready,
    s_rdat_valid,
    s_rdat_trk,
    s_rdat_beat,
    s_rdat_data,
    s_wrd_valid,
    s_wrd_trk,
    s_wrd_beat,
    s_wrd_partial,
    m_wdat_ready,
    s_erd_valid,
    s_erd_trk,
    s_erd_beat,
    m_erd_ready,
    s_ewr_valid,
    s_ewr_trk,
    s_ewr_beat,
    s_ewr_data
);

  parameter NUM_CA   = 8;
  parameter NUM_IO   = 1;
  parameter NUM_PTRS = 1;
  parameter NUM_TRK  = 16;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 4;
  parameter MAX_RD   = 14;

  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire alloc_valid;
  input wire [TRK_W-1:0] alloc_trk;
  input wire alloc_amo;
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [BE_W-1:0] s_dati_be;
  input wire [DATA_W-1:0] s_dati_data;
  input wire s_cdreq_valid;
  input wire [TRK_W-1:0] s_cdreq_trk;
  input wire [AGENT_W-1:0] s_cdreq_tgt;
  input wire [TXN_W-1:0] s_cdreq_txn;
  input wire [LST_W-1:0] s_cdreq_state;
  input wire [STS_W-1:0] s_cdreq_status;
  input wire m_cdat_ready;
  input wire s_rdat_valid;
  input wire [TRK_W-1:0] s_rdat_trk;
  input wire s_rdat_beat;
  input wire [DATA_W-1:0] s_rdat_data;
  input wire s_wrd_valid;
  input wire [TRK_W-1:0] s_wrd_trk;
  input wire s_wrd_beat;
  input wire s_wrd_partial;
  input wire m_wdat_ready;
  input wire s_erd_valid;
  input wire [TRK_W-1:0] s_erd_trk;
  input wire s_erd_beat;
  input wire m_erd_ready;
  input wire s_ewr_valid;
  input wire [TRK_W-1:0] s_ewr_trk;
  input wire s_ewr_beat;
  input wire [DATA_W-1:0] s_ewr_data;

  wire s_cdreq_ready;
  wire [NUM_TRK-1:0] dbuf_busy;
  wire m_cdat_valid;
  wire [AGENT_W-1:0] m_cdat_tgt;
  wire [TXN_W-1:0] m_cdat_txn;
  wire [TRK_W-1:0] m_cdat_htxn;
  wire m_cdat_beat;
  wire [LST_W-1:0] m_cdat_state;
  wire [STS_W-1:0] m_cdat_status;
  wire [BE_W-1:0] m_cdat_be;
  wire [DATA_W-1:0] m_cdat_data;
  wire s_rdat_ready;
  wire s_wrd_ready;
  wire m_wdat_valid;
  wire [DATA_W-1:0] m_wdat_data;
  wire [BE_W-1:0] m_wdat_strb;
  wire s_erd_ready;
  wire m_erd_valid;
  wire [DATA_W-1:0] m_erd_data;
  wire s_ewr_ready;

  mkh_dbuf #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u (
      .clk(clk),
      .rst(rst),
      .alloc_valid(alloc_valid),
      .alloc_trk(alloc_trk),
      .alloc_amo(alloc_amo),
      .s_dati_valid(s_dati_valid),
      .s_dati_opcode(s_dati_opcode),
      .s_dati_htxn(s_dati_htxn),
      .s_dati_beat(s_dati_beat),
      .s_dati_be(s_dati_be),
      .s_dati_data(s_dati_data),
      .s_cdreq_valid(s_cdreq_valid),
      .s_cdreq_ready(s_cdreq_ready),
      .s_cdreq_trk(s_cdreq_trk),
      .s_cdreq_tgt(s_cdreq_tgt),
      .s_cdreq_txn(s_cdreq_txn),
      .s_cdreq_state(s_cdreq_state),
      .s_cdreq_status(s_cdreq_status),
      .dbuf_busy(dbuf_busy),
      .m_cdat_valid(m_cdat_valid),
      .m_cdat_ready(m_cdat_ready),
      .m_cdat_tgt(m_cdat_tgt),
      .m_cdat_txn(m_cdat_txn),
      .m_cdat_htxn(m_cdat_htxn),
      .m_cdat_beat(m_cdat_beat),
      .m_cdat_state(m_cdat_state),
      .m_cdat_status(m_cdat_status),
      .m_cdat_be(m_cdat_be),
      .m_cdat_data(m_cdat_data),
      .s_rdat_valid(s_rdat_valid),
      .s_rdat_ready(s_rdat_ready),
      .s_rdat_trk(s_rdat_trk),
      .s_rdat_beat(s_rdat_beat),
      .s_rdat_data(s_rdat_data),
      .s_wrd_valid(s_wrd_valid),
      .s_wrd_ready(s_wrd_ready),
      .s_wrd_trk(s_wrd_trk),
      .s_wrd_beat(s_wrd_beat),
      .s_wrd_partial(s_wrd_partial),
      .m_wdat_valid(m_wdat_valid),
      .m_wdat_ready(m_wdat_ready),
      .m_wdat_data(m_wdat_data),
      .m_wdat_strb(m_wdat_strb),
      .s_erd_valid(s_erd_valid),
      .s_erd_ready(s_erd_ready),
      .s_erd_trk(s_erd_trk),
      .s_erd_beat(s_erd_beat),
      .m_erd_valid(m_erd_valid),
      .m_erd_ready(m_erd_ready),
      .m_erd_data(m_erd_data),
      .s_ewr_valid(s_ewr_valid),
      .s_ewr_ready(s_ewr_ready),
      .s_ewr_trk(s_ewr_trk),
      .s_ewr_beat(s_ewr_beat),
      .s_ewr_data(s_ewr_data)
  );

  // RESET AND POWER-UP
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (rst);
  end

  // FIRST READ REQUEST
  reg asked_reg;

  always @(posedge clk) begin
    if (rst) begin
      asked_reg <= 1'b0;
    end else if (s_erd_valid && s_erd_ready) begin
      asked_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!first && !asked_reg) a_data_no_early_return : assert (!m_erd_valid);
  end

  always @(*) begin
    if (!first && !rst) c_data_return : cover (m_erd_valid);
  end

endmodule
