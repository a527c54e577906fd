// Manukau-HN directory home node slice.
// The shared include defines more than the top level reads.
// verilator lint_off UNUSEDPARAM
module mkh_home #(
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
    slice_id,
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
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;
  input wire [SLICE_W-1:0] slice_id;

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

  // AXI4 master
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [8-1:0] m_axi_awlen;
  output wire [3-1:0] m_axi_awsize;
  output wire [2-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DATA_W-1:0] m_axi_wdata;
  output wire [BE_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [2-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [ADDR_W-1:0] m_axi_araddr;
  output wire [8-1:0] m_axi_arlen;
  output wire [3-1:0] m_axi_arsize;
  output wire [2-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [DATA_W-1:0] m_axi_rdata;
  input wire [2-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // APB slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // interrupt
  output wire irq;

  // INTERNAL NETS
  wire [QOS_WEIGHT_W-1:0] cfg_low_weight;
  wire [TRK_W-1:0] cfg_high_reserve;
  wire cfg_stash_en;
  wire cfg_overflow_mode;
  wire admit_hold;
  wire rop_valid;
  wire rop_ready;
  wire [DOP_W-1:0] rop_kind;
  wire [LINE_W-1:0] rop_line;
  wire rres_valid;
  wire [SET_W-1:0] rres_set;
  wire rres_again;
  wire inj_valid;
  wire [CODE_W-1:0] inj_mask;
  wire inj_taken;
  wire amo_flush_req;
  wire amo_flush_done;
  wire init_done;
  wire areq_valid;
  wire areq_ready;
  wire [REQ_OP_W-1:0] areq_opcode;
  wire [AGENT_W-1:0] areq_src;
  wire [TXN_W-1:0] areq_txn;
  wire [ADDR_W-1:0] areq_addr;
  wire areq_qos;
  wire areq_granted;
  wire [AMO_OP_W-1:0] areq_amo_op;
  wire [AMO_SIZE_W-1:0] areq_amo_size;
  wire [AGENT_W-1:0] areq_stash_tgt;
  wire rspi_valid;
  wire [RSPI_OP_W-1:0] rspi_opcode;
  wire [AGENT_W-1:0] rspi_src;
  wire [TRK_W-1:0] rspi_htxn;
  wire [LST_W-1:0] rspi_state;
  wire rspi_fwd;
  wire rspi_evicting;
  wire [TXN_W-1:0] rspi_txn;
  wire [AGENT_W-1:0] alloc_stash_tgt;
  wire dati_valid;
  wire [DATI_OP_W-1:0] dati_opcode;
  wire [AGENT_W-1:0] dati_src;
  wire [TRK_W-1:0] dati_htxn;
  wire dati_beat;
  wire [LST_W-1:0] dati_state;
  wire dati_fwd;
  wire dati_evicting;
  wire [BE_W-1:0] dati_be;
  wire [DATA_W-1:0] dati_data;
  wire snpo_valid;
  wire snpo_ready;
  wire [SNP_OP_W-1:0] snpo_opcode;
  wire [AGENT_W-1:0] snpo_tgt;
  wire [TRK_W-1:0] snpo_htxn;
  wire [LINE_W-1:0] snpo_line;
  wire [AGENT_W-1:0] snpo_fwd_id;
  wire [TXN_W-1:0] snpo_fwd_txn;
  wire arsp_valid;
  wire arsp_ready;
  wire [RSPO_OP_W-1:0] arsp_opcode;
  wire [AGENT_W-1:0] arsp_tgt;
  wire [TXN_W-1:0] arsp_txn;
  wire [STS_W-1:0] arsp_status;
  wire arsp_qos;
  wire trsp_valid;
  wire trsp_ready;
  wire [RSPO_OP_W-1:0] trsp_opcode;
  wire [AGENT_W-1:0] trsp_tgt;
  wire [TXN_W-1:0] trsp_txn;
  wire [TRK_W-1:0] trsp_htxn;
  wire [LST_W-1:0] trsp_state;
  wire [STS_W-1:0] trsp_status;
  wire ecomp_valid;
  wire [AGENT_W-1:0] ecomp_tgt;
  wire [TXN_W-1:0] ecomp_txn;
  wire ecomp_release;
  wire cdat_valid;
  wire cdat_ready;
  wire [AGENT_W-1:0] cdat_tgt;
  wire [TXN_W-1:0] cdat_txn;
  wire [TRK_W-1:0] cdat_htxn;
  wire cdat_beat;
  wire [LST_W-1:0] cdat_state;
  wire [STS_W-1:0] cdat_status;
  wire [BE_W-1:0] cdat_be;
  wire [DATA_W-1:0] cdat_data;
  wire dcd_valid;
  wire dcd_ready;
  wire [AGENT_W-1:0] dcd_tgt;
  wire [TXN_W-1:0] dcd_txn;
  wire [TRK_W-1:0] dcd_htxn;
  wire dcd_beat;
  wire [LST_W-1:0] dcd_state;
  wire [STS_W-1:0] dcd_status;
  wire [BE_W-1:0] dcd_be;
  wire [DATA_W-1:0] dcd_data;
  wire [LINE_W-1:0] probe_line;
  wire probe_hit;
  wire [TRK_W-1:0] probe_tail;
  wire probe_tail_amo;
  wire amo_probe_hit;
  wire [NUM_TRK-1:0] trk_free;
  wire [NUM_TRK*LINE_W-1:0] trk_line;
  wire alloc_valid;
  wire alloc_res;
  wire [TRK_W-1:0] alloc_trk;
  wire [REQ_OP_W-1:0] alloc_opcode;
  wire [AGENT_W-1:0] alloc_src;
  wire [TXN_W-1:0] alloc_txn;
  wire [ADDR_W-1:0] alloc_addr;
  wire alloc_qos;
  wire [AMO_OP_W-1:0] alloc_amo_op;
  wire [AMO_SIZE_W-1:0] alloc_amo_size;
  wire alloc_pred_valid;
  wire [TRK_W-1:0] alloc_pred;
  wire aop_valid;
  wire aop_ready;
  wire [DOP_W-1:0] aop_kind;
  wire [TRK_W-1:0] aop_trk;
  wire [REQ_OP_W-1:0] aop_opcode;
  wire [LINE_W-1:0] aop_line;
  wire [AGENT_W-1:0] aop_agent;
  wire [TXN_W-1:0] aop_txn;
  wire aerr_valid;
  wire [AERR_W-1:0] aerr_code;
  wire [AGENT_W-1:0] aerr_src;
  wire [TXN_W-1:0] aerr_txn;
  wire [ADDR_W-1:0] aerr_addr;
  wire top_valid;
  wire top_ready;
  wire [DOP_W-1:0] top_kind;
  wire [TRK_W-1:0] top_trk;
  wire [REQ_OP_W-1:0] top_opcode;
  wire [LINE_W-1:0] top_line;
  wire [AGENT_W-1:0] top_agent;
  wire [TXN_W-1:0] top_txn;
  wire [SET_W-1:0] bw_set;
  wire [NUM_WAYS-1:0] bw_mask;
  wire [TRK_W-1:0] bw_trk;
  wire bw_held;
  wire bw_own_wait;
  wire [NUM_VIC-1:0] vic_free;
  wire [NUM_VIC-1:0] vic_resv_valid;
  wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  wire [NUM_VIC-1:0] vic_live;
  wire [NUM_VIC*LINE_W-1:0] vic_line;
  wire res_valid;
  wire [TRK_W-1:0] res_trk;
  wire [DOP_W-1:0] res_kind;
  wire res_bounce;
  wire [BNC_W-1:0] res_bounce_why;
  wire [RPL_W-1:0] res_reply;
  wire [LST_W-1:0] res_grant;
  wire res_snoop;
  wire res_mem_rd;
  wire res_mem_wr;
  wire res_way_valid;
  wire [SET_W-1:0] res_set;
  wire [WAY_W-1:0] res_way;
  wire vc_valid;
  wire [NUM_VIC-1:0] vc_sel;
  wire [LINE_W-1:0] vc_line;
  wire [STATE_W-1:0] vc_state;
  wire [SHR_W-1:0] vc_shr;
  wire tjob_valid;
  wire tjob_ready;
  wire [TRK_W-1:0] tjob_trk;
  wire [SNP_OP_W-1:0] tjob_opcode;
  wire [LINE_W-1:0] tjob_line;
  wire [SJOB_MODE_W-1:0] tjob_mode;
  wire [SHR_W-1:0] tjob_list;
  wire tjob_excl_valid;
  wire [AGENT_W-1:0] tjob_excl;
  wire [AGENT_W-1:0] tjob_fwd_id;
  wire [TXN_W-1:0] tjob_fwd_txn;
  wire [NUM_TRK-1:0] snp_done;
  wire [NUM_TRK*SUM_W-1:0] snp_sum;
  wire mreq_valid;
  wire mreq_ready;
  wire mreq_write;
  wire mreq_partial;
  wire [TRK_W-1:0] mreq_trk;
  wire [LINE_W-1:0] mreq_line;
  wire mrd_done_valid;
  wire [TRK_W-1:0] mrd_done_trk;
  wire mrd_done_err;
  wire mwr_done_valid;
  wire [TRK_W-1:0] mwr_done_trk;
  wire mwr_done_err;
  wire cdreq_valid;
  wire cdreq_ready;
  wire [TRK_W-1:0] cdreq_trk;
  wire [AGENT_W-1:0] cdreq_tgt;
  wire [TXN_W-1:0] cdreq_txn;
  wire [LST_W-1:0] cdreq_state;
  wire [STS_W-1:0] cdreq_status;
  wire [NUM_TRK-1:0] dbuf_busy;
  wire djob_valid;
  wire [TRK_W-1:0] djob_trk;
  wire [SNP_OP_W-1:0] djob_opcode;
  wire [LINE_W-1:0] djob_line;
  wire [SJOB_MODE_W-1:0] djob_mode;
  wire [SHR_W-1:0] djob_list;
  wire djob_excl_valid;
  wire [AGENT_W-1:0] djob_excl;
  wire [AGENT_W-1:0] djob_fwd_id;
  wire [TXN_W-1:0] djob_fwd_txn;
  wire mrd_valid;
  wire [TRK_W-1:0] mrd_trk;
  wire [LINE_W-1:0] mrd_line;
  wire ecc_valid;
  wire ecc_fatal;
  wire [SET_W-1:0] ecc_set;
  wire [WAY_W-1:0] ecc_way;
  wire [ECC_W-1:0] ecc_syndrome;
  wire rdat_valid;
  wire rdat_ready;
  wire [TRK_W-1:0] rdat_trk;
  wire rdat_beat;
  wire [DATA_W-1:0] rdat_data;
  wire wrd_valid;
  wire wrd_ready;
  wire [TRK_W-1:0] wrd_trk;
  wire wrd_beat;
  wire wrd_partial;
  wire wdat_valid;
  wire wdat_ready;
  wire [DATA_W-1:0] wdat_data;
  wire [BE_W-1:0] wdat_strb;
  wire eop_valid;
  wire eop_ready;
  wire [LINE_W-1:0] eop_line;
  wire eop_want;
  wire [NUM_TRK-1:0] amo_iss_req;
  wire [NUM_TRK-1:0] amo_iss_err;
  wire [NUM_TRK-1:0] amo_iss_grant;
  wire [NUM_TRK-1:0] amo_res_sent;
  wire [NUM_TRK-1:0] amo_job_req;
  wire [NUM_TRK*AJOB_W-1:0] amo_job_kind;
  wire [NUM_TRK-1:0] amo_job_done;
  wire [NUM_TRK-1:0] amo_drop;
  wire erd_valid;
  wire erd_ready;
  wire [TRK_W-1:0] erd_trk;
  wire erd_beat;
  wire erd_data_valid;
  wire erd_data_ready;
  wire [DATA_W-1:0] erd_data;
  wire ewr_valid;
  wire ewr_ready;
  wire [TRK_W-1:0] ewr_trk;
  wire ewr_beat;
  wire [DATA_W-1:0] ewr_data;
  wire merr_valid;
  wire merr_write;
  wire [2-1:0] merr_resp;
  wire [TRK_W-1:0] merr_trk;
  wire [LINE_W-1:0] merr_line;

  mkh_mesh_port #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_mesh_port (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .s_req_valid(s_req_valid),
      .s_req_flit(s_req_flit),
      .s_req_credit(s_req_credit),
      .m_snp_valid(m_snp_valid),
      .m_snp_flit(m_snp_flit),
      .m_snp_credit(m_snp_credit),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_flit(s_rsp_flit),
      .s_rsp_credit(s_rsp_credit),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_flit(m_rsp_flit),
      .m_rsp_credit(m_rsp_credit),
      .s_dat_valid(s_dat_valid),
      .s_dat_flit(s_dat_flit),
      .s_dat_credit(s_dat_credit),
      .m_dat_valid(m_dat_valid),
      .m_dat_flit(m_dat_flit),
      .m_dat_credit(m_dat_credit),
      .m_areq_valid(areq_valid),
      .m_areq_ready(areq_ready),
      .m_areq_opcode(areq_opcode),
      .m_areq_src(areq_src),
      .m_areq_txn(areq_txn),
      .m_areq_addr(areq_addr),
      .m_areq_qos(areq_qos),
      .m_areq_granted(areq_granted),
      .m_areq_amo_op(areq_amo_op),
      .m_areq_amo_size(areq_amo_size),
      .m_areq_stash_tgt(areq_stash_tgt),
      .m_rspi_valid(rspi_valid),
      .m_rspi_opcode(rspi_opcode),
      .m_rspi_src(rspi_src),
      .m_rspi_htxn(rspi_htxn),
      .m_rspi_state(rspi_state),
      .m_rspi_fwd(rspi_fwd),
      .m_rspi_evicting(rspi_evicting),
      .m_rspi_txn(rspi_txn),
      .m_dati_valid(dati_valid),
      .m_dati_opcode(dati_opcode),
      .m_dati_src(dati_src),
      .m_dati_htxn(dati_htxn),
      .m_dati_beat(dati_beat),
      .m_dati_state(dati_state),
      .m_dati_fwd(dati_fwd),
      .m_dati_evicting(dati_evicting),
      .m_dati_be(dati_be),
      .m_dati_data(dati_data),
      .s_snpo_valid(snpo_valid),
      .s_snpo_ready(snpo_ready),
      .s_snpo_opcode(snpo_opcode),
      .s_snpo_tgt(snpo_tgt),
      .s_snpo_htxn(snpo_htxn),
      .s_snpo_line(snpo_line),
      .s_snpo_fwd_id(snpo_fwd_id),
      .s_snpo_fwd_txn(snpo_fwd_txn),
      .s_arsp_valid(arsp_valid),
      .s_arsp_ready(arsp_ready),
      .s_arsp_opcode(arsp_opcode),
      .s_arsp_tgt(arsp_tgt),
      .s_arsp_txn(arsp_txn),
      .s_arsp_status(arsp_status),
      .s_arsp_qos(arsp_qos),
      .s_trsp_valid(trsp_valid),
      .s_trsp_ready(trsp_ready),
      .s_trsp_opcode(trsp_opcode),
      .s_trsp_tgt(trsp_tgt),
      .s_trsp_txn(trsp_txn),
      .s_trsp_htxn(trsp_htxn),
      .s_trsp_state(trsp_state),
      .s_trsp_status(trsp_status),
      .s_ecomp_valid(ecomp_valid),
      .s_ecomp_tgt(ecomp_tgt),
      .s_ecomp_txn(ecomp_txn),
      .ecomp_release(ecomp_release),
      .s_cdat_valid(cdat_valid),
      .s_cdat_ready(cdat_ready),
      .s_cdat_tgt(cdat_tgt),
      .s_cdat_txn(cdat_txn),
      .s_cdat_htxn(cdat_htxn),
      .s_cdat_beat(cdat_beat),
      .s_cdat_state(cdat_state),
      .s_cdat_status(cdat_status),
      .s_cdat_be(cdat_be),
      .s_cdat_data(cdat_data)
  );

  mkh_admit #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_admit (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .init_done(init_done),
      .cfg_low_weight(cfg_low_weight),
      .cfg_high_reserve(cfg_high_reserve),
      .cfg_stash_en(cfg_stash_en),
      .hold(admit_hold),
      .s_areq_valid(areq_valid),
      .s_areq_ready(areq_ready),
      .s_areq_opcode(areq_opcode),
      .s_areq_src(areq_src),
      .s_areq_txn(areq_txn),
      .s_areq_addr(areq_addr),
      .s_areq_qos(areq_qos),
      .s_areq_granted(areq_granted),
      .s_areq_amo_op(areq_amo_op),
      .s_areq_amo_size(areq_amo_size),
      .s_areq_stash_tgt(areq_stash_tgt),
      .probe_line(probe_line),
      .probe_hit(probe_hit),
      .probe_tail(probe_tail),
      .probe_tail_amo(probe_tail_amo),
      .amo_probe_hit(amo_probe_hit),
      .trk_free(trk_free),
      .alloc_valid(alloc_valid),
      .alloc_trk(alloc_trk),
      .alloc_opcode(alloc_opcode),
      .alloc_src(alloc_src),
      .alloc_txn(alloc_txn),
      .alloc_addr(alloc_addr),
      .alloc_qos(alloc_qos),
      .alloc_res(alloc_res),
      .alloc_amo_op(alloc_amo_op),
      .alloc_amo_size(alloc_amo_size),
      .alloc_stash_tgt(alloc_stash_tgt),
      .alloc_pred_valid(alloc_pred_valid),
      .alloc_pred(alloc_pred),
      .m_aop_valid(aop_valid),
      .m_aop_ready(aop_ready),
      .m_aop_kind(aop_kind),
      .m_aop_trk(aop_trk),
      .m_aop_opcode(aop_opcode),
      .m_aop_line(aop_line),
      .m_aop_agent(aop_agent),
      .m_aop_txn(aop_txn),
      .ecomp_release(ecomp_release),
      .m_arsp_valid(arsp_valid),
      .m_arsp_ready(arsp_ready),
      .m_arsp_opcode(arsp_opcode),
      .m_arsp_tgt(arsp_tgt),
      .m_arsp_txn(arsp_txn),
      .m_arsp_status(arsp_status),
      .m_arsp_qos(arsp_qos),
      .aerr_valid(aerr_valid),
      .aerr_code(aerr_code),
      .aerr_src(aerr_src),
      .aerr_txn(aerr_txn),
      .aerr_addr(aerr_addr)
  );

  mkh_trk #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_trk (
      .clk(clk),
      .rst(rst),
      .probe_line(probe_line),
      .probe_hit(probe_hit),
      .probe_tail(probe_tail),
      .probe_tail_amo(probe_tail_amo),
      .trk_free(trk_free),
      .trk_line(trk_line),
      .alloc_valid(alloc_valid),
      .alloc_res(alloc_res),
      .alloc_trk(alloc_trk),
      .alloc_opcode(alloc_opcode),
      .alloc_src(alloc_src),
      .alloc_txn(alloc_txn),
      .alloc_addr(alloc_addr),
      .alloc_qos(alloc_qos),
      .alloc_amo_op(alloc_amo_op),
      .alloc_amo_size(alloc_amo_size),
      .alloc_pred_valid(alloc_pred_valid),
      .alloc_pred(alloc_pred),
      .alloc_stash_tgt(alloc_stash_tgt),
      .m_top_valid(top_valid),
      .m_top_ready(top_ready),
      .m_top_kind(top_kind),
      .m_top_trk(top_trk),
      .m_top_opcode(top_opcode),
      .m_top_line(top_line),
      .m_top_agent(top_agent),
      .m_top_txn(top_txn),
      .bw_set(bw_set),
      .bw_mask(bw_mask),
      .bw_trk(bw_trk),
      .bw_held(bw_held),
      .bw_own_wait(bw_own_wait),
      .eop_want(eop_want),
      .vic_free(vic_free),
      .vic_resv_valid(vic_resv_valid),
      .vic_resv_trk(vic_resv_trk),
      .vic_live(vic_live),
      .vic_line(vic_line),
      .res_valid(res_valid),
      .res_trk(res_trk),
      .res_kind(res_kind),
      .res_bounce(res_bounce),
      .res_bounce_why(res_bounce_why),
      .res_reply(res_reply),
      .res_grant(res_grant),
      .res_snoop(res_snoop),
      .res_mem_rd(res_mem_rd),
      .res_mem_wr(res_mem_wr),
      .res_way_valid(res_way_valid),
      .res_set(res_set),
      .res_way(res_way),
      .vc_valid(vc_valid),
      .vc_sel(vc_sel),
      .vc_line(vc_line),
      .vc_state(vc_state),
      .vc_shr(vc_shr),
      .s_rspi_valid(rspi_valid),
      .s_rspi_opcode(rspi_opcode),
      .s_rspi_src(rspi_src),
      .s_rspi_htxn(rspi_htxn),
      .s_rspi_state(rspi_state),
      .s_rspi_txn(rspi_txn),
      .s_dati_valid(dati_valid),
      .s_dati_src(dati_src),
      .s_dati_opcode(dati_opcode),
      .s_dati_htxn(dati_htxn),
      .s_dati_beat(dati_beat),
      .s_dati_be(dati_be),
      .m_tjob_valid(tjob_valid),
      .m_tjob_ready(tjob_ready),
      .m_tjob_trk(tjob_trk),
      .m_tjob_opcode(tjob_opcode),
      .m_tjob_line(tjob_line),
      .m_tjob_mode(tjob_mode),
      .m_tjob_list(tjob_list),
      .m_tjob_excl_valid(tjob_excl_valid),
      .m_tjob_excl(tjob_excl),
      .m_tjob_fwd_id(tjob_fwd_id),
      .m_tjob_fwd_txn(tjob_fwd_txn),
      .snp_done(snp_done),
      .snp_sum(snp_sum),
      .m_mreq_valid(mreq_valid),
      .m_mreq_ready(mreq_ready),
      .m_mreq_write(mreq_write),
      .m_mreq_partial(mreq_partial),
      .m_mreq_trk(mreq_trk),
      .m_mreq_line(mreq_line),
      .mrd_done_valid(mrd_done_valid),
      .mrd_done_trk(mrd_done_trk),
      .mrd_done_err(mrd_done_err),
      .mwr_done_valid(mwr_done_valid),
      .mwr_done_trk(mwr_done_trk),
      .mwr_done_err(mwr_done_err),
      .m_trsp_valid(trsp_valid),
      .m_trsp_ready(trsp_ready),
      .m_trsp_opcode(trsp_opcode),
      .m_trsp_tgt(trsp_tgt),
      .m_trsp_txn(trsp_txn),
      .m_trsp_htxn(trsp_htxn),
      .m_trsp_state(trsp_state),
      .m_trsp_status(trsp_status),
      .m_cdreq_valid(cdreq_valid),
      .m_cdreq_ready(cdreq_ready),
      .m_cdreq_trk(cdreq_trk),
      .m_cdreq_tgt(cdreq_tgt),
      .m_cdreq_txn(cdreq_txn),
      .m_cdreq_state(cdreq_state),
      .m_cdreq_status(cdreq_status),
      .dbuf_busy(dbuf_busy),
      .amo_iss_req(amo_iss_req),
      .amo_iss_err(amo_iss_err),
      .amo_iss_grant(amo_iss_grant),
      .amo_res_sent(amo_res_sent),
      .amo_job_req(amo_job_req),
      .amo_job_kind(amo_job_kind),
      .amo_job_done(amo_job_done),
      .amo_drop(amo_drop)
  );

  mkh_dir #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_dir (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .s_top_valid(top_valid),
      .s_top_ready(top_ready),
      .s_top_kind(top_kind),
      .s_top_trk(top_trk),
      .s_top_opcode(top_opcode),
      .s_top_line(top_line),
      .s_top_agent(top_agent),
      .s_top_txn(top_txn),
      .s_aop_valid(aop_valid),
      .s_aop_ready(aop_ready),
      .s_aop_kind(aop_kind),
      .s_aop_trk(aop_trk),
      .s_aop_opcode(aop_opcode),
      .s_aop_line(aop_line),
      .s_aop_agent(aop_agent),
      .s_aop_txn(aop_txn),
      .s_eop_valid(eop_valid),
      .s_eop_ready(eop_ready),
      .s_eop_line(eop_line),
      .s_rop_valid(rop_valid),
      .s_rop_ready(rop_ready),
      .s_rop_kind(rop_kind),
      .s_rop_line(rop_line),
      .bw_set(bw_set),
      .bw_mask(bw_mask),
      .bw_trk(bw_trk),
      .bw_held(bw_held),
      .bw_own_wait(bw_own_wait),
      .cfg_overflow_mode(cfg_overflow_mode),
      .vic_free(vic_free),
      .vic_resv_valid(vic_resv_valid),
      .vic_resv_trk(vic_resv_trk),
      .vic_live(vic_live),
      .vic_line(vic_line),
      .m_djob_valid(djob_valid),
      .m_djob_trk(djob_trk),
      .m_djob_opcode(djob_opcode),
      .m_djob_line(djob_line),
      .m_djob_mode(djob_mode),
      .m_djob_list(djob_list),
      .m_djob_excl_valid(djob_excl_valid),
      .m_djob_excl(djob_excl),
      .m_djob_fwd_id(djob_fwd_id),
      .m_djob_fwd_txn(djob_fwd_txn),
      .m_mrd_valid(mrd_valid),
      .m_mrd_trk(mrd_trk),
      .m_mrd_line(mrd_line),
      .res_valid(res_valid),
      .res_trk(res_trk),
      .res_kind(res_kind),
      .res_bounce(res_bounce),
      .res_bounce_why(res_bounce_why),
      .res_reply(res_reply),
      .res_grant(res_grant),
      .res_snoop(res_snoop),
      .res_mem_rd(res_mem_rd),
      .res_mem_wr(res_mem_wr),
      .res_way_valid(res_way_valid),
      .res_set(res_set),
      .res_way(res_way),
      .vc_valid(vc_valid),
      .vc_sel(vc_sel),
      .vc_line(vc_line),
      .vc_state(vc_state),
      .vc_shr(vc_shr),
      .m_ecomp_valid(ecomp_valid),
      .m_ecomp_tgt(ecomp_tgt),
      .m_ecomp_txn(ecomp_txn),
      .ecc_valid(ecc_valid),
      .ecc_fatal(ecc_fatal),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_syndrome(ecc_syndrome),
      .inj_valid(inj_valid),
      .inj_mask(inj_mask),
      .inj_taken(inj_taken),
      .rres_valid(rres_valid),
      .rres_set(rres_set),
      .rres_again(rres_again)
  );

  mkh_snoop_eng #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_snoop_eng (
      .clk(clk),
      .rst(rst),
      .s_djob_valid(djob_valid),
      .s_djob_trk(djob_trk),
      .s_djob_opcode(djob_opcode),
      .s_djob_line(djob_line),
      .s_djob_mode(djob_mode),
      .s_djob_list(djob_list),
      .s_djob_excl_valid(djob_excl_valid),
      .s_djob_excl(djob_excl),
      .s_djob_fwd_id(djob_fwd_id),
      .s_djob_fwd_txn(djob_fwd_txn),
      .s_tjob_valid(tjob_valid),
      .s_tjob_ready(tjob_ready),
      .s_tjob_trk(tjob_trk),
      .s_tjob_opcode(tjob_opcode),
      .s_tjob_line(tjob_line),
      .s_tjob_mode(tjob_mode),
      .s_tjob_list(tjob_list),
      .s_tjob_excl_valid(tjob_excl_valid),
      .s_tjob_excl(tjob_excl),
      .s_tjob_fwd_id(tjob_fwd_id),
      .s_tjob_fwd_txn(tjob_fwd_txn),
      .m_snpo_valid(snpo_valid),
      .m_snpo_ready(snpo_ready),
      .m_snpo_opcode(snpo_opcode),
      .m_snpo_tgt(snpo_tgt),
      .m_snpo_htxn(snpo_htxn),
      .m_snpo_line(snpo_line),
      .m_snpo_fwd_id(snpo_fwd_id),
      .m_snpo_fwd_txn(snpo_fwd_txn),
      .s_rspi_valid(rspi_valid),
      .s_rspi_opcode(rspi_opcode),
      .s_rspi_src(rspi_src),
      .s_rspi_htxn(rspi_htxn),
      .s_rspi_state(rspi_state),
      .s_rspi_fwd(rspi_fwd),
      .s_rspi_evicting(rspi_evicting),
      .s_dati_valid(dati_valid),
      .s_dati_opcode(dati_opcode),
      .s_dati_htxn(dati_htxn),
      .s_dati_beat(dati_beat),
      .s_dati_state(dati_state),
      .s_dati_fwd(dati_fwd),
      .s_dati_evicting(dati_evicting),
      .snp_done(snp_done),
      .snp_sum(snp_sum)
  );

  mkh_dbuf #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_dbuf (
      .clk(clk),
      .rst(rst),
      .alloc_valid(alloc_valid),
      .alloc_trk(alloc_trk),
      .alloc_amo(alloc_opcode == REQ_ATOMIC_ALU || alloc_opcode == REQ_ATOMIC_CAS),
      .s_dati_valid(dati_valid),
      .s_dati_opcode(dati_opcode),
      .s_dati_htxn(dati_htxn),
      .s_dati_beat(dati_beat),
      .s_dati_be(dati_be),
      .s_dati_data(dati_data),
      .s_cdreq_valid(cdreq_valid),
      .s_cdreq_ready(cdreq_ready),
      .s_cdreq_trk(cdreq_trk),
      .s_cdreq_tgt(cdreq_tgt),
      .s_cdreq_txn(cdreq_txn),
      .s_cdreq_state(cdreq_state),
      .s_cdreq_status(cdreq_status),
      .dbuf_busy(dbuf_busy),
      .m_cdat_valid(dcd_valid),
      .m_cdat_ready(dcd_ready),
      .m_cdat_tgt(dcd_tgt),
      .m_cdat_txn(dcd_txn),
      .m_cdat_htxn(dcd_htxn),
      .m_cdat_beat(dcd_beat),
      .m_cdat_state(dcd_state),
      .m_cdat_status(dcd_status),
      .m_cdat_be(dcd_be),
      .m_cdat_data(dcd_data),
      .s_rdat_valid(rdat_valid),
      .s_rdat_ready(rdat_ready),
      .s_rdat_trk(rdat_trk),
      .s_rdat_beat(rdat_beat),
      .s_rdat_data(rdat_data),
      .s_wrd_valid(wrd_valid),
      .s_wrd_ready(wrd_ready),
      .s_wrd_trk(wrd_trk),
      .s_wrd_beat(wrd_beat),
      .s_wrd_partial(wrd_partial),
      .m_wdat_valid(wdat_valid),
      .m_wdat_ready(wdat_ready),
      .m_wdat_data(wdat_data),
      .m_wdat_strb(wdat_strb),
      .s_erd_valid(erd_valid),
      .s_erd_ready(erd_ready),
      .s_erd_trk(erd_trk),
      .s_erd_beat(erd_beat),
      .m_erd_valid(erd_data_valid),
      .m_erd_ready(erd_data_ready),
      .m_erd_data(erd_data),
      .s_ewr_valid(ewr_valid),
      .s_ewr_ready(ewr_ready),
      .s_ewr_trk(ewr_trk),
      .s_ewr_beat(ewr_beat),
      .s_ewr_data(ewr_data)
  );

  mkh_amo #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_amo (
      .clk(clk),
      .rst(rst),
      .probe_line(probe_line),
      .probe_hit(amo_probe_hit),
      .alloc_valid(alloc_valid),
      .alloc_trk(alloc_trk),
      .alloc_res(alloc_res),
      .alloc_opcode(alloc_opcode),
      .alloc_src(alloc_src),
      .alloc_txn(alloc_txn),
      .alloc_offset(alloc_addr[OFFSET_W-1:0]),
      .alloc_amo_op(alloc_amo_op),
      .alloc_amo_size(alloc_amo_size),
      .s_dati_valid(dati_valid),
      .s_dati_opcode(dati_opcode),
      .s_dati_htxn(dati_htxn),
      .s_dati_data(dati_data),
      .iss_req(amo_iss_req),
      .iss_err(amo_iss_err),
      .iss_grant(amo_iss_grant),
      .res_sent(amo_res_sent),
      .job_req(amo_job_req),
      .job_kind(amo_job_kind),
      .job_done(amo_job_done),
      .trk_line(trk_line),
      .trk_drop(amo_drop),
      .vc_valid(vc_valid),
      .vc_state(vc_state),
      .vc_line(vc_line),
      .m_eop_valid(eop_valid),
      .m_eop_ready(eop_ready),
      .m_eop_line(eop_line),
      .eop_want(eop_want),
      .res_valid(res_valid),
      .res_kind(res_kind),
      .res_bounce(res_bounce),
      .res_bounce_why(res_bounce_why),
      .m_erd_valid(erd_valid),
      .m_erd_ready(erd_ready),
      .m_erd_trk(erd_trk),
      .m_erd_beat(erd_beat),
      .s_erd_valid(erd_data_valid),
      .s_erd_ready(erd_data_ready),
      .s_erd_data(erd_data),
      .m_ewr_valid(ewr_valid),
      .m_ewr_ready(ewr_ready),
      .m_ewr_trk(ewr_trk),
      .m_ewr_beat(ewr_beat),
      .m_ewr_data(ewr_data),
      .s_dcd_valid(dcd_valid),
      .s_dcd_ready(dcd_ready),
      .s_dcd_tgt(dcd_tgt),
      .s_dcd_txn(dcd_txn),
      .s_dcd_htxn(dcd_htxn),
      .s_dcd_beat(dcd_beat),
      .s_dcd_state(dcd_state),
      .s_dcd_status(dcd_status),
      .s_dcd_be(dcd_be),
      .s_dcd_data(dcd_data),
      .m_cdat_valid(cdat_valid),
      .m_cdat_ready(cdat_ready),
      .m_cdat_tgt(cdat_tgt),
      .m_cdat_txn(cdat_txn),
      .m_cdat_htxn(cdat_htxn),
      .m_cdat_beat(cdat_beat),
      .m_cdat_state(cdat_state),
      .m_cdat_status(cdat_status),
      .m_cdat_be(cdat_be),
      .m_cdat_data(cdat_data),
      .flush_req(amo_flush_req),
      .flush_done(amo_flush_done)
  );

  mkh_mem_port #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_mem_port (
      .clk(clk),
      .rst(rst),
      .s_mrd_valid(mrd_valid),
      .s_mrd_trk(mrd_trk),
      .s_mrd_line(mrd_line),
      .s_mreq_valid(mreq_valid),
      .s_mreq_ready(mreq_ready),
      .s_mreq_write(mreq_write),
      .s_mreq_partial(mreq_partial),
      .s_mreq_trk(mreq_trk),
      .s_mreq_line(mreq_line),
      .mrd_done_valid(mrd_done_valid),
      .mrd_done_trk(mrd_done_trk),
      .mrd_done_err(mrd_done_err),
      .mwr_done_valid(mwr_done_valid),
      .mwr_done_trk(mwr_done_trk),
      .mwr_done_err(mwr_done_err),
      .m_rdat_valid(rdat_valid),
      .m_rdat_ready(rdat_ready),
      .m_rdat_trk(rdat_trk),
      .m_rdat_beat(rdat_beat),
      .m_rdat_data(rdat_data),
      .m_wrd_valid(wrd_valid),
      .m_wrd_ready(wrd_ready),
      .m_wrd_trk(wrd_trk),
      .m_wrd_beat(wrd_beat),
      .m_wrd_partial(wrd_partial),
      .s_wdat_valid(wdat_valid),
      .s_wdat_ready(wdat_ready),
      .s_wdat_data(wdat_data),
      .s_wdat_strb(wdat_strb),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .merr_valid(merr_valid),
      .merr_write(merr_write),
      .merr_resp(merr_resp),
      .merr_trk(merr_trk),
      .merr_line(merr_line)
  );

  mkh_ras #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_ras (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .init_done(init_done),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .cfg_low_weight(cfg_low_weight),
      .cfg_high_reserve(cfg_high_reserve),
      .cfg_stash_en(cfg_stash_en),
      .cfg_overflow_mode(cfg_overflow_mode),
      .admit_hold(admit_hold),
      .trk_free(trk_free),
      .vic_free(vic_free),
      .aerr_valid(aerr_valid),
      .aerr_code(aerr_code),
      .aerr_src(aerr_src),
      .aerr_txn(aerr_txn),
      .aerr_addr(aerr_addr),
      .merr_valid(merr_valid),
      .merr_write(merr_write),
      .merr_resp(merr_resp),
      .merr_trk(merr_trk),
      .merr_line(merr_line),
      .ecc_valid(ecc_valid),
      .ecc_fatal(ecc_fatal),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_syndrome(ecc_syndrome),
      .inj_valid(inj_valid),
      .inj_mask(inj_mask),
      .inj_taken(inj_taken),
      .m_rop_valid(rop_valid),
      .m_rop_ready(rop_ready),
      .m_rop_kind(rop_kind),
      .m_rop_line(rop_line),
      .rres_valid(rres_valid),
      .rres_set(rres_set),
      .rres_again(rres_again),
      .amo_flush_req(amo_flush_req),
      .amo_flush_done(amo_flush_done)
  );

endmodule
