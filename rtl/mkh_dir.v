// Directory pipeline: five stages on the directory RAM with same-set forwarding.
// The shared include and parameter list carry values this unit does not use.
// verilator lint_off UNUSEDPARAM
module mkh_dir #(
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
    s_top_valid,
    s_top_ready,
    s_top_kind,
    s_top_trk,
    s_top_opcode,
    s_top_line,
    s_top_agent,
    s_top_txn,
    s_aop_valid,
    s_aop_ready,
    s_aop_kind,
    s_aop_trk,
    s_aop_opcode,
    s_aop_line,
    s_aop_agent,
    s_aop_txn,
    s_eop_valid,
    s_eop_ready,
    s_eop_line,
    s_rop_valid,
    s_rop_ready,
    s_rop_kind,
    s_rop_line,
    bw_set,
    bw_mask,
    bw_trk,
    bw_held,
    bw_own_wait,
    cfg_overflow_mode,
    vic_free,
    vic_resv_valid,
    vic_resv_trk,
    vic_live,
    vic_line,
    m_djob_valid,
    m_djob_trk,
    m_djob_opcode,
    m_djob_line,
    m_djob_mode,
    m_djob_list,
    m_djob_excl_valid,
    m_djob_excl,
    m_djob_fwd_id,
    m_djob_fwd_txn,
    m_mrd_valid,
    m_mrd_trk,
    m_mrd_line,
    res_valid,
    res_trk,
    res_kind,
    res_bounce,
    res_bounce_why,
    res_reply,
    res_grant,
    res_snoop,
    res_mem_rd,
    res_mem_wr,
    res_way_valid,
    res_set,
    res_way,
    vc_valid,
    vc_sel,
    vc_line,
    vc_state,
    vc_shr,
    m_ecomp_valid,
    m_ecomp_tgt,
    m_ecomp_txn,
    ecc_valid,
    ecc_fatal,
    ecc_set,
    ecc_way,
    ecc_syndrome,
    inj_valid,
    inj_mask,
    inj_taken,
    rres_valid,
    rres_set,
    rres_again
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;
  output wire init_done;

  // op sources, tracker ops ahead of admission
  input wire s_top_valid;
  output wire s_top_ready;
  input wire [DOP_W-1:0] s_top_kind;
  input wire [TRK_W-1:0] s_top_trk;
  input wire [REQ_OP_W-1:0] s_top_opcode;
  input wire [LINE_W-1:0] s_top_line;
  input wire [AGENT_W-1:0] s_top_agent;
  input wire [TXN_W-1:0] s_top_txn;
  input wire s_aop_valid;
  output wire s_aop_ready;
  input wire [DOP_W-1:0] s_aop_kind;
  input wire [TRK_W-1:0] s_aop_trk;
  input wire [REQ_OP_W-1:0] s_aop_opcode;
  input wire [LINE_W-1:0] s_aop_line;
  input wire [AGENT_W-1:0] s_aop_agent;
  input wire [TXN_W-1:0] s_aop_txn;
  input wire s_eop_valid;  // home buffer replacement
  output wire s_eop_ready;
  input wire [LINE_W-1:0] s_eop_line;
  input wire s_rop_valid;  // scrub and flush, lowest priority
  output wire s_rop_ready;
  input wire [DOP_W-1:0] s_rop_kind;
  input wire [LINE_W-1:0] s_rop_line;

  // busy-way query in D1
  output wire [SET_W-1:0] bw_set;
  input wire [NUM_WAYS-1:0] bw_mask;
  output wire [TRK_W-1:0] bw_trk;
  input wire bw_held;
  input wire bw_own_wait;

  // configuration
  input wire cfg_overflow_mode;  // 1 overflows to coarse S

  // victim trackers
  input wire [NUM_VIC-1:0] vic_free;
  input wire [NUM_VIC-1:0] vic_resv_valid;
  input wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  input wire [NUM_VIC-1:0] vic_live;
  input wire [NUM_VIC*LINE_W-1:0] vic_line;

  // D3 snoop jobs, always accepted
  output wire m_djob_valid;
  output wire [TRK_W-1:0] m_djob_trk;
  output wire [SNP_OP_W-1:0] m_djob_opcode;
  output wire [LINE_W-1:0] m_djob_line;
  output wire [SJOB_MODE_W-1:0] m_djob_mode;
  output wire [SHR_W-1:0] m_djob_list;
  output wire m_djob_excl_valid;
  output wire [AGENT_W-1:0] m_djob_excl;
  output wire [AGENT_W-1:0] m_djob_fwd_id;
  output wire [TXN_W-1:0] m_djob_fwd_txn;

  // D3 memory reads, always accepted
  output wire m_mrd_valid;
  output wire [TRK_W-1:0] m_mrd_trk;
  output wire [LINE_W-1:0] m_mrd_line;

  // D4 results to trackers
  output wire res_valid;
  output wire [TRK_W-1:0] res_trk;
  output wire [DOP_W-1:0] res_kind;
  output wire res_bounce;
  output wire [BNC_W-1:0] res_bounce_why;
  output wire [RPL_W-1:0] res_reply;
  output wire [LST_W-1:0] res_grant;
  output wire res_snoop;
  output wire res_mem_rd;
  output wire res_mem_wr;
  output wire res_way_valid;
  output wire [SET_W-1:0] res_set;
  output wire [WAY_W-1:0] res_way;

  // D4 victim creation
  output wire vc_valid;
  output wire [NUM_VIC-1:0] vc_sel;
  output wire [LINE_W-1:0] vc_line;
  output wire [STATE_W-1:0] vc_state;
  output wire [SHR_W-1:0] vc_shr;

  // D4 Evict completions
  output wire m_ecomp_valid;
  output wire [AGENT_W-1:0] m_ecomp_tgt;
  output wire [TXN_W-1:0] m_ecomp_txn;

  // ECC events
  output wire ecc_valid;
  output wire ecc_fatal;
  output wire [SET_W-1:0] ecc_set;
  output wire [WAY_W-1:0] ecc_way;
  output wire [ECC_W-1:0] ecc_syndrome;

  // error injection into the next entry write
  input wire inj_valid;
  input wire [CODE_W-1:0] inj_mask;
  output wire inj_taken;

  // flush op results
  output wire rres_valid;
  output wire [SET_W-1:0] rres_set;
  output wire rres_again;

  // D4 AND WINDOW WIRES
  wire d4_valid;
  wire [DOP_W-1:0] d4_kind;
  wire [SET_W-1:0] d4_set;
  wire d4_way_write;
  wire d4_claim;
  wire d4_plru_touch;
  wire [WAY_W-1:0] d4_way;
  wire [ENTRY_W-1:0] d4_entry;
  wire [PLRU_W-1:0] d4_plru;
  wire [NUM_WAYS-1:0] d4_fix;
  wire hist1_way_write;
  wire hist1_claim;
  wire hist1_plru_touch;
  wire [SET_W-1:0] hist1_set;
  wire [WAY_W-1:0] hist1_way;
  wire [ENTRY_W-1:0] hist1_entry;
  wire [PLRU_W-1:0] hist1_plru;
  wire [NUM_WAYS-1:0] hist1_fix;
  wire hist2_way_write;
  wire hist2_claim;
  wire hist2_plru_touch;
  wire [SET_W-1:0] hist2_set;
  wire [WAY_W-1:0] hist2_way;
  wire [ENTRY_W-1:0] hist2_entry;
  wire [PLRU_W-1:0] hist2_plru;
  wire [NUM_WAYS-1:0] hist2_fix;
  wire set_wait_now;
  wire hist1_set_wait;
  wire hist2_set_wait;
  wire init_last;

  // RAM PORTS
  wire ram_rd_en;
  wire [SET_W-1:0] ram_rd_addr;
  wire [ROW_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [SET_W-1:0] ram_wr_addr;
  wire [ROW_W-1:0] ram_wr_data;
  wire [ROW_W-1:0] ram_wr_mask;

  // D0 INIT SWEEP
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  reg init_active_reg;
  reg [SET_W-1:0] init_set_reg;
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg <= 1'b1;
      init_set_reg <= {SET_W{1'b0}};
      init_done_reg <= 1'b0;
    end else begin
      if (init_active_reg) begin
        init_set_reg <= init_set_reg + 1'b1;
        if (init_set_reg == LAST_SET) init_active_reg <= 1'b0;
      end
      if (init_last) init_done_reg <= 1'b1;
    end
  end

  assign init_done   = init_done_reg;

  // D0 ARBITRATION
  // Tracker ops win, then replacements, admission, and scrub and flush, so each ready looks at
  // the streams above it.
  // A replacement carries the top victim tracker's index, which no reservation names.
  localparam [TRK_W-1:0] EOP_TRK = NUM_REQ_TRK[TRK_W-1:0] + 1'b1;

  assign s_top_ready = init_done_reg;
  assign s_eop_ready = init_done_reg & ~s_top_valid;
  assign s_aop_ready = init_done_reg & ~s_top_valid & ~s_eop_valid;
  assign s_rop_ready = init_done_reg & ~s_top_valid & ~s_eop_valid & ~s_aop_valid;

  wire top_fire = s_top_valid & s_top_ready;
  wire eop_fire = s_eop_valid & s_eop_ready;
  wire aop_fire = s_aop_valid & s_aop_ready;
  wire rop_fire = s_rop_valid & s_rop_ready;

  assign ram_rd_en = top_fire | eop_fire | aop_fire | rop_fire;
  assign ram_rd_addr = top_fire ? s_top_line[LINE_SET_LSB+:SET_W] :
      eop_fire ? s_eop_line[LINE_SET_LSB+:SET_W] :
      aop_fire ? s_aop_line[LINE_SET_LSB+:SET_W] : s_rop_line[LINE_SET_LSB+:SET_W];

  // D1 REGISTERS
  reg d1_valid_reg;
  reg d1_read_reg;
  reg [DOP_W-1:0] d1_kind_reg;
  reg [TRK_W-1:0] d1_trk_reg;
  reg [REQ_OP_W-1:0] d1_opcode_reg;
  reg [LINE_W-1:0] d1_line_reg;
  reg [AGENT_W-1:0] d1_agent_reg;
  reg [TXN_W-1:0] d1_txn_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
      d1_read_reg  <= 1'b0;
    end else begin
      d1_valid_reg <= init_active_reg | ram_rd_en;
      d1_read_reg  <= ~init_active_reg & ram_rd_en;
    end
  end

  always @(posedge clk) begin
    if (init_active_reg) begin
      d1_kind_reg <= DOP_INIT;
      d1_trk_reg <= {TRK_W{1'b0}};
      d1_opcode_reg <= {REQ_OP_W{1'b0}};
      d1_line_reg <= {{TAG_W{1'b0}}, init_set_reg, {SLICE_W{1'b0}}};
      d1_agent_reg <= {AGENT_W{1'b0}};
      d1_txn_reg <= {TXN_W{1'b0}};
    end else if (top_fire) begin
      d1_kind_reg <= s_top_kind;
      d1_trk_reg <= s_top_trk;
      d1_opcode_reg <= s_top_opcode;
      d1_line_reg <= s_top_line;
      d1_agent_reg <= s_top_agent;
      d1_txn_reg <= s_top_txn;
    end else if (eop_fire) begin
      d1_kind_reg <= DOP_REPLACE;
      d1_trk_reg <= EOP_TRK;
      d1_opcode_reg <= {REQ_OP_W{1'b0}};
      d1_line_reg <= s_eop_line;
      d1_agent_reg <= {AGENT_W{1'b0}};
      d1_txn_reg <= {TXN_W{1'b0}};
    end else if (aop_fire) begin
      d1_kind_reg <= s_aop_kind;
      d1_trk_reg <= s_aop_trk;
      d1_opcode_reg <= s_aop_opcode;
      d1_line_reg <= s_aop_line;
      d1_agent_reg <= s_aop_agent;
      d1_txn_reg <= s_aop_txn;
    end else if (rop_fire) begin
      d1_kind_reg <= s_rop_kind;
      d1_trk_reg <= {TRK_W{1'b0}};
      d1_opcode_reg <= {REQ_OP_W{1'b0}};
      d1_line_reg <= s_rop_line;
      d1_agent_reg <= {AGENT_W{1'b0}};
      d1_txn_reg <= {TXN_W{1'b0}};
    end
  end

  // D1 SYNDROMES AND BUSY QUERY
  assign bw_set = d1_line_reg[LINE_SET_LSB+:SET_W];
  assign bw_trk = d1_trk_reg;

  wire [NUM_WAYS*ECC_W-1:0] d1_syndrome;
  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : gen_syndrome
      mkh_secded_syn #(
          .DATA_W(ENTRY_W)
      ) u_syn (
          .code    (ram_rd_data[way*CODE_W+:CODE_W]),
          .syndrome(d1_syndrome[way*ECC_W+:ECC_W])
      );
    end
  endgenerate

  // D2 REGISTERS
  reg d2_valid_reg;
  reg d2_read_reg;
  reg [DOP_W-1:0] d2_kind_reg;
  reg [TRK_W-1:0] d2_trk_reg;
  reg [REQ_OP_W-1:0] d2_opcode_reg;
  reg [LINE_W-1:0] d2_line_reg;
  reg [AGENT_W-1:0] d2_agent_reg;
  reg [TXN_W-1:0] d2_txn_reg;
  reg [ROW_W-1:0] d2_row_reg;
  reg [NUM_WAYS*ECC_W-1:0] d2_syndrome_reg;
  reg [NUM_WAYS-1:0] d2_busy_reg;
  reg d2_held_reg;
  reg d2_own_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      d2_valid_reg <= 1'b0;
      d2_read_reg  <= 1'b0;
    end else begin
      d2_valid_reg <= d1_valid_reg;
      d2_read_reg  <= d1_read_reg;
    end
  end

  always @(posedge clk) begin
    d2_kind_reg   <= d1_kind_reg;
    d2_trk_reg    <= d1_trk_reg;
    d2_opcode_reg <= d1_opcode_reg;
    d2_line_reg   <= d1_line_reg;
    d2_agent_reg  <= d1_agent_reg;
    d2_txn_reg    <= d1_txn_reg;
    d2_busy_reg   <= bw_mask;
    d2_held_reg   <= bw_held;
    d2_own_wait_reg <= bw_own_wait;
  end

  // Row data is captured only for real reads to keep the wide register quiet.
  always @(posedge clk) begin
    if (d1_read_reg) begin
      d2_row_reg <= ram_rd_data;
      d2_syndrome_reg <= d1_syndrome;
    end
  end

  // D2 MATCH WITH D3 REGISTERS
  wire d3_valid;
  wire [DOP_W-1:0] d3_kind;
  wire [TRK_W-1:0] d3_trk;
  wire [REQ_OP_W-1:0] d3_opcode;
  wire [LINE_W-1:0] d3_line;
  wire [AGENT_W-1:0] d3_agent;
  wire [TXN_W-1:0] d3_txn;
  wire d3_agent_ca;
  wire d3_hit;
  wire [WAY_W-1:0] d3_hit_way;
  wire [STATE_W-1:0] d3_hit_state;
  wire [SHR_W-1:0] d3_hit_shr;
  wire [NUM_WAYS-1:0] d3_valid_mask;
  wire [NUM_WAYS-1:0] d3_busy;
  wire [PLRU_W-1:0] d3_plru;
  wire [NUM_WAYS*CODE_W-1:0] d3_code_row;
  wire [NUM_WAYS-1:0] d3_fix;
  wire [NUM_WAYS-1:0] d3_fatal;
  wire [NUM_WAYS-1:0] d3_report;
  wire [NUM_WAYS*ECC_W-1:0] d3_syndrome;
  wire d3_same_set_ahead;
  wire d3_same_line_ahead;
  wire d3_held;
  wire d3_own_wait;

  mkh_dir_match #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_match (
      .clk               (clk),
      .rst               (rst),
      .d2_valid          (d2_valid_reg),
      .d2_read           (d2_read_reg),
      .d2_kind           (d2_kind_reg),
      .d2_trk            (d2_trk_reg),
      .d2_opcode         (d2_opcode_reg),
      .d2_line           (d2_line_reg),
      .d2_agent          (d2_agent_reg),
      .d2_txn            (d2_txn_reg),
      .d2_row            (d2_row_reg),
      .d2_syndrome       (d2_syndrome_reg),
      .d2_busy           (d2_busy_reg),
      .d2_held           (d2_held_reg),
      .d2_own_wait       (d2_own_wait_reg),
      .win0_set_wait     (set_wait_now),
      .win1_set_wait     (hist1_set_wait),
      .win2_set_wait     (hist2_set_wait),
      .win0_way_write    (d4_way_write),
      .win0_claim        (d4_claim),
      .win0_plru_touch   (d4_plru_touch),
      .win0_set          (d4_set),
      .win0_way          (d4_way),
      .win0_entry        (d4_entry),
      .win0_plru         (d4_plru),
      .win0_fix          (d4_fix),
      .win1_way_write    (hist1_way_write),
      .win1_claim        (hist1_claim),
      .win1_plru_touch   (hist1_plru_touch),
      .win1_set          (hist1_set),
      .win1_way          (hist1_way),
      .win1_entry        (hist1_entry),
      .win1_plru         (hist1_plru),
      .win1_fix          (hist1_fix),
      .win2_way_write    (hist2_way_write),
      .win2_claim        (hist2_claim),
      .win2_plru_touch   (hist2_plru_touch),
      .win2_set          (hist2_set),
      .win2_way          (hist2_way),
      .win2_entry        (hist2_entry),
      .win2_plru         (hist2_plru),
      .win2_fix          (hist2_fix),
      .d3_valid          (d3_valid),
      .d3_kind           (d3_kind),
      .d3_trk            (d3_trk),
      .d3_opcode         (d3_opcode),
      .d3_line           (d3_line),
      .d3_agent          (d3_agent),
      .d3_txn            (d3_txn),
      .d3_agent_ca       (d3_agent_ca),
      .d3_hit            (d3_hit),
      .d3_hit_way        (d3_hit_way),
      .d3_hit_state      (d3_hit_state),
      .d3_hit_shr        (d3_hit_shr),
      .d3_valid_mask     (d3_valid_mask),
      .d3_busy           (d3_busy),
      .d3_plru           (d3_plru),
      .d3_code_row       (d3_code_row),
      .d3_fix            (d3_fix),
      .d3_fatal          (d3_fatal),
      .d3_report         (d3_report),
      .d3_syndrome       (d3_syndrome),
      .d3_same_set_ahead (d3_same_set_ahead),
      .d3_same_line_ahead(d3_same_line_ahead),
      .d3_held           (d3_held),
      .d3_own_wait       (d3_own_wait)
  );

  // D3 RESOLVE WITH D4 REGISTERS
  wire [TRK_W-1:0] d4_trk;
  wire [AGENT_W-1:0] d4_agent;
  wire [TXN_W-1:0] d4_txn;
  wire d4_bounce;
  wire [BNC_W-1:0] d4_bounce_why;
  wire [RPL_W-1:0] d4_reply;
  wire [LST_W-1:0] d4_grant;
  wire d4_snoop;
  wire d4_mem_rd;
  wire d4_mem_wr;
  wire d4_way_valid;
  wire [NUM_WAYS*CODE_W-1:0] d4_code_row;
  wire d4_vc_valid;
  wire [NUM_VIC-1:0] d4_vc_sel;
  wire [LINE_W-1:0] d4_vc_line;
  wire [STATE_W-1:0] d4_vc_state;
  wire [SHR_W-1:0] d4_vc_shr;
  wire d4_ecc_valid;
  wire d4_ecc_fatal;
  wire [WAY_W-1:0] d4_ecc_way;
  wire [ECC_W-1:0] d4_ecc_syndrome;
  wire d4_flush_again;

  mkh_dir_resolve #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_resolve (
      .clk               (clk),
      .rst               (rst),
      .d3_valid          (d3_valid),
      .d3_kind           (d3_kind),
      .d3_trk            (d3_trk),
      .d3_opcode         (d3_opcode),
      .d3_line           (d3_line),
      .d3_agent          (d3_agent),
      .d3_txn            (d3_txn),
      .d3_agent_ca       (d3_agent_ca),
      .d3_hit            (d3_hit),
      .d3_hit_way        (d3_hit_way),
      .d3_hit_state      (d3_hit_state),
      .d3_hit_shr        (d3_hit_shr),
      .d3_valid_mask     (d3_valid_mask),
      .d3_busy           (d3_busy),
      .d3_plru           (d3_plru),
      .d3_code_row       (d3_code_row),
      .d3_fix            (d3_fix),
      .d3_fatal          (d3_fatal),
      .d3_report         (d3_report),
      .d3_syndrome       (d3_syndrome),
      .d3_same_set_ahead (d3_same_set_ahead),
      .d3_same_line_ahead(d3_same_line_ahead),
      .d3_held           (d3_held),
      .d3_own_wait       (d3_own_wait),
      .cfg_overflow_mode (cfg_overflow_mode),
      .vic_free          (vic_free),
      .vic_resv_valid    (vic_resv_valid),
      .vic_resv_trk      (vic_resv_trk),
      .vic_live          (vic_live),
      .vic_line          (vic_line),
      .m_djob_valid      (m_djob_valid),
      .m_djob_trk        (m_djob_trk),
      .m_djob_opcode     (m_djob_opcode),
      .m_djob_line       (m_djob_line),
      .m_djob_mode       (m_djob_mode),
      .m_djob_list       (m_djob_list),
      .m_djob_excl_valid (m_djob_excl_valid),
      .m_djob_excl       (m_djob_excl),
      .m_djob_fwd_id     (m_djob_fwd_id),
      .m_djob_fwd_txn    (m_djob_fwd_txn),
      .m_mrd_valid       (m_mrd_valid),
      .m_mrd_trk         (m_mrd_trk),
      .m_mrd_line        (m_mrd_line),
      .d4_valid          (d4_valid),
      .d4_kind           (d4_kind),
      .d4_trk            (d4_trk),
      .d4_set            (d4_set),
      .d4_agent          (d4_agent),
      .d4_txn            (d4_txn),
      .d4_bounce         (d4_bounce),
      .d4_bounce_why     (d4_bounce_why),
      .d4_reply          (d4_reply),
      .d4_grant          (d4_grant),
      .d4_snoop          (d4_snoop),
      .d4_mem_rd         (d4_mem_rd),
      .d4_mem_wr         (d4_mem_wr),
      .d4_way_valid      (d4_way_valid),
      .d4_way            (d4_way),
      .d4_way_write      (d4_way_write),
      .d4_claim          (d4_claim),
      .d4_plru_touch     (d4_plru_touch),
      .d4_entry          (d4_entry),
      .d4_plru           (d4_plru),
      .d4_fix            (d4_fix),
      .d4_code_row       (d4_code_row),
      .d4_vc_valid       (d4_vc_valid),
      .d4_vc_sel         (d4_vc_sel),
      .d4_vc_line        (d4_vc_line),
      .d4_vc_state       (d4_vc_state),
      .d4_vc_shr         (d4_vc_shr),
      .d4_ecc_valid      (d4_ecc_valid),
      .d4_ecc_fatal      (d4_ecc_fatal),
      .d4_ecc_way        (d4_ecc_way),
      .d4_ecc_syndrome   (d4_ecc_syndrome),
      .d4_flush_again    (d4_flush_again)
  );

  // D4 COMMIT
  mkh_dir_commit #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_commit (
      .clk             (clk),
      .rst             (rst),
      .d4_valid        (d4_valid),
      .d4_kind         (d4_kind),
      .d4_trk          (d4_trk),
      .d4_set          (d4_set),
      .d4_agent        (d4_agent),
      .d4_txn          (d4_txn),
      .d4_bounce       (d4_bounce),
      .d4_bounce_why   (d4_bounce_why),
      .d4_reply        (d4_reply),
      .d4_grant        (d4_grant),
      .d4_snoop        (d4_snoop),
      .d4_mem_rd       (d4_mem_rd),
      .d4_mem_wr       (d4_mem_wr),
      .d4_way_valid    (d4_way_valid),
      .d4_way          (d4_way),
      .d4_way_write    (d4_way_write),
      .d4_claim        (d4_claim),
      .d4_plru_touch   (d4_plru_touch),
      .d4_entry        (d4_entry),
      .d4_plru         (d4_plru),
      .d4_fix          (d4_fix),
      .d4_code_row     (d4_code_row),
      .d4_vc_valid     (d4_vc_valid),
      .d4_vc_sel       (d4_vc_sel),
      .d4_vc_line      (d4_vc_line),
      .d4_vc_state     (d4_vc_state),
      .d4_vc_shr       (d4_vc_shr),
      .d4_ecc_valid    (d4_ecc_valid),
      .d4_ecc_fatal    (d4_ecc_fatal),
      .d4_ecc_way      (d4_ecc_way),
      .d4_ecc_syndrome (d4_ecc_syndrome),
      .inj_valid       (inj_valid),
      .inj_mask        (inj_mask),
      .inj_taken       (inj_taken),
      .ram_wr_en       (ram_wr_en),
      .ram_wr_addr     (ram_wr_addr),
      .ram_wr_data     (ram_wr_data),
      .ram_wr_mask     (ram_wr_mask),
      .res_valid       (res_valid),
      .res_trk         (res_trk),
      .res_kind        (res_kind),
      .res_bounce      (res_bounce),
      .res_bounce_why  (res_bounce_why),
      .res_reply       (res_reply),
      .res_grant       (res_grant),
      .res_snoop       (res_snoop),
      .res_mem_rd      (res_mem_rd),
      .res_mem_wr      (res_mem_wr),
      .res_way_valid   (res_way_valid),
      .res_set         (res_set),
      .res_way         (res_way),
      .vc_valid        (vc_valid),
      .vc_sel          (vc_sel),
      .vc_line         (vc_line),
      .vc_state        (vc_state),
      .vc_shr          (vc_shr),
      .m_ecomp_valid   (m_ecomp_valid),
      .m_ecomp_tgt     (m_ecomp_tgt),
      .m_ecomp_txn     (m_ecomp_txn),
      .ecc_valid       (ecc_valid),
      .ecc_fatal       (ecc_fatal),
      .ecc_set         (ecc_set),
      .ecc_way         (ecc_way),
      .ecc_syndrome    (ecc_syndrome),
      .set_wait_now    (set_wait_now),
      .hist1_set_wait  (hist1_set_wait),
      .hist2_set_wait  (hist2_set_wait),
      .hist1_way_write (hist1_way_write),
      .hist1_claim     (hist1_claim),
      .hist1_plru_touch(hist1_plru_touch),
      .hist1_set       (hist1_set),
      .hist1_way       (hist1_way),
      .hist1_entry     (hist1_entry),
      .hist1_plru      (hist1_plru),
      .hist1_fix       (hist1_fix),
      .hist2_way_write (hist2_way_write),
      .hist2_claim     (hist2_claim),
      .hist2_plru_touch(hist2_plru_touch),
      .hist2_set       (hist2_set),
      .hist2_way       (hist2_way),
      .hist2_entry     (hist2_entry),
      .hist2_plru      (hist2_plru),
      .hist2_fix       (hist2_fix),
      .init_last       (init_last)
  );

  // FLUSH RESULTS
  assign rres_valid = d4_valid & (d4_kind == DOP_FLUSH);
  assign rres_set   = d4_set;
  assign rres_again = d4_flush_again;

  // DIRECTORY RAM
  mkh_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask)
  );

endmodule
