module mkh_mesh_port_sva #(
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
    m_areq_stash_tgt,
    m_rspi_valid,
    m_rspi_htxn,
    m_rspi_txn,
    m_dati_valid,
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
    s_cdat_data,
    req_fifo_ready,
    req_fifo_count,
    req_owed_reg,
    rsp_owed_reg,
    dat_owed_reg,
    snp_credits_reg,
    rsp_out_credits_reg,
    dat_out_credits_reg,
    ecomp_ready,
    rsp_req,
    rsp_grant,
    rsp_pop
);
  `include "mkh_defs.vh"

  localparam REQ_OWED_W = $clog2(REQ_DEPTH + 1);
  localparam RSP_OWED_W = $clog2(RSP_DEPTH + 1);
  localparam DAT_OWED_W = $clog2(DAT_DEPTH + 1);
  localparam HELD_W = 8;
  localparam SHADOW_PTR_W = $clog2(REQ_DEPTH);
  localparam RSP_SOURCES = 3;
  localparam SRC_ECOMP = 1;
  localparam [CRD_W-1:0] CRD_MAX = {CRD_W{1'b1}};

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire s_req_valid;
  input wire [REQ_FLIT_W-1:0] s_req_flit;
  input wire s_req_credit;
  input wire m_snp_valid;
  input wire [SNP_FLIT_W-1:0] m_snp_flit;
  input wire m_snp_credit;
  input wire s_rsp_valid;
  input wire [RSPI_FLIT_W-1:0] s_rsp_flit;
  input wire s_rsp_credit;
  input wire m_rsp_valid;
  input wire [RSPO_FLIT_W-1:0] m_rsp_flit;
  input wire m_rsp_credit;
  input wire s_dat_valid;
  input wire s_dat_credit;
  input wire m_dat_valid;
  input wire [DATO_FLIT_W-1:0] m_dat_flit;
  input wire m_dat_credit;
  input wire m_areq_valid;
  input wire m_areq_ready;
  input wire [REQ_OP_W-1:0] m_areq_opcode;
  input wire [AGENT_W-1:0] m_areq_src;
  input wire [TXN_W-1:0] m_areq_txn;
  input wire [ADDR_W-1:0] m_areq_addr;
  input wire [AGENT_W-1:0] m_areq_stash_tgt;
  input wire m_rspi_valid;
  input wire [TRK_W-1:0] m_rspi_htxn;
  input wire [TXN_W-1:0] m_rspi_txn;
  input wire m_dati_valid;
  input wire s_snpo_valid;
  input wire s_snpo_ready;
  input wire [SNP_OP_W-1:0] s_snpo_opcode;
  input wire [AGENT_W-1:0] s_snpo_tgt;
  input wire [TRK_W-1:0] s_snpo_htxn;
  input wire [LINE_W-1:0] s_snpo_line;
  input wire [AGENT_W-1:0] s_snpo_fwd_id;
  input wire [TXN_W-1:0] s_snpo_fwd_txn;
  input wire s_arsp_valid;
  input wire s_arsp_ready;
  input wire [RSPO_OP_W-1:0] s_arsp_opcode;
  input wire [AGENT_W-1:0] s_arsp_tgt;
  input wire [TXN_W-1:0] s_arsp_txn;
  input wire [STS_W-1:0] s_arsp_status;
  input wire s_arsp_qos;
  input wire s_trsp_valid;
  input wire s_trsp_ready;
  input wire [RSPO_OP_W-1:0] s_trsp_opcode;
  input wire [AGENT_W-1:0] s_trsp_tgt;
  input wire [TXN_W-1:0] s_trsp_txn;
  input wire [TRK_W-1:0] s_trsp_htxn;
  input wire [LST_W-1:0] s_trsp_state;
  input wire [STS_W-1:0] s_trsp_status;
  input wire s_ecomp_valid;
  input wire ecomp_release;
  input wire s_cdat_valid;
  input wire s_cdat_ready;
  input wire [AGENT_W-1:0] s_cdat_tgt;
  input wire [TXN_W-1:0] s_cdat_txn;
  input wire [TRK_W-1:0] s_cdat_htxn;
  input wire s_cdat_beat;
  input wire [LST_W-1:0] s_cdat_state;
  input wire [STS_W-1:0] s_cdat_status;
  input wire [BE_W-1:0] s_cdat_be;
  input wire [DATA_W-1:0] s_cdat_data;
  input wire req_fifo_ready;
  input wire [$clog2(REQ_DEPTH+1)-1:0] req_fifo_count;
  input wire [REQ_OWED_W-1:0] req_owed_reg;
  input wire [RSP_OWED_W-1:0] rsp_owed_reg;
  input wire [DAT_OWED_W-1:0] dat_owed_reg;
  input wire [CRD_W-1:0] snp_credits_reg;
  input wire [CRD_W-1:0] rsp_out_credits_reg;
  input wire [CRD_W-1:0] dat_out_credits_reg;
  input wire ecomp_ready;
  input wire [RSP_SOURCES-1:0] rsp_req;
  input wire [RSP_SOURCES-1:0] rsp_grant;
  input wire [RSP_SOURCES-1:0] rsp_pop;

  wire snp_take = s_snpo_valid && s_snpo_ready;
  wire cdat_take = s_cdat_valid && s_cdat_ready;

  // CREDITS HELD BY THE MESH
  // Input side: credits returned and not yet used by a flit. Output side:
  // credits received and not yet used by a flit on the mesh.
  reg [HELD_W-1:0] req_held_reg;
  reg [HELD_W-1:0] rsp_held_reg;
  reg [HELD_W-1:0] dat_held_reg;
  reg [HELD_W-1:0] snp_avail_reg;
  reg [HELD_W-1:0] rsp_avail_reg;
  reg [HELD_W-1:0] dat_avail_reg;

  always @(posedge clk) begin
    if (rst) begin
      req_held_reg  <= {HELD_W{1'b0}};
      rsp_held_reg  <= {HELD_W{1'b0}};
      dat_held_reg  <= {HELD_W{1'b0}};
      snp_avail_reg <= {HELD_W{1'b0}};
      rsp_avail_reg <= {HELD_W{1'b0}};
      dat_avail_reg <= {HELD_W{1'b0}};
    end else begin
      req_held_reg  <= req_held_reg + s_req_credit - s_req_valid;
      rsp_held_reg  <= rsp_held_reg + s_rsp_credit - s_rsp_valid;
      dat_held_reg  <= dat_held_reg + s_dat_credit - s_dat_valid;
      snp_avail_reg <= snp_avail_reg + m_snp_credit - m_snp_valid;
      rsp_avail_reg <= rsp_avail_reg + m_rsp_credit - m_rsp_valid;
      dat_avail_reg <= dat_avail_reg + m_dat_credit - m_dat_valid;
    end
  end

  // INPUT CREDITS
  a_req_flit_has_credit :
  assert property (@(posedge clk) disable iff (rst) s_req_valid |-> req_held_reg != 0);

  a_rsp_flit_has_credit :
  assert property (@(posedge clk) disable iff (rst) s_rsp_valid |-> rsp_held_reg != 0);

  a_dat_flit_has_credit :
  assert property (@(posedge clk) disable iff (rst) s_dat_valid |-> dat_held_reg != 0);

  a_req_fifo_space :
  assert property (@(posedge clk) disable iff (rst) s_req_valid |-> req_fifo_ready);

  a_req_credit_after_init :
  assert property (@(posedge clk) disable iff (rst) s_req_credit |-> $past(init_done));

  a_req_credit_sum :
  assert property (@(posedge clk) disable iff (rst)
      req_owed_reg + s_req_credit + req_held_reg + req_fifo_count == REQ_DEPTH);

  a_rsp_credit_sum :
  assert property (@(posedge clk) disable iff (rst)
      rsp_owed_reg + s_rsp_credit + rsp_held_reg + m_rspi_valid == RSP_DEPTH);

  a_dat_credit_sum :
  assert property (@(posedge clk) disable iff (rst)
      dat_owed_reg + s_dat_credit + dat_held_reg + m_dati_valid == DAT_DEPTH);

  // REQUESTS TO ADMISSION
  a_areq_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_areq_valid && !m_areq_ready |=> m_areq_valid
      && $stable(
      {m_areq_opcode, m_areq_src, m_areq_txn, m_areq_addr, m_areq_stash_tgt}
  ));

  // Flits received, in order, against the fields admission sees.
  reg [REQ_FLIT_W-1:0] req_shadow[REQ_DEPTH];
  reg [SHADOW_PTR_W-1:0] shadow_wr_reg;
  reg [SHADOW_PTR_W-1:0] shadow_rd_reg;
  wire [REQ_FLIT_W-1:0] shadow_head = req_shadow[shadow_rd_reg];

  always @(posedge clk) begin
    if (rst) begin
      shadow_wr_reg <= {SHADOW_PTR_W{1'b0}};
      shadow_rd_reg <= {SHADOW_PTR_W{1'b0}};
    end else begin
      if (s_req_valid) begin
        req_shadow[shadow_wr_reg] <= s_req_flit;
        shadow_wr_reg <= (shadow_wr_reg == REQ_DEPTH - 1) ? '0 : shadow_wr_reg + 1'b1;
      end
      if (m_areq_valid && m_areq_ready) begin
        shadow_rd_reg <= (shadow_rd_reg == REQ_DEPTH - 1) ? '0 : shadow_rd_reg + 1'b1;
      end
    end
  end

  a_areq_fields :
  assert property (@(posedge clk) disable iff (rst)
      m_areq_valid |-> m_areq_opcode == shadow_head[REQ_OP_LSB+:REQ_OP_W] &&
      m_areq_src == shadow_head[REQ_SRC_LSB+:AGENT_W] &&
      m_areq_txn == shadow_head[REQ_TXN_LSB+:TXN_W] &&
      m_areq_stash_tgt == shadow_head[REQ_STASH_TGT_LSB+:AGENT_W]);

  // RESPONSES IN
  a_rspi_fields :
  assert property (@(posedge clk) disable iff (rst)
      s_rsp_valid |=> m_rspi_valid && m_rspi_htxn == $past(
      s_rsp_flit[RSPI_HTXN_LSB+:TRK_W]
  ) && m_rspi_txn == $past(
      s_rsp_flit[RSPI_TXN_LSB+:TXN_W]
  ));

  // OUTPUT CREDITS
  a_snp_credit_sum :
  assert property (@(posedge clk) disable iff (rst) snp_credits_reg + m_snp_valid == snp_avail_reg);

  a_rsp_credit_out_sum :
  assert property (@(posedge clk) disable iff (rst)
      rsp_out_credits_reg + m_rsp_valid == rsp_avail_reg);

  a_dat_credit_out_sum :
  assert property (@(posedge clk) disable iff (rst)
      dat_out_credits_reg + m_dat_valid == dat_avail_reg);

  a_snp_sent_with_credit :
  assert property (@(posedge clk) disable iff (rst) m_snp_valid |-> snp_avail_reg != 0);

  a_rsp_sent_with_credit :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid |-> rsp_avail_reg != 0);

  a_dat_sent_with_credit :
  assert property (@(posedge clk) disable iff (rst) m_dat_valid |-> dat_avail_reg != 0);

  a_snp_credit_no_wrap :
  assert property (@(posedge clk) disable iff (rst)
      m_snp_credit && snp_credits_reg == CRD_MAX |-> snp_take);

  a_rsp_credit_no_wrap :
  assert property (@(posedge clk) disable iff (rst)
      m_rsp_credit && rsp_out_credits_reg == CRD_MAX |-> |rsp_pop);

  a_dat_credit_no_wrap :
  assert property (@(posedge clk) disable iff (rst)
      m_dat_credit && dat_out_credits_reg == CRD_MAX |-> cdat_take);

  // SNOOP OUT
  a_snpo_ready_from_credit :
  assert property (@(posedge clk) disable iff (rst) s_snpo_ready == (snp_credits_reg != 0));

  a_snpo_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_snpo_valid && !s_snpo_ready |=> s_snpo_valid
      && $stable(
      {s_snpo_opcode, s_snpo_tgt, s_snpo_htxn, s_snpo_line, s_snpo_fwd_id, s_snpo_fwd_txn}
  ));

  a_snp_next_cycle :
  assert property (@(posedge clk) disable iff (rst) snp_take |=> m_snp_valid);

  a_snp_only_taken :
  assert property (@(posedge clk) disable iff (rst) !snp_take |=> !m_snp_valid);

  a_snp_fields :
  assert property (@(posedge clk) disable iff (rst)
      snp_take |=> m_snp_flit[SNP_OP_LSB+:SNP_OP_W] == $past(
      s_snpo_opcode
  ) && m_snp_flit[SNP_TGT_LSB+:AGENT_W] == $past(
      s_snpo_tgt
  ) && m_snp_flit[SNP_HTXN_LSB+:TRK_W] == $past(
      s_snpo_htxn
  ) && m_snp_flit[SNP_LINE_LSB+:LINE_W] == $past(
      s_snpo_line
  ) && m_snp_flit[SNP_FWD_ID_LSB+:AGENT_W] == $past(
      s_snpo_fwd_id
  ) && m_snp_flit[SNP_FWD_TXN_LSB+:TXN_W] == $past(
      s_snpo_fwd_txn
  ));

  // RESPONSE OUT
  a_arsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_arsp_valid && !s_arsp_ready |=> s_arsp_valid
      && $stable(
      {s_arsp_opcode, s_arsp_tgt, s_arsp_txn, s_arsp_status, s_arsp_qos}
  ));

  a_trsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_trsp_valid && !s_trsp_ready |=> s_trsp_valid
      && $stable(
      {s_trsp_opcode, s_trsp_tgt, s_trsp_txn, s_trsp_htxn, s_trsp_state, s_trsp_status}
  ));

  a_ecomp_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_ecomp_valid |-> ecomp_ready);

  a_rsp_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rsp_grant));

  a_rsp_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (rsp_grant & ~rsp_req) == 0);

  a_rsp_grant_live :
  assert property (@(posedge clk) disable iff (rst) |rsp_req |-> |rsp_grant);

  a_rsp_pop_needs_credit :
  assert property (@(posedge clk) disable iff (rst) |rsp_pop |-> rsp_out_credits_reg != 0);

  a_rsp_next_cycle :
  assert property (@(posedge clk) disable iff (rst) |rsp_pop |=> m_rsp_valid);

  a_rsp_only_popped :
  assert property (@(posedge clk) disable iff (rst) rsp_pop == 0 |=> !m_rsp_valid);

  a_ecomp_release_pulse :
  assert property (@(posedge clk) disable iff (rst) rsp_pop[SRC_ECOMP] |=> ecomp_release);

  a_ecomp_release_only :
  assert property (@(posedge clk) disable iff (rst) !rsp_pop[SRC_ECOMP] |=> !ecomp_release);

  a_ecomp_release_is_comp :
  assert property (@(posedge clk) disable iff (rst)
      ecomp_release |-> m_rsp_valid && m_rsp_flit[RSPO_OP_LSB+:RSPO_OP_W] == RSPO_COMP);

  // DATA OUT
  a_cdat_ready_from_credit :
  assert property (@(posedge clk) disable iff (rst) s_cdat_ready == (dat_out_credits_reg != 0));

  a_cdat_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_cdat_valid && !s_cdat_ready |=> s_cdat_valid
      && $stable(
      {s_cdat_tgt, s_cdat_txn, s_cdat_htxn, s_cdat_beat,
                 s_cdat_state, s_cdat_status, s_cdat_be, s_cdat_data}
  ));

  a_dat_next_cycle :
  assert property (@(posedge clk) disable iff (rst) cdat_take |=> m_dat_valid);

  a_dat_only_taken :
  assert property (@(posedge clk) disable iff (rst) !cdat_take |=> !m_dat_valid);

  a_dat_fields :
  assert property (@(posedge clk) disable iff (rst)
      cdat_take |=> m_dat_flit[DATO_TGT_LSB+:AGENT_W] == $past(
      s_cdat_tgt
  ) && m_dat_flit[DATO_TXN_LSB+:TXN_W] == $past(
      s_cdat_txn
  ) && m_dat_flit[DATO_HTXN_LSB+:TRK_W] == $past(
      s_cdat_htxn
  ) && m_dat_flit[DATO_BEAT_LSB] == $past(
      s_cdat_beat
  ) && m_dat_flit[DATO_BE_LSB+:BE_W] == $past(
      s_cdat_be
  ) && m_dat_flit[DATO_DATA_LSB+:DATA_W] == $past(
      s_cdat_data
  ));

  // RESET
  // These run in reset, so they carry no disable clause.
  a_nothing_taken_in_reset :
  assert property (@(posedge clk)
      rst |-> !s_snpo_ready && !s_arsp_ready && !s_trsp_ready && !s_cdat_ready && !m_areq_valid);

  a_no_credit_in_reset :
  assert property (@(posedge clk) rst |-> !s_req_credit && !s_rsp_credit && !s_dat_credit);

  a_quiet_after_reset :
  assert property (@(posedge clk)
      rst |=> !m_snp_valid && !m_rsp_valid && !m_dat_valid && !m_rspi_valid && !m_dati_valid
      && !ecomp_release && !s_req_credit && !s_rsp_credit && !s_dat_credit);

endmodule

bind mkh_mesh_port mkh_mesh_port_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_mesh_port_sva (
    .clk                (clk),
    .rst                (rst),
    .init_done          (init_done),
    .s_req_valid        (s_req_valid),
    .s_req_flit         (s_req_flit),
    .s_req_credit       (s_req_credit),
    .m_snp_valid        (m_snp_valid),
    .m_snp_flit         (m_snp_flit),
    .m_snp_credit       (m_snp_credit),
    .s_rsp_valid        (s_rsp_valid),
    .s_rsp_flit         (s_rsp_flit),
    .s_rsp_credit       (s_rsp_credit),
    .m_rsp_valid        (m_rsp_valid),
    .m_rsp_flit         (m_rsp_flit),
    .m_rsp_credit       (m_rsp_credit),
    .s_dat_valid        (s_dat_valid),
    .s_dat_credit       (s_dat_credit),
    .m_dat_valid        (m_dat_valid),
    .m_dat_flit         (m_dat_flit),
    .m_dat_credit       (m_dat_credit),
    .m_areq_valid       (m_areq_valid),
    .m_areq_ready       (m_areq_ready),
    .m_areq_opcode      (m_areq_opcode),
    .m_areq_src         (m_areq_src),
    .m_areq_txn         (m_areq_txn),
    .m_areq_addr        (m_areq_addr),
    .m_areq_stash_tgt   (m_areq_stash_tgt),
    .m_rspi_valid       (m_rspi_valid),
    .m_rspi_htxn        (m_rspi_htxn),
    .m_rspi_txn         (m_rspi_txn),
    .m_dati_valid       (m_dati_valid),
    .s_snpo_valid       (s_snpo_valid),
    .s_snpo_ready       (s_snpo_ready),
    .s_snpo_opcode      (s_snpo_opcode),
    .s_snpo_tgt         (s_snpo_tgt),
    .s_snpo_htxn        (s_snpo_htxn),
    .s_snpo_line        (s_snpo_line),
    .s_snpo_fwd_id      (s_snpo_fwd_id),
    .s_snpo_fwd_txn     (s_snpo_fwd_txn),
    .s_arsp_valid       (s_arsp_valid),
    .s_arsp_ready       (s_arsp_ready),
    .s_arsp_opcode      (s_arsp_opcode),
    .s_arsp_tgt         (s_arsp_tgt),
    .s_arsp_txn         (s_arsp_txn),
    .s_arsp_status      (s_arsp_status),
    .s_arsp_qos         (s_arsp_qos),
    .s_trsp_valid       (s_trsp_valid),
    .s_trsp_ready       (s_trsp_ready),
    .s_trsp_opcode      (s_trsp_opcode),
    .s_trsp_tgt         (s_trsp_tgt),
    .s_trsp_txn         (s_trsp_txn),
    .s_trsp_htxn        (s_trsp_htxn),
    .s_trsp_state       (s_trsp_state),
    .s_trsp_status      (s_trsp_status),
    .s_ecomp_valid      (s_ecomp_valid),
    .ecomp_release      (ecomp_release),
    .s_cdat_valid       (s_cdat_valid),
    .s_cdat_ready       (s_cdat_ready),
    .s_cdat_tgt         (s_cdat_tgt),
    .s_cdat_txn         (s_cdat_txn),
    .s_cdat_htxn        (s_cdat_htxn),
    .s_cdat_beat        (s_cdat_beat),
    .s_cdat_state       (s_cdat_state),
    .s_cdat_status      (s_cdat_status),
    .s_cdat_be          (s_cdat_be),
    .s_cdat_data        (s_cdat_data),
    .req_fifo_ready     (req_fifo_ready),
    .req_fifo_count     (req_fifo_count),
    .req_owed_reg       (req_owed_reg),
    .rsp_owed_reg       (rsp_owed_reg),
    .dat_owed_reg       (dat_owed_reg),
    .snp_credits_reg    (snp_credits_reg),
    .rsp_out_credits_reg(rsp_out_credits_reg),
    .dat_out_credits_reg(dat_out_credits_reg),
    .ecomp_ready        (ecomp_ready),
    .rsp_req            (rsp_req),
    .rsp_grant          (rsp_grant),
    .rsp_pop            (rsp_pop)
);
