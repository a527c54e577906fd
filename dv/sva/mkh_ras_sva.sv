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
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    irq_status_reg,
    irq_enable_reg,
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
  input wire [APB_DATA_W-1:0] s_apb_prdata;
  input wire s_apb_pready;
  input wire s_apb_pslverr;
  input wire irq;
  input wire [NUM_IRQ-1:0] irq_status_reg;
  input wire [NUM_IRQ-1:0] irq_enable_reg;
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

  wire access = s_apb_psel && s_apb_penable;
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
    .clk           (clk),
    .rst           (rst),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .admit_hold    (admit_hold),
    .trk_free      (trk_free),
    .vic_free      (vic_free),
    .inj_valid     (inj_valid),
    .inj_taken     (inj_taken),
    .wr_err_inject (wr_err_inject),
    .m_rop_valid   (m_rop_valid),
    .m_rop_ready   (m_rop_ready),
    .m_rop_kind    (m_rop_kind),
    .rres_valid    (rres_valid),
    .amo_flush_req (amo_flush_req),
    .flush_busy    (flush_busy),
    .flush_finish  (flush_finish),
    .flush_start   (flush_start),
    .scrub_next_set(scrub_next_set)
);
