// RAS and configuration: APB registers, error logs, interrupt, injection and maintenance.
// verilator lint_off UNUSEDPARAM
module mkh_ras #(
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
    init_done,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    cfg_low_weight,
    cfg_high_reserve,
    cfg_stash_en,
    cfg_overflow_mode,
    admit_hold,
    trk_free,
    vic_free,
    aerr_valid,
    aerr_code,
    aerr_src,
    aerr_txn,
    aerr_addr,
    merr_valid,
    merr_write,
    merr_resp,
    merr_trk,
    merr_line,
    ecc_valid,
    ecc_fatal,
    ecc_set,
    ecc_way,
    ecc_syndrome,
    inj_valid,
    inj_mask,
    inj_taken,
    m_rop_valid,
    m_rop_ready,
    m_rop_kind,
    m_rop_line,
    rres_valid,
    rres_set,
    rres_again,
    amo_flush_req,
    amo_flush_done
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;
  input wire [SLICE_W-1:0] slice_id;
  input wire init_done;

  // APB slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  // Bits [1:0] of the address select no register.
  // verilator lint_off UNUSEDSIGNAL
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  // verilator lint_on UNUSEDSIGNAL
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  output wire irq;

  // admission
  output wire [QOS_WEIGHT_W-1:0] cfg_low_weight;
  output wire [TRK_W-1:0] cfg_high_reserve;
  output wire cfg_stash_en;
  output wire cfg_overflow_mode;  // directory
  output wire admit_hold;
  input wire [NUM_TRK-1:0] trk_free;
  input wire [NUM_VIC-1:0] vic_free;

  // request errors
  input wire aerr_valid;
  input wire [AERR_W-1:0] aerr_code;
  input wire [AGENT_W-1:0] aerr_src;
  input wire [TXN_W-1:0] aerr_txn;
  input wire [ADDR_W-1:0] aerr_addr;

  // memory errors
  input wire merr_valid;
  input wire merr_write;
  input wire [2-1:0] merr_resp;
  input wire [TRK_W-1:0] merr_trk;
  input wire [LINE_W-1:0] merr_line;

  // directory ECC events
  input wire ecc_valid;
  input wire ecc_fatal;
  input wire [SET_W-1:0] ecc_set;
  input wire [WAY_W-1:0] ecc_way;
  input wire [ECC_W-1:0] ecc_syndrome;

  // error injection into the next entry write
  output wire inj_valid;
  output wire [CODE_W-1:0] inj_mask;
  input wire inj_taken;

  // maintenance ops
  output wire m_rop_valid;
  input wire m_rop_ready;
  output wire [DOP_W-1:0] m_rop_kind;
  output wire [LINE_W-1:0] m_rop_line;
  input wire rres_valid;
  input wire [SET_W-1:0] rres_set;
  input wire rres_again;

  // far-atomic engine flush hook
  output wire amo_flush_req;
  input wire amo_flush_done;


  // REGISTER MAP, word offsets
  localparam WORD_W = APB_ADDR_W - 2;
  localparam [WORD_W-1:0] R_ID = 10'h000;
  localparam [WORD_W-1:0] R_PARAM0 = 10'h001;
  localparam [WORD_W-1:0] R_PARAM1 = 10'h002;
  localparam [WORD_W-1:0] R_STATUS = 10'h003;
  localparam [WORD_W-1:0] R_QOS = 10'h004;
  localparam [WORD_W-1:0] R_FEATURE_CTRL = 10'h005;
  localparam [WORD_W-1:0] R_SCRUB_CTRL = 10'h008;
  localparam [WORD_W-1:0] R_SCRUB_STATUS = 10'h009;
  localparam [WORD_W-1:0] R_FLUSH_CTRL = 10'h00C;
  localparam [WORD_W-1:0] R_FLUSH_STATUS = 10'h00D;
  localparam [WORD_W-1:0] R_ECC_COUNT = 10'h010;
  localparam [WORD_W-1:0] R_ECC_CE_LOG = 10'h011;
  localparam [WORD_W-1:0] R_ECC_UE_LOG = 10'h012;
  localparam [WORD_W-1:0] R_ECC_FIRST_LOG = 10'h013;
  localparam [WORD_W-1:0] R_AXI_ERR_LOG = 10'h014;
  localparam [WORD_W-1:0] R_AXI_ERR_ADDR_LO = 10'h015;
  localparam [WORD_W-1:0] R_AXI_ERR_ADDR_HI = 10'h016;
  localparam [WORD_W-1:0] R_AXI_ERR_COUNT = 10'h017;
  localparam [WORD_W-1:0] R_REQ_ERR_LOG = 10'h018;
  localparam [WORD_W-1:0] R_REQ_ERR_ADDR_LO = 10'h019;
  localparam [WORD_W-1:0] R_REQ_ERR_ADDR_HI = 10'h01A;
  localparam [WORD_W-1:0] R_REQ_ERR_COUNT = 10'h01B;
  localparam [WORD_W-1:0] R_ERR_INJECT = 10'h01C;
  localparam [WORD_W-1:0] R_IRQ_STATUS = 10'h020;
  localparam [WORD_W-1:0] R_IRQ_ENABLE = 10'h021;

  // FIELDS
  localparam [31:0] ID_VALUE = 32'h4D48_0102;
  localparam CNT_BITS = 16;
  localparam LOG_SET_W = 12;
  localparam LOG_WAY_W = 4;
  localparam LOG_SYN_W = 8;
  localparam LOG_ID_W = 7;
  localparam LOG_SRC_W = 9;
  localparam INJ_BIT_W = 7;
  localparam [QOS_WEIGHT_W-1:0] WEIGHT_RESET = QOS_LOW_WEIGHT_RESET;
  localparam [TRK_W-1:0] RESERVE_RESET = HIGH_RESERVE_RESET;
  localparam [SCRUB_INTERVAL_W-1:0] INTERVAL_RESET = 8'd4;
  localparam [NUM_IRQ-1:0] IRQ_ENABLE_RESET = 6'b001010;

  // interrupt causes
  localparam IRQ_ECC_CE = 0;
  localparam IRQ_ECC_UE = 1;
  localparam IRQ_AXI_RD_ERR = 2;
  localparam IRQ_AXI_WR_ERR = 3;
  localparam IRQ_REQ_ERR = 4;
  localparam IRQ_FLUSH_DONE = 5;

  localparam [31:0] NUM_CA_WORD = NUM_CA;
  localparam [31:0] NUM_IO_WORD = NUM_IO;
  localparam [31:0] NUM_PTRS_WORD = NUM_PTRS;
  localparam [31:0] GROUPS_WORD = NUM_GROUPS;
  localparam [31:0] GROUP_SHIFT_WORD = GROUP_SHIFT;
  localparam [31:0] NUM_TRK_WORD = NUM_TRK;
  localparam [31:0] SET_W_WORD = SET_W;
  localparam [31:0] NUM_WAYS_WORD = NUM_WAYS;
  localparam [31:0] MAX_RD_WORD = MAX_RD;

  // APB ACCESS
  // Every transfer takes one wait state. The write and the read mux happen in the first
  // cycle of the access phase, and PREADY, PSLVERR and PRDATA leave registers in the second.
  reg apb_ready_reg;
  reg apb_slverr_reg;
  reg [APB_DATA_W-1:0] apb_rdata_reg;

  wire [WORD_W-1:0] word = s_apb_paddr[APB_ADDR_W-1:2];
  wire access = s_apb_psel & s_apb_penable & ~apb_ready_reg;
  wire write = access & s_apb_pwrite;
  // Write data bits outside every field are dropped.
  // verilator lint_off UNUSEDSIGNAL
  wire [APB_DATA_W-1:0] wdata = s_apb_pwdata;
  // verilator lint_on UNUSEDSIGNAL

  reg mapped;
  always @* begin
    case (word)
      R_ID, R_PARAM0, R_PARAM1, R_STATUS, R_QOS, R_FEATURE_CTRL, R_SCRUB_CTRL, R_SCRUB_STATUS,
      R_FLUSH_CTRL, R_FLUSH_STATUS, R_ECC_COUNT, R_ECC_CE_LOG, R_ECC_UE_LOG, R_ECC_FIRST_LOG,
      R_AXI_ERR_LOG, R_AXI_ERR_ADDR_LO, R_AXI_ERR_ADDR_HI, R_AXI_ERR_COUNT, R_REQ_ERR_LOG,
      R_REQ_ERR_ADDR_LO, R_REQ_ERR_ADDR_HI, R_REQ_ERR_COUNT, R_ERR_INJECT, R_IRQ_STATUS,
      R_IRQ_ENABLE:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  wire wr_qos = write & (word == R_QOS);
  wire wr_feature_ctrl = write & (word == R_FEATURE_CTRL);
  wire wr_scrub_ctrl = write & (word == R_SCRUB_CTRL);
  wire wr_flush_ctrl = write & (word == R_FLUSH_CTRL);
  wire wr_flush_status = write & (word == R_FLUSH_STATUS);
  wire wr_ecc_count = write & (word == R_ECC_COUNT);
  wire wr_ecc_ce_log = write & (word == R_ECC_CE_LOG);
  wire wr_ecc_ue_log = write & (word == R_ECC_UE_LOG);
  wire wr_ecc_first_log = write & (word == R_ECC_FIRST_LOG);
  wire wr_axi_err_log = write & (word == R_AXI_ERR_LOG);
  wire wr_axi_err_count = write & (word == R_AXI_ERR_COUNT);
  wire wr_req_err_log = write & (word == R_REQ_ERR_LOG);
  wire wr_req_err_count = write & (word == R_REQ_ERR_COUNT);
  wire wr_err_inject = write & (word == R_ERR_INJECT);
  wire wr_irq_status = write & (word == R_IRQ_STATUS);
  wire wr_irq_enable = write & (word == R_IRQ_ENABLE);

  // CONFIGURATION
  reg [QOS_WEIGHT_W-1:0] low_weight_reg;
  reg [TRK_W-1:0] high_reserve_reg;
  reg stash_enable_reg;
  reg overflow_mode_reg;
  reg scrub_enable_reg;
  reg [SCRUB_INTERVAL_W-1:0] scrub_interval_reg;

  always @(posedge clk) begin
    if (rst) begin
      low_weight_reg <= WEIGHT_RESET;
      high_reserve_reg <= RESERVE_RESET;
      stash_enable_reg <= STASH_EN_RESET;
      overflow_mode_reg <= OVERFLOW_MODE_RESET;
      scrub_enable_reg <= 1'b0;
      scrub_interval_reg <= INTERVAL_RESET;
    end else begin
      if (wr_qos) begin
        low_weight_reg   <= wdata[0+:QOS_WEIGHT_W];
        high_reserve_reg <= wdata[16+:TRK_W];
      end
      if (wr_feature_ctrl) begin
        stash_enable_reg  <= wdata[0];
        overflow_mode_reg <= wdata[1];
      end
      if (wr_scrub_ctrl) begin
        scrub_enable_reg   <= wdata[0];
        scrub_interval_reg <= wdata[8+:SCRUB_INTERVAL_W];
      end
    end
  end

  assign cfg_low_weight   = low_weight_reg;
  assign cfg_high_reserve = high_reserve_reg;
  assign cfg_stash_en     = stash_enable_reg;
  assign cfg_overflow_mode = overflow_mode_reg;

  // SEQUENCERS
  wire flush_busy;
  wire flush_finish;
  wire [SET_W-1:0] scrub_next_set;
  wire [SCRUB_PASS_W-1:0] scrub_passes;
  wire flush_start = wr_flush_ctrl & wdata[0] & ~flush_busy;

  mkh_ras_seq #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_seq (
      .clk           (clk),
      .rst           (rst),
      .slice_id      (slice_id),
      .scrub_enable  (scrub_enable_reg),
      .scrub_interval(scrub_interval_reg),
      .flush_start   (flush_start),
      .trk_free      (trk_free),
      .vic_free      (vic_free),
      .admit_hold    (admit_hold),
      .amo_flush_req (amo_flush_req),
      .amo_flush_done(amo_flush_done),
      .m_rop_valid   (m_rop_valid),
      .m_rop_ready   (m_rop_ready),
      .m_rop_kind    (m_rop_kind),
      .m_rop_line    (m_rop_line),
      .rres_valid    (rres_valid),
      .rres_set      (rres_set),
      .rres_again    (rres_again),
      .flush_busy    (flush_busy),
      .flush_finish  (flush_finish),
      .scrub_next_set(scrub_next_set),
      .scrub_passes  (scrub_passes)
  );

  // FLUSH DONE
  reg flush_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      flush_done_reg <= 1'b0;
    end else if (flush_finish) begin
      flush_done_reg <= 1'b1;
    end else if (flush_start | (wr_flush_status & wdata[1])) begin
      flush_done_reg <= 1'b0;
    end
  end

  // ECC LOGS
  // An event in the cycle of a clearing write is kept, so no event is lost to a clear.
  wire ecc_ce = ecc_valid & ~ecc_fatal;
  wire ecc_ue = ecc_valid & ecc_fatal;
  wire [LOG_SET_W-1:0] ecc_set_field = {{(LOG_SET_W - SET_W) {1'b0}}, ecc_set};
  wire [LOG_WAY_W-1:0] ecc_way_field = {{(LOG_WAY_W - WAY_W) {1'b0}}, ecc_way};
  wire [LOG_SYN_W-1:0] ecc_syn_field = {{(LOG_SYN_W - ECC_W) {1'b0}}, ecc_syndrome};
  localparam ECC_LOG_W = LOG_SYN_W + LOG_WAY_W + LOG_SET_W;
  wire [ECC_LOG_W-1:0] ecc_event = {ecc_syn_field, ecc_way_field, ecc_set_field};

  wire [CNT_BITS-1:0] ce_count;
  wire [CNT_BITS-1:0] ue_count;
  reg ce_log_valid_reg;
  reg [ECC_LOG_W-1:0] ce_log_reg;
  reg ue_log_valid_reg;
  reg [ECC_LOG_W-1:0] ue_log_reg;
  reg first_valid_reg;
  reg first_fatal_reg;
  reg [ECC_LOG_W-1:0] first_log_reg;

  mkh_sat_count #(
      .WIDTH(CNT_BITS)
  ) u_ce_count (
      .clk  (clk),
      .rst  (rst),
      .clear(wr_ecc_count),
      .hit  (ecc_ce),
      .count(ce_count)
  );

  mkh_sat_count #(
      .WIDTH(CNT_BITS)
  ) u_ue_count (
      .clk  (clk),
      .rst  (rst),
      .clear(wr_ecc_count),
      .hit  (ecc_ue),
      .count(ue_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      ce_log_valid_reg <= 1'b0;
      ce_log_reg <= {ECC_LOG_W{1'b0}};
    end else if (ecc_ce) begin
      ce_log_valid_reg <= 1'b1;
      ce_log_reg <= ecc_event;
    end else if (wr_ecc_ce_log) begin
      ce_log_valid_reg <= 1'b0;
      ce_log_reg <= {ECC_LOG_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ue_log_valid_reg <= 1'b0;
      ue_log_reg <= {ECC_LOG_W{1'b0}};
    end else if (ecc_ue) begin
      ue_log_valid_reg <= 1'b1;
      ue_log_reg <= ecc_event;
    end else if (wr_ecc_ue_log) begin
      ue_log_valid_reg <= 1'b0;
      ue_log_reg <= {ECC_LOG_W{1'b0}};
    end
  end

  wire first_clear = wr_ecc_first_log;
  wire first_take = ecc_valid & (~first_valid_reg | first_clear);

  always @(posedge clk) begin
    if (rst) begin
      first_valid_reg <= 1'b0;
      first_fatal_reg <= 1'b0;
      first_log_reg   <= {ECC_LOG_W{1'b0}};
    end else if (first_take) begin
      first_valid_reg <= 1'b1;
      first_fatal_reg <= ecc_fatal;
      first_log_reg   <= ecc_event;
    end else if (first_clear) begin
      first_valid_reg <= 1'b0;
      first_fatal_reg <= 1'b0;
      first_log_reg   <= {ECC_LOG_W{1'b0}};
    end
  end

  // MEMORY ERROR LOG
  wire merr_read = merr_valid & ~merr_write;
  wire merr_wr = merr_valid & merr_write;

  reg axi_log_valid_reg;
  reg axi_log_write_reg;
  reg [1:0] axi_log_resp_reg;
  reg [LOG_ID_W-1:0] axi_log_id_reg;
  reg [LINE_W-1:0] axi_log_line_reg;
  wire [CNT_BITS-1:0] axi_rd_count;
  wire [CNT_BITS-1:0] axi_wr_count;

  always @(posedge clk) begin
    if (rst) begin
      axi_log_valid_reg <= 1'b0;
      axi_log_write_reg <= 1'b0;
      axi_log_resp_reg <= 2'b00;
      axi_log_id_reg <= {LOG_ID_W{1'b0}};
      axi_log_line_reg <= {LINE_W{1'b0}};
    end else if (merr_valid) begin
      axi_log_valid_reg <= 1'b1;
      axi_log_write_reg <= merr_write;
      axi_log_resp_reg <= merr_resp;
      axi_log_id_reg <= {{(LOG_ID_W - TRK_W) {1'b0}}, merr_trk};
      axi_log_line_reg <= merr_line;
    end else if (wr_axi_err_log) begin
      axi_log_valid_reg <= 1'b0;
      axi_log_write_reg <= 1'b0;
      axi_log_resp_reg <= 2'b00;
      axi_log_id_reg <= {LOG_ID_W{1'b0}};
      axi_log_line_reg <= {LINE_W{1'b0}};
    end
  end

  mkh_sat_count #(
      .WIDTH(CNT_BITS)
  ) u_axi_rd_count (
      .clk  (clk),
      .rst  (rst),
      .clear(wr_axi_err_count),
      .hit  (merr_read),
      .count(axi_rd_count)
  );

  mkh_sat_count #(
      .WIDTH(CNT_BITS)
  ) u_axi_wr_count (
      .clk  (clk),
      .rst  (rst),
      .clear(wr_axi_err_count),
      .hit  (merr_wr),
      .count(axi_wr_count)
  );

  // REQUEST ERROR LOG
  reg req_log_valid_reg;
  reg [AERR_W-1:0] req_log_code_reg;
  reg [TXN_W-1:0] req_log_txn_reg;
  reg [LOG_SRC_W-1:0] req_log_src_reg;
  reg [ADDR_W-1:0] req_log_addr_reg;
  wire [CNT_BITS-1:0] req_count;

  always @(posedge clk) begin
    if (rst) begin
      req_log_valid_reg <= 1'b0;
      req_log_code_reg  <= {AERR_W{1'b0}};
      req_log_txn_reg   <= {TXN_W{1'b0}};
      req_log_src_reg   <= {LOG_SRC_W{1'b0}};
      req_log_addr_reg  <= {ADDR_W{1'b0}};
    end else if (aerr_valid) begin
      req_log_valid_reg <= 1'b1;
      req_log_code_reg  <= aerr_code;
      req_log_txn_reg   <= aerr_txn;
      req_log_src_reg   <= {{(LOG_SRC_W - AGENT_W) {1'b0}}, aerr_src};
      req_log_addr_reg  <= aerr_addr;
    end else if (wr_req_err_log) begin
      req_log_valid_reg <= 1'b0;
      req_log_code_reg  <= {AERR_W{1'b0}};
      req_log_txn_reg   <= {TXN_W{1'b0}};
      req_log_src_reg   <= {LOG_SRC_W{1'b0}};
      req_log_addr_reg  <= {ADDR_W{1'b0}};
    end
  end

  mkh_sat_count #(
      .WIDTH(CNT_BITS)
  ) u_req_count (
      .clk  (clk),
      .rst  (rst),
      .clear(wr_req_err_count),
      .hit  (aerr_valid),
      .count(req_count)
  );

  // ERROR INJECTION
  // The flip mask is decoded from the write data itself, so it is ready in the same cycle
  // as ARM and the next entry write can take it.
  reg inj_arm_reg;
  reg inj_double_reg;
  reg [INJ_BIT_W-1:0] inj_bit_a_reg;
  reg [INJ_BIT_W-1:0] inj_bit_b_reg;
  reg [CODE_W-1:0] inj_mask_reg;

  wire [INJ_BIT_W-1:0] new_bit_a = wdata[8+:INJ_BIT_W];
  wire [INJ_BIT_W-1:0] new_bit_b = wdata[16+:INJ_BIT_W];
  wire [CODE_W-1:0] new_mask;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < CODE_W; bit_index = bit_index + 1) begin : gen_mask
      localparam [INJ_BIT_W-1:0] POSITION = bit_index;
      assign new_mask[bit_index] = (new_bit_a == POSITION) | (wdata[1] & (new_bit_b == POSITION));
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      inj_arm_reg <= 1'b0;
      inj_double_reg <= 1'b0;
      inj_bit_a_reg <= {INJ_BIT_W{1'b0}};
      inj_bit_b_reg <= {INJ_BIT_W{1'b0}};
      inj_mask_reg <= {CODE_W{1'b0}};
    end else if (wr_err_inject) begin
      inj_arm_reg <= wdata[0];
      inj_double_reg <= wdata[1];
      inj_bit_a_reg <= new_bit_a;
      inj_bit_b_reg <= new_bit_b;
      inj_mask_reg <= new_mask;
    end else if (inj_taken) begin
      inj_arm_reg <= 1'b0;
    end
  end

  assign inj_valid = inj_arm_reg;
  assign inj_mask  = inj_mask_reg;

  // INTERRUPTS
  reg  [NUM_IRQ-1:0] irq_status_reg;
  reg  [NUM_IRQ-1:0] irq_enable_reg;
  wire [NUM_IRQ-1:0] irq_set;

  assign irq_set[IRQ_ECC_CE] = ecc_ce;
  assign irq_set[IRQ_ECC_UE] = ecc_ue;
  assign irq_set[IRQ_AXI_RD_ERR] = merr_read;
  assign irq_set[IRQ_AXI_WR_ERR] = merr_wr;
  assign irq_set[IRQ_REQ_ERR] = aerr_valid;
  assign irq_set[IRQ_FLUSH_DONE] = flush_finish;

  wire [NUM_IRQ-1:0] irq_clear = wr_irq_status ? wdata[NUM_IRQ-1:0] : {NUM_IRQ{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {NUM_IRQ{1'b0}};
      irq_enable_reg <= IRQ_ENABLE_RESET;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (wr_irq_enable) irq_enable_reg <= wdata[NUM_IRQ-1:0];
    end
  end

  assign irq = ~rst & (|(irq_status_reg & irq_enable_reg));

  // READ MUX
  wire [ADDR_W-1:0] axi_log_addr = {axi_log_line_reg, {OFFSET_W{1'b0}}};
  reg [APB_DATA_W-1:0] read_value;

  always @* begin
    read_value = {APB_DATA_W{1'b0}};
    case (word)
      R_ID: read_value = ID_VALUE;
      R_PARAM0: begin
        read_value[8:0]   = NUM_CA_WORD[8:0];
        read_value[20:16] = NUM_IO_WORD[4:0];
        read_value[27:24] = NUM_PTRS_WORD[3:0];
        read_value[15:10] = GROUPS_WORD[5:0];
        read_value[31:28] = GROUP_SHIFT_WORD[3:0];
      end
      R_PARAM1: begin
        read_value[7:0]   = NUM_TRK_WORD[7:0];
        read_value[11:8]  = SET_W_WORD[3:0];
        read_value[20:16] = NUM_WAYS_WORD[4:0];
        read_value[30:24] = MAX_RD_WORD[6:0];
      end
      R_STATUS: begin
        read_value[SLICE_W-1:0] = slice_id;
        read_value[31] = init_done;
      end
      R_QOS: begin
        read_value[0+:QOS_WEIGHT_W] = low_weight_reg;
        read_value[16+:TRK_W] = high_reserve_reg;
      end
      R_FEATURE_CTRL: begin
        read_value[0] = stash_enable_reg;
        read_value[1] = overflow_mode_reg;
      end
      R_SCRUB_CTRL: begin
        read_value[0] = scrub_enable_reg;
        read_value[8+:SCRUB_INTERVAL_W] = scrub_interval_reg;
      end
      R_SCRUB_STATUS: begin
        read_value[0+:SET_W] = scrub_next_set;
        read_value[16+:SCRUB_PASS_W] = scrub_passes;
      end
      R_FLUSH_STATUS: begin
        read_value[0] = flush_busy;
        read_value[1] = flush_done_reg;
      end
      R_ECC_COUNT: read_value = {ue_count, ce_count};
      R_ECC_CE_LOG: begin
        read_value[0+:ECC_LOG_W] = ce_log_reg;
        read_value[31] = ce_log_valid_reg;
      end
      R_ECC_UE_LOG: begin
        read_value[0+:ECC_LOG_W] = ue_log_reg;
        read_value[31] = ue_log_valid_reg;
      end
      R_ECC_FIRST_LOG: begin
        read_value[0+:ECC_LOG_W] = first_log_reg;
        read_value[30] = first_fatal_reg;
        read_value[31] = first_valid_reg;
      end
      R_AXI_ERR_LOG: begin
        read_value[0+:LOG_ID_W] = axi_log_id_reg;
        read_value[29:28] = axi_log_resp_reg;
        read_value[30] = axi_log_write_reg;
        read_value[31] = axi_log_valid_reg;
      end
      R_AXI_ERR_ADDR_LO: read_value = axi_log_addr[31:0];
      R_AXI_ERR_ADDR_HI: read_value[15:0] = axi_log_addr[ADDR_W-1:32];
      R_AXI_ERR_COUNT: read_value = {axi_wr_count, axi_rd_count};
      R_REQ_ERR_LOG: begin
        read_value[0+:LOG_SRC_W] = req_log_src_reg;
        read_value[16+:TXN_W] = req_log_txn_reg;
        read_value[24+:AERR_W] = req_log_code_reg;
        read_value[31] = req_log_valid_reg;
      end
      R_REQ_ERR_ADDR_LO: read_value = req_log_addr_reg[31:0];
      R_REQ_ERR_ADDR_HI: read_value[15:0] = req_log_addr_reg[ADDR_W-1:32];
      R_REQ_ERR_COUNT: read_value[CNT_BITS-1:0] = req_count;
      R_ERR_INJECT: begin
        read_value[0] = inj_arm_reg;
        read_value[1] = inj_double_reg;
        read_value[8+:INJ_BIT_W] = inj_bit_a_reg;
        read_value[16+:INJ_BIT_W] = inj_bit_b_reg;
      end
      R_IRQ_STATUS: read_value[NUM_IRQ-1:0] = irq_status_reg;
      R_IRQ_ENABLE: read_value[NUM_IRQ-1:0] = irq_enable_reg;
      default: read_value = {APB_DATA_W{1'b0}};
    endcase
  end

  // APB RESPONSE
  always @(posedge clk) begin
    if (rst) begin
      apb_ready_reg  <= 1'b0;
      apb_slverr_reg <= 1'b0;
      apb_rdata_reg  <= {APB_DATA_W{1'b0}};
    end else begin
      apb_ready_reg  <= access;
      apb_slverr_reg <= access & ~mapped;
      apb_rdata_reg  <= (access & ~s_apb_pwrite) ? read_value : {APB_DATA_W{1'b0}};
    end
  end

  assign s_apb_pready  = apb_ready_reg & ~rst;
  assign s_apb_pslverr = apb_slverr_reg & ~rst;
  assign s_apb_prdata  = apb_rdata_reg;

endmodule
