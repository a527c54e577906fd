module mkh_ras_sva #(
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
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    irq_status_reg,
    irq_enable_reg,
    cfg_stash_en,
    cfg_overflow_mode,
    word,
    wr_feature_ctrl,
    aerr_valid,
    aerr_code,
    req_log_code_reg,
    admit_hold,
    trk_free,
    vic_free,
    inj_valid,
    inj_taken,
    wr_err_inject,
    m_rop_valid,
    m_rop_ready,
    m_rop_kind,
    rres_valid,
    amo_flush_req,
    flush_busy,
    flush_finish,
    flush_start,
    scrub_next_set
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [APB_DATA_W-1:0] s_apb_prdata;
  input wire s_apb_pready;
  input wire s_apb_pslverr;
  input wire irq;
  input wire [NUM_IRQ-1:0] irq_status_reg;
  input wire [NUM_IRQ-1:0] irq_enable_reg;
  input wire cfg_stash_en;
  input wire cfg_overflow_mode;
  input wire [APB_ADDR_W-3:0] word;
  input wire wr_feature_ctrl;
  input wire aerr_valid;
  input wire [AERR_W-1:0] aerr_code;
  input wire [AERR_W-1:0] req_log_code_reg;
  input wire admit_hold;
  input wire [NUM_TRK-1:0] trk_free;
  input wire [NUM_VIC-1:0] vic_free;
  input wire inj_valid;
  input wire inj_taken;
  input wire wr_err_inject;
  input wire m_rop_valid;
  input wire m_rop_ready;
  input wire [DOP_W-1:0] m_rop_kind;
  input wire rres_valid;
  input wire amo_flush_req;
  input wire flush_busy;
  input wire flush_finish;
  input wire flush_start;
  input wire [SET_W-1:0] scrub_next_set;

  localparam [APB_ADDR_W-3:0] FEATURE_CTRL_WORD = 5;

  wire access = s_apb_psel && s_apb_penable;
  wire first_cycle = access && !s_apb_pready;
  wire requests_drained = &trk_free[NUM_REQ_TRK-1:0];

  // RESET
  a_reset_outputs :
  assert property (@(posedge clk) rst |-> !s_apb_pready && !s_apb_pslverr && !irq);

  // APB HANDSHAKE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (rst) s_apb_pready |-> access);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (rst) access && !s_apb_pready |=> s_apb_pready);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (rst) s_apb_pready |=> !s_apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> s_apb_pready);

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (rst) s_apb_pready && (s_apb_pwrite || s_apb_pslverr) |->
      s_apb_prdata == {APB_DATA_W{1'b0}});

  // APB master rules the slave relies on
  a_master_holds_select :
  assert property (@(posedge clk) disable iff (rst) access && !s_apb_pready |=> access);

  // FEATURE CONTROL
  a_stash_en_reset :
  assert property (@(posedge clk) rst |=> cfg_stash_en == STASH_EN_RESET);

  a_stash_en_written :
  assert property (@(posedge clk) disable iff (rst) wr_feature_ctrl |=> cfg_stash_en == $past(
      s_apb_pwdata[0]
  ));

  a_stash_en_kept :
  assert property (@(posedge clk) disable iff (rst) !wr_feature_ctrl |=> $stable(cfg_stash_en));

  a_overflow_mode_reset :
  assert property (@(posedge clk) rst |=> cfg_overflow_mode == OVERFLOW_MODE_RESET);

  a_overflow_mode_written :
  assert property (@(posedge clk) disable iff (rst) wr_feature_ctrl |=> cfg_overflow_mode == $past(
      s_apb_pwdata[1]
  ));

  a_overflow_mode_kept :
  assert property (@(posedge clk) disable iff (rst) !wr_feature_ctrl |=> $stable(cfg_overflow_mode));

  a_feature_ctrl_write :
  assert property (@(posedge clk) disable iff (rst)
      wr_feature_ctrl |-> first_cycle && s_apb_pwrite && word == FEATURE_CTRL_WORD);

  a_feature_ctrl_read :
  assert property (@(posedge clk) disable iff (rst)
      first_cycle && !s_apb_pwrite && word == FEATURE_CTRL_WORD |=> !s_apb_pslverr &&
      s_apb_prdata == {{(APB_DATA_W - 2) {1'b0}}, $past(
      cfg_overflow_mode
  ), $past(
      cfg_stash_en
  )});

  // REQUEST ERROR LOG
  a_req_log_code :
  assert property (@(posedge clk) disable iff (rst) aerr_valid |=> req_log_code_reg == $past(
      aerr_code
  ));

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status_reg & irq_enable_reg));

  // INJECTION
  a_injection_once :
  assert property (@(posedge clk) disable iff (rst) inj_taken && !wr_err_inject |=> !inj_valid);

  a_injection_armed :
  assert property (@(posedge clk) disable iff (rst) inj_taken |-> inj_valid);

  // SEQUENCERS
  a_op_kind :
  assert property (@(posedge clk) disable iff (rst) m_rop_valid |->
      m_rop_kind == DOP_SCRUB || m_rop_kind == DOP_FLUSH);

  a_scrub_outside_flush :
  assert property (@(posedge clk) disable iff (rst) m_rop_valid && m_rop_kind == DOP_SCRUB |->
      !flush_busy);

  a_flush_ops_drained :
  assert property (@(posedge clk) disable iff (rst) m_rop_valid && m_rop_kind == DOP_FLUSH |->
      flush_busy && admit_hold && requests_drained);

  a_flush_results_in_flush :
  assert property (@(posedge clk) disable iff (rst) rres_valid |-> flush_busy);

  a_hold_while_busy :
  assert property (@(posedge clk) disable iff (rst) flush_busy |-> admit_hold);

  a_engine_under_hold :
  assert property (@(posedge clk) disable iff (rst) amo_flush_req |-> admit_hold);

  a_finish_drained :
  assert property (@(posedge clk) disable iff (rst) flush_finish |-> flush_busy && $past(
      requests_drained
  ) && $past(
      &vic_free
  ) ##1 !flush_busy);

  a_start_idle :
  assert property (@(posedge clk) disable iff (rst) flush_start |-> !flush_busy ##1 flush_busy);

  a_scrub_step :
  assert property (@(posedge clk) disable iff (rst) m_rop_valid && m_rop_ready &&
      m_rop_kind == DOP_SCRUB |=> scrub_next_set == $past(
      scrub_next_set
  ) + 1'b1);

  a_scrub_still :
  assert property (@(posedge clk) disable iff (rst) !(m_rop_valid && m_rop_ready &&
      m_rop_kind == DOP_SCRUB) |=> scrub_next_set == $past(
      scrub_next_set
  ));

  // COVER
  c_flush_done :
  cover property (@(posedge clk) disable iff (rst) flush_finish);

  c_scrub_wrap :
  cover property (@(posedge clk) disable iff (rst) m_rop_valid && m_rop_ready &&
      m_rop_kind == DOP_SCRUB && scrub_next_set == {SET_W{1'b1}});

  c_error_response :
  cover property (@(posedge clk) disable iff (rst) s_apb_pslverr);

  c_stash_code_logged :
  cover property (@(posedge clk) disable iff (rst) aerr_valid && aerr_code == AERR_STASH);

  c_stash_disabled :
  cover property (@(posedge clk) disable iff (rst) wr_feature_ctrl && !s_apb_pwdata[0]);

endmodule

bind mkh_ras mkh_ras_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_ras_sva (
    .clk             (clk),
    .rst             (rst),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_pwdata    (s_apb_pwdata),
    .s_apb_prdata    (s_apb_prdata),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .irq             (irq),
    .irq_status_reg  (irq_status_reg),
    .irq_enable_reg  (irq_enable_reg),
    .cfg_stash_en    (cfg_stash_en),
    .cfg_overflow_mode(cfg_overflow_mode),
    .word            (word),
    .wr_feature_ctrl (wr_feature_ctrl),
    .aerr_valid      (aerr_valid),
    .aerr_code       (aerr_code),
    .req_log_code_reg(req_log_code_reg),
    .admit_hold      (admit_hold),
    .trk_free        (trk_free),
    .vic_free        (vic_free),
    .inj_valid       (inj_valid),
    .inj_taken       (inj_taken),
    .wr_err_inject   (wr_err_inject),
    .m_rop_valid     (m_rop_valid),
    .m_rop_ready     (m_rop_ready),
    .m_rop_kind      (m_rop_kind),
    .rres_valid      (rres_valid),
    .amo_flush_req   (amo_flush_req),
    .flush_busy      (flush_busy),
    .flush_finish    (flush_finish),
    .flush_start     (flush_start),
    .scrub_next_set  (scrub_next_set)
);
