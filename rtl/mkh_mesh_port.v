// Mesh port: credited input buffers, output credit counters, flit pack and unpack.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_mesh_port #(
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
    m_areq_stash_tgt,
    m_rspi_valid,
    m_rspi_opcode,
    m_rspi_src,
    m_rspi_htxn,
    m_rspi_state,
    m_rspi_fwd,
    m_rspi_evicting,
    m_rspi_txn,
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
  // verilator lint_on UNUSEDPARAM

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
  output wire [AGENT_W-1:0] m_areq_stash_tgt;

  // responses in, always sunk
  output wire m_rspi_valid;
  output wire [RSPI_OP_W-1:0] m_rspi_opcode;
  output wire [AGENT_W-1:0] m_rspi_src;
  output wire [TRK_W-1:0] m_rspi_htxn;
  output wire [LST_W-1:0] m_rspi_state;
  output wire m_rspi_fwd;
  output wire m_rspi_evicting;
  output wire [TXN_W-1:0] m_rspi_txn;  // target's txn in an accepting SnpResp to SnpStash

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


  localparam REQ_OWED_W = $clog2(REQ_DEPTH + 1);
  localparam RSP_OWED_W = $clog2(RSP_DEPTH + 1);
  localparam DAT_OWED_W = $clog2(DAT_DEPTH + 1);
  localparam [31:0] REQ_DEPTH_WORD = REQ_DEPTH;
  localparam [31:0] RSP_DEPTH_WORD = RSP_DEPTH;
  localparam [31:0] DAT_DEPTH_WORD = DAT_DEPTH;
  localparam ECOMP_W = AGENT_W + TXN_W;
  localparam RSP_SKID_DEPTH = 2;
  localparam RSP_SOURCES = 3;
  localparam SRC_ADMIT = 0;
  localparam SRC_ECOMP = 1;
  localparam SRC_TRACKER = 2;

  // SPARE FIFO OUTPUTS
  // Fill levels and the request and Evict completion readies are read by the
  // bound checker only, and the response grant index is not needed.
  // verilator lint_off UNUSEDSIGNAL
  wire                                req_fifo_ready;
  wire [     $clog2(REQ_DEPTH+1)-1:0] req_fifo_count;
  wire                                ecomp_ready;
  wire [$clog2(RSP_SKID_DEPTH+1)-1:0] arsp_count;
  wire [$clog2(RSP_SKID_DEPTH+1)-1:0] trsp_count;
  wire [   $clog2(ECOMP_DEPTH+1)-1:0] ecomp_count;
  wire [     $clog2(RSP_SOURCES)-1:0] rsp_grant_idx;
  // verilator lint_on UNUSEDSIGNAL

  // REQUEST IN
  wire [              REQ_FLIT_W-1:0] req_head;
  wire                                req_pop;

  mkh_fifo #(
      .WIDTH   (REQ_FLIT_W),
      .DEPTH   (REQ_DEPTH),
      .HEAD_REG(1)
  ) u_req_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_req_valid),
      .s_ready(req_fifo_ready),
      .s_data (s_req_flit),
      .m_valid(m_areq_valid),
      .m_ready(m_areq_ready),
      .m_data (req_head),
      .count  (req_fifo_count)
  );

  assign req_pop          = m_areq_valid && m_areq_ready;

  assign m_areq_opcode    = req_head[REQ_OP_LSB+:REQ_OP_W];
  assign m_areq_src       = req_head[REQ_SRC_LSB+:AGENT_W];
  assign m_areq_txn       = req_head[REQ_TXN_LSB+:TXN_W];
  assign m_areq_addr      = req_head[REQ_ADDR_LSB+:ADDR_W];
  assign m_areq_qos       = req_head[REQ_QOS_LSB];
  assign m_areq_granted   = req_head[REQ_GRANTED_LSB];
  assign m_areq_amo_op    = req_head[REQ_AMO_OP_LSB+:AMO_OP_W];
  assign m_areq_amo_size  = req_head[REQ_AMO_SIZE_LSB+:AMO_SIZE_W];
  assign m_areq_stash_tgt = req_head[REQ_STASH_TGT_LSB+:AGENT_W];

  // RESPONSE AND DATA IN
  // Both channels drain every cycle without a stall, so a single input
  // register holds the only flit that can be waiting. The credits still cover
  // RSP_DEPTH and DAT_DEPTH flits in flight on the mesh.
  reg                   rsp_valid_reg;
  reg [RSPI_FLIT_W-1:0] rsp_flit_reg;
  reg                   dat_valid_reg;
  reg [DATI_FLIT_W-1:0] dat_flit_reg;

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
      dat_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s_rsp_valid;
      dat_valid_reg <= s_dat_valid;
    end
  end

  always @(posedge clk) begin
    if (s_rsp_valid) begin
      rsp_flit_reg <= s_rsp_flit;
    end
    if (s_dat_valid) begin
      dat_flit_reg <= s_dat_flit;
    end
  end

  assign m_rspi_valid    = rsp_valid_reg;
  assign m_rspi_opcode   = rsp_flit_reg[RSPI_OP_LSB+:RSPI_OP_W];
  assign m_rspi_src      = rsp_flit_reg[RSPI_SRC_LSB+:AGENT_W];
  assign m_rspi_htxn     = rsp_flit_reg[RSPI_HTXN_LSB+:TRK_W];
  assign m_rspi_state    = rsp_flit_reg[RSPI_STATE_LSB+:LST_W];
  assign m_rspi_fwd      = rsp_flit_reg[RSPI_FWD_LSB];
  assign m_rspi_evicting = rsp_flit_reg[RSPI_EVICTING_LSB];
  assign m_rspi_txn      = rsp_flit_reg[RSPI_TXN_LSB+:TXN_W];

  assign m_dati_valid    = dat_valid_reg;
  assign m_dati_opcode   = dat_flit_reg[DATI_OP_LSB+:DATI_OP_W];
  assign m_dati_src      = dat_flit_reg[DATI_SRC_LSB+:AGENT_W];
  assign m_dati_htxn     = dat_flit_reg[DATI_HTXN_LSB+:TRK_W];
  assign m_dati_beat     = dat_flit_reg[DATI_BEAT_LSB];
  assign m_dati_state    = dat_flit_reg[DATI_STATE_LSB+:LST_W];
  assign m_dati_fwd      = dat_flit_reg[DATI_FWD_LSB];
  assign m_dati_evicting = dat_flit_reg[DATI_EVICTING_LSB];
  assign m_dati_be       = dat_flit_reg[DATI_BE_LSB+:BE_W];
  assign m_dati_data     = dat_flit_reg[DATI_DATA_LSB+:DATA_W];

  // CREDIT RETURN
  reg  [REQ_OWED_W-1:0] req_owed_reg;
  reg  [REQ_OWED_W-1:0] req_owed_next;
  reg  [RSP_OWED_W-1:0] rsp_owed_reg;
  reg  [RSP_OWED_W-1:0] rsp_owed_next;
  reg  [DAT_OWED_W-1:0] dat_owed_reg;
  reg  [DAT_OWED_W-1:0] dat_owed_next;
  reg                   req_credit_reg;
  reg                   rsp_credit_reg;
  reg                   dat_credit_reg;
  wire                  req_credit_next;
  wire                  rsp_credit_next;
  wire                  dat_credit_next;

  // Request credits wait for the directory init sweep.
  assign req_credit_next = init_done && (req_owed_reg != {REQ_OWED_W{1'b0}});
  assign rsp_credit_next = (rsp_owed_reg != {RSP_OWED_W{1'b0}});
  assign dat_credit_next = (dat_owed_reg != {DAT_OWED_W{1'b0}});

  always @(*) begin
    req_owed_next = req_owed_reg + {{(REQ_OWED_W - 1) {1'b0}}, req_pop}
        - {{(REQ_OWED_W - 1) {1'b0}}, req_credit_next};
    rsp_owed_next = rsp_owed_reg + {{(RSP_OWED_W - 1) {1'b0}}, rsp_valid_reg}
        - {{(RSP_OWED_W - 1) {1'b0}}, rsp_credit_next};
    dat_owed_next = dat_owed_reg + {{(DAT_OWED_W - 1) {1'b0}}, dat_valid_reg}
        - {{(DAT_OWED_W - 1) {1'b0}}, dat_credit_next};
  end

  always @(posedge clk) begin
    if (rst) begin
      req_owed_reg   <= REQ_DEPTH_WORD[REQ_OWED_W-1:0];
      rsp_owed_reg   <= RSP_DEPTH_WORD[RSP_OWED_W-1:0];
      dat_owed_reg   <= DAT_DEPTH_WORD[DAT_OWED_W-1:0];
      req_credit_reg <= 1'b0;
      rsp_credit_reg <= 1'b0;
      dat_credit_reg <= 1'b0;
    end else begin
      req_owed_reg   <= req_owed_next;
      rsp_owed_reg   <= rsp_owed_next;
      dat_owed_reg   <= dat_owed_next;
      req_credit_reg <= req_credit_next;
      rsp_credit_reg <= rsp_credit_next;
      dat_credit_reg <= dat_credit_next;
    end
  end

  // A pulse registered just before reset must not leave in its first cycle.
  assign s_req_credit = req_credit_reg && !rst;
  assign s_rsp_credit = rsp_credit_reg && !rst;
  assign s_dat_credit = dat_credit_reg && !rst;

  // SNOOP OUT
  reg  [     CRD_W-1:0] snp_credits_reg;
  reg  [     CRD_W-1:0] snp_credits_next;
  reg                   snp_valid_reg;
  reg  [SNP_FLIT_W-1:0] snp_flit_reg;
  reg  [SNP_FLIT_W-1:0] snp_flit_next;
  wire                  snp_send;

  assign s_snpo_ready = !rst && (snp_credits_reg != {CRD_W{1'b0}});
  assign snp_send     = s_snpo_valid && s_snpo_ready;

  always @(*) begin
    snp_flit_next = {SNP_FLIT_W{1'b0}};
    snp_flit_next[SNP_OP_LSB+:SNP_OP_W] = s_snpo_opcode;
    snp_flit_next[SNP_TGT_LSB+:AGENT_W] = s_snpo_tgt;
    snp_flit_next[SNP_HTXN_LSB+:TRK_W] = s_snpo_htxn;
    snp_flit_next[SNP_LINE_LSB+:LINE_W] = s_snpo_line;
    snp_flit_next[SNP_FWD_ID_LSB+:AGENT_W] = s_snpo_fwd_id;
    snp_flit_next[SNP_FWD_TXN_LSB+:TXN_W] = s_snpo_fwd_txn;
    snp_credits_next = snp_credits_reg + {{(CRD_W - 1) {1'b0}}, m_snp_credit}
        - {{(CRD_W - 1) {1'b0}}, snp_send};
  end

  always @(posedge clk) begin
    if (rst) begin
      snp_credits_reg <= {CRD_W{1'b0}};
      snp_valid_reg   <= 1'b0;
    end else begin
      snp_credits_reg <= snp_credits_next;
      snp_valid_reg   <= snp_send;
    end
  end

  always @(posedge clk) begin
    if (snp_send) begin
      snp_flit_reg <= snp_flit_next;
    end
  end

  assign m_snp_valid = snp_valid_reg && !rst;
  assign m_snp_flit  = snp_flit_reg;

  // RESPONSE OUT SOURCES
  // Admission and tracker responses enter two-entry skid buffers, so their
  // ready is a register and the tracker's own arbitration ends at a flop.
  reg  [RSPO_FLIT_W-1:0] arsp_flit;
  reg  [RSPO_FLIT_W-1:0] trsp_flit;
  wire                   arsp_head_valid;
  wire [RSPO_FLIT_W-1:0] arsp_head;
  wire                   trsp_head_valid;
  wire [RSPO_FLIT_W-1:0] trsp_head;
  wire                   ecomp_head_valid;
  wire [    ECOMP_W-1:0] ecomp_head;
  reg  [RSPO_FLIT_W-1:0] ecomp_flit;
  wire [RSP_SOURCES-1:0] rsp_pop;

  always @(*) begin
    arsp_flit                          = {RSPO_FLIT_W{1'b0}};
    arsp_flit[RSPO_OP_LSB+:RSPO_OP_W]  = s_arsp_opcode;
    arsp_flit[RSPO_TGT_LSB+:AGENT_W]   = s_arsp_tgt;
    arsp_flit[RSPO_TXN_LSB+:TXN_W]     = s_arsp_txn;
    arsp_flit[RSPO_STATE_LSB+:LST_W]   = LST_I;
    arsp_flit[RSPO_STATUS_LSB+:STS_W]  = s_arsp_status;
    arsp_flit[RSPO_QOS_LSB]            = s_arsp_qos;

    trsp_flit                          = {RSPO_FLIT_W{1'b0}};
    trsp_flit[RSPO_OP_LSB+:RSPO_OP_W]  = s_trsp_opcode;
    trsp_flit[RSPO_TGT_LSB+:AGENT_W]   = s_trsp_tgt;
    trsp_flit[RSPO_TXN_LSB+:TXN_W]     = s_trsp_txn;
    trsp_flit[RSPO_HTXN_LSB+:TRK_W]    = s_trsp_htxn;
    trsp_flit[RSPO_STATE_LSB+:LST_W]   = s_trsp_state;
    trsp_flit[RSPO_STATUS_LSB+:STS_W]  = s_trsp_status;
    trsp_flit[RSPO_QOS_LSB]            = QOS_LOW;

    ecomp_flit                         = {RSPO_FLIT_W{1'b0}};
    ecomp_flit[RSPO_OP_LSB+:RSPO_OP_W] = RSPO_COMP;
    ecomp_flit[RSPO_TGT_LSB+:AGENT_W]  = ecomp_head[TXN_W+:AGENT_W];
    ecomp_flit[RSPO_TXN_LSB+:TXN_W]    = ecomp_head[0+:TXN_W];
    ecomp_flit[RSPO_STATE_LSB+:LST_W]  = LST_I;
    ecomp_flit[RSPO_STATUS_LSB+:STS_W] = STS_OK;
    ecomp_flit[RSPO_QOS_LSB]           = QOS_LOW;
  end

  mkh_fifo #(
      .WIDTH(RSPO_FLIT_W),
      .DEPTH(RSP_SKID_DEPTH)
  ) u_arsp_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_arsp_valid),
      .s_ready(s_arsp_ready),
      .s_data (arsp_flit),
      .m_valid(arsp_head_valid),
      .m_ready(rsp_pop[SRC_ADMIT]),
      .m_data (arsp_head),
      .count  (arsp_count)
  );

  mkh_fifo #(
      .WIDTH(RSPO_FLIT_W),
      .DEPTH(RSP_SKID_DEPTH)
  ) u_trsp_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_trsp_valid),
      .s_ready(s_trsp_ready),
      .s_data (trsp_flit),
      .m_valid(trsp_head_valid),
      .m_ready(rsp_pop[SRC_TRACKER]),
      .m_data (trsp_head),
      .count  (trsp_count)
  );

  // Admission reserves a slot before it issues the Evict, so the queue has
  // no ready and a push into a full queue is a checker failure.
  mkh_fifo #(
      .WIDTH(ECOMP_W),
      .DEPTH(ECOMP_DEPTH)
  ) u_ecomp_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_ecomp_valid),
      .s_ready(ecomp_ready),
      .s_data ({s_ecomp_tgt, s_ecomp_txn}),
      .m_valid(ecomp_head_valid),
      .m_ready(rsp_pop[SRC_ECOMP]),
      .m_data (ecomp_head),
      .count  (ecomp_count)
  );

  // RESPONSE OUT ARBITRATION
  wire [RSP_SOURCES-1:0] rsp_req;
  wire [RSP_SOURCES-1:0] rsp_grant;
  wire                   rsp_send;
  reg  [      CRD_W-1:0] rsp_out_credits_reg;
  reg  [      CRD_W-1:0] rsp_out_credits_next;
  reg                    rsp_out_valid_reg;
  reg  [RSPO_FLIT_W-1:0] rsp_out_flit_reg;
  reg  [RSPO_FLIT_W-1:0] rsp_out_flit_next;
  reg                    ecomp_release_reg;
  wire                   rsp_has_credit;

  assign rsp_req[SRC_ADMIT]   = arsp_head_valid;
  assign rsp_req[SRC_ECOMP]   = ecomp_head_valid;
  assign rsp_req[SRC_TRACKER] = trsp_head_valid;

  assign rsp_has_credit       = (rsp_out_credits_reg != {CRD_W{1'b0}});
  assign rsp_send             = rsp_has_credit && (|rsp_req);
  assign rsp_pop              = rsp_has_credit ? rsp_grant : {RSP_SOURCES{1'b0}};

  mkh_rr_arb #(
      .N(RSP_SOURCES)
  ) u_rsp_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (rsp_req),
      .advance  (rsp_has_credit),
      .grant    (rsp_grant),
      .grant_idx(rsp_grant_idx)
  );

  always @(*) begin
    rsp_out_flit_next = ({RSPO_FLIT_W{rsp_grant[SRC_ADMIT]}} & arsp_head)
        | ({RSPO_FLIT_W{rsp_grant[SRC_ECOMP]}} & ecomp_flit)
        | ({RSPO_FLIT_W{rsp_grant[SRC_TRACKER]}} & trsp_head);
    rsp_out_credits_next = rsp_out_credits_reg + {{(CRD_W - 1) {1'b0}}, m_rsp_credit}
        - {{(CRD_W - 1) {1'b0}}, rsp_send};
  end

  always @(posedge clk) begin
    if (rst) begin
      rsp_out_credits_reg <= {CRD_W{1'b0}};
      rsp_out_valid_reg   <= 1'b0;
      ecomp_release_reg   <= 1'b0;
    end else begin
      rsp_out_credits_reg <= rsp_out_credits_next;
      rsp_out_valid_reg   <= rsp_send;
      ecomp_release_reg   <= rsp_pop[SRC_ECOMP];
    end
  end

  always @(posedge clk) begin
    if (rsp_send) begin
      rsp_out_flit_reg <= rsp_out_flit_next;
    end
  end

  assign m_rsp_valid   = rsp_out_valid_reg && !rst;
  assign m_rsp_flit    = rsp_out_flit_reg;
  assign ecomp_release = ecomp_release_reg;

  // DATA OUT
  reg  [      CRD_W-1:0] dat_out_credits_reg;
  reg  [      CRD_W-1:0] dat_out_credits_next;
  reg                    dat_out_valid_reg;
  reg  [DATO_FLIT_W-1:0] dat_out_flit_reg;
  reg  [DATO_FLIT_W-1:0] dat_out_flit_next;
  wire                   dat_send;

  assign s_cdat_ready = !rst && (dat_out_credits_reg != {CRD_W{1'b0}});
  assign dat_send     = s_cdat_valid && s_cdat_ready;

  always @(*) begin
    dat_out_flit_next = {DATO_FLIT_W{1'b0}};
    dat_out_flit_next[DATO_TGT_LSB+:AGENT_W] = s_cdat_tgt;
    dat_out_flit_next[DATO_TXN_LSB+:TXN_W] = s_cdat_txn;
    dat_out_flit_next[DATO_HTXN_LSB+:TRK_W] = s_cdat_htxn;
    dat_out_flit_next[DATO_BEAT_LSB] = s_cdat_beat;
    dat_out_flit_next[DATO_STATE_LSB+:LST_W] = s_cdat_state;
    dat_out_flit_next[DATO_STATUS_LSB+:STS_W] = s_cdat_status;
    dat_out_flit_next[DATO_BE_LSB+:BE_W] = s_cdat_be;
    dat_out_flit_next[DATO_DATA_LSB+:DATA_W] = s_cdat_data;
    dat_out_credits_next = dat_out_credits_reg + {{(CRD_W - 1) {1'b0}}, m_dat_credit}
        - {{(CRD_W - 1) {1'b0}}, dat_send};
  end

  always @(posedge clk) begin
    if (rst) begin
      dat_out_credits_reg <= {CRD_W{1'b0}};
      dat_out_valid_reg   <= 1'b0;
    end else begin
      dat_out_credits_reg <= dat_out_credits_next;
      dat_out_valid_reg   <= dat_send;
    end
  end

  always @(posedge clk) begin
    if (dat_send) begin
      dat_out_flit_reg <= dat_out_flit_next;
    end
  end

  assign m_dat_valid = dat_out_valid_reg && !rst;
  assign m_dat_flit  = dat_out_flit_reg;

endmodule
