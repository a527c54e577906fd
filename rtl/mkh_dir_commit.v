// Directory D4: entry encode, row write, results and the write history.
// The shared include and parameter list carry values this unit does not use.
// verilator lint_off UNUSEDPARAM
module mkh_dir_commit #(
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
    d4_valid,
    d4_kind,
    d4_trk,
    d4_set,
    d4_agent,
    d4_txn,
    d4_bounce,
    d4_bounce_why,
    d4_reply,
    d4_grant,
    d4_snoop,
    d4_mem_rd,
    d4_mem_wr,
    d4_way_valid,
    d4_way,
    d4_way_write,
    d4_claim,
    d4_plru_touch,
    d4_entry,
    d4_plru,
    d4_fix,
    d4_code_row,
    d4_vc_valid,
    d4_vc_sel,
    d4_vc_line,
    d4_vc_state,
    d4_vc_shr,
    d4_ecc_valid,
    d4_ecc_fatal,
    d4_ecc_way,
    d4_ecc_syndrome,
    inj_valid,
    inj_mask,
    inj_taken,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    ram_wr_mask,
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
    set_wait_now,
    hist1_set_wait,
    hist2_set_wait,
    hist1_way_write,
    hist1_claim,
    hist1_plru_touch,
    hist1_set,
    hist1_way,
    hist1_entry,
    hist1_plru,
    hist1_fix,
    hist2_way_write,
    hist2_claim,
    hist2_plru_touch,
    hist2_set,
    hist2_way,
    hist2_entry,
    hist2_plru,
    hist2_fix,
    init_last
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // D4 registers
  input wire d4_valid;
  input wire [DOP_W-1:0] d4_kind;
  input wire [TRK_W-1:0] d4_trk;
  input wire [SET_W-1:0] d4_set;
  input wire [AGENT_W-1:0] d4_agent;
  input wire [TXN_W-1:0] d4_txn;
  input wire d4_bounce;
  input wire [BNC_W-1:0] d4_bounce_why;
  input wire [RPL_W-1:0] d4_reply;
  input wire [LST_W-1:0] d4_grant;
  input wire d4_snoop;
  input wire d4_mem_rd;
  input wire d4_mem_wr;
  input wire d4_way_valid;
  input wire [WAY_W-1:0] d4_way;
  input wire d4_way_write;
  input wire d4_claim;
  input wire d4_plru_touch;
  input wire [ENTRY_W-1:0] d4_entry;
  input wire [PLRU_W-1:0] d4_plru;
  input wire [NUM_WAYS-1:0] d4_fix;
  input wire [NUM_WAYS*CODE_W-1:0] d4_code_row;
  input wire d4_vc_valid;
  input wire [NUM_VIC-1:0] d4_vc_sel;
  input wire [LINE_W-1:0] d4_vc_line;
  input wire [STATE_W-1:0] d4_vc_state;
  input wire [SHR_W-1:0] d4_vc_shr;
  input wire d4_ecc_valid;
  input wire d4_ecc_fatal;
  input wire [WAY_W-1:0] d4_ecc_way;
  input wire [ECC_W-1:0] d4_ecc_syndrome;

  // error injection
  input wire inj_valid;
  input wire [CODE_W-1:0] inj_mask;
  output wire inj_taken;

  // RAM write
  output wire ram_wr_en;
  output wire [SET_W-1:0] ram_wr_addr;
  output wire [ROW_W-1:0] ram_wr_data;
  output wire [ROW_W-1:0] ram_wr_mask;

  // results to trackers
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

  // victim creation
  output wire vc_valid;
  output wire [NUM_VIC-1:0] vc_sel;
  output wire [LINE_W-1:0] vc_line;
  output wire [STATE_W-1:0] vc_state;
  output wire [SHR_W-1:0] vc_shr;

  // Evict completion
  output wire m_ecomp_valid;
  output wire [AGENT_W-1:0] m_ecomp_tgt;
  output wire [TXN_W-1:0] m_ecomp_txn;

  // ECC event
  output wire ecc_valid;
  output wire ecc_fatal;
  output wire [SET_W-1:0] ecc_set;
  output wire [WAY_W-1:0] ecc_way;
  output wire [ECC_W-1:0] ecc_syndrome;

  // lookups bounced for want of a way or a victim tracker, now in D4 and one and two
  // cycles ago
  output wire set_wait_now;
  output reg hist1_set_wait;
  output reg hist2_set_wait;

  // write history for the D2 patch
  output reg hist1_way_write;
  output reg hist1_claim;
  output reg hist1_plru_touch;
  output reg [SET_W-1:0] hist1_set;
  output reg [WAY_W-1:0] hist1_way;
  output reg [ENTRY_W-1:0] hist1_entry;
  output reg [PLRU_W-1:0] hist1_plru;
  output reg [NUM_WAYS-1:0] hist1_fix;
  output reg hist2_way_write;
  output reg hist2_claim;
  output reg hist2_plru_touch;
  output reg [SET_W-1:0] hist2_set;
  output reg [WAY_W-1:0] hist2_way;
  output reg [ENTRY_W-1:0] hist2_entry;
  output reg [PLRU_W-1:0] hist2_plru;
  output reg [NUM_WAYS-1:0] hist2_fix;
  output wire init_last;

  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  wire is_lookup = (d4_kind == DOP_LOOKUP);
  wire is_evict = (d4_kind == DOP_EVICT);
  wire is_remove = (d4_kind == DOP_REMOVE);
  wire is_clear = (d4_kind == DOP_CLEAR);
  wire is_init = (d4_kind == DOP_INIT);
  wire is_replace = (d4_kind == DOP_REPLACE);
  wire is_stash_pass = (d4_kind == DOP_STASH_CONFIRM) | (d4_kind == DOP_STASH_FREE);
  wire [SET_W-1:0] set = d4_set;

  // ENTRY ENCODE
  wire [ECC_W-1:0] new_check;

  mkh_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_enc (
      .data (d4_entry),
      .check(new_check)
  );

  // An armed injection flips bits of the stored word only. The forwarding window keeps the
  // clean entry, so only later reads of the RAM see the fault.
  assign inj_taken = d4_way_write & ~is_init & inj_valid;
  wire [CODE_W-1:0] new_code = {new_check, d4_entry} ^ (inj_taken ? inj_mask : {CODE_W{1'b0}});

  // ROW WRITE
  // Init writes the whole row as zeros, which is all ways invalid with a clean code.
  wire [ ROW_W-1:0] row_data;
  wire [ ROW_W-1:0] row_mask;
  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : gen_way
      localparam [WAY_W-1:0] WAY = way;
      wire written = d4_way_write & (d4_way == WAY);
      assign row_data[way*CODE_W+:CODE_W] = written ? new_code : d4_code_row[way*CODE_W+:CODE_W];
      assign row_mask[way*CODE_W+:CODE_W] = {CODE_W{written | d4_fix[way]}};
    end
  endgenerate
  assign row_data[ROW_PLRU_LSB+:PLRU_W] = d4_plru;
  assign row_mask[ROW_PLRU_LSB+:PLRU_W] = {PLRU_W{d4_plru_touch}};

  assign ram_wr_en = d4_valid & (is_init | d4_way_write | d4_plru_touch | (|d4_fix));
  assign ram_wr_addr = set;
  assign ram_wr_data = is_init ? {ROW_W{1'b0}} : row_data;
  assign ram_wr_mask = is_init ? {ROW_W{1'b1}} : row_mask;

  // TRACKER RESULT
  assign res_valid = d4_valid & (is_lookup | is_remove | is_clear | is_replace | is_stash_pass);
  assign res_trk = d4_trk;
  assign res_kind = d4_kind;
  assign res_bounce = d4_bounce;
  assign res_bounce_why = d4_bounce_why;
  assign res_reply = d4_reply;
  assign res_grant = d4_grant;
  assign res_snoop = d4_snoop;
  assign res_mem_rd = d4_mem_rd;
  assign res_mem_wr = d4_mem_wr;
  assign res_way_valid = d4_way_valid;
  assign res_set = set;
  assign res_way = d4_way;

  // VICTIM AND EVICT COMPLETION
  assign vc_valid = d4_vc_valid;
  assign vc_sel = d4_vc_sel;
  assign vc_line = d4_vc_line;
  assign vc_state = d4_vc_state;
  assign vc_shr = d4_vc_shr;

  assign m_ecomp_valid = d4_valid & is_evict;
  assign m_ecomp_tgt = d4_agent;
  assign m_ecomp_txn = d4_txn;

  // ECC EVENT
  assign ecc_valid = d4_ecc_valid;
  assign ecc_fatal = d4_ecc_fatal;
  assign ecc_set = set;
  assign ecc_way = d4_ecc_way;
  assign ecc_syndrome = d4_ecc_syndrome;

  // WRITE HISTORY
  assign set_wait_now = d4_valid & is_lookup & d4_bounce & (d4_bounce_why != BNC_VICTIM_MATCH);

  always @(posedge clk) begin
    if (rst) begin
      hist1_set_wait <= 1'b0;
      hist2_set_wait <= 1'b0;
      hist1_way_write <= 1'b0;
      hist1_claim <= 1'b0;
      hist1_plru_touch <= 1'b0;
      hist1_fix <= {NUM_WAYS{1'b0}};
      hist2_way_write <= 1'b0;
      hist2_claim <= 1'b0;
      hist2_plru_touch <= 1'b0;
      hist2_fix <= {NUM_WAYS{1'b0}};
    end else begin
      hist1_set_wait <= set_wait_now;
      hist2_set_wait <= hist1_set_wait;
      hist1_way_write <= d4_valid & d4_way_write;
      hist1_claim <= d4_valid & d4_claim;
      hist1_plru_touch <= d4_valid & d4_plru_touch;
      hist1_fix <= d4_valid ? d4_fix : {NUM_WAYS{1'b0}};
      hist2_way_write <= hist1_way_write;
      hist2_claim <= hist1_claim;
      hist2_plru_touch <= hist1_plru_touch;
      hist2_fix <= hist1_fix;
    end
  end

  always @(posedge clk) begin
    hist1_set   <= set;
    hist1_way   <= d4_way;
    hist1_entry <= d4_entry;
    hist1_plru  <= d4_plru;
    hist2_set   <= hist1_set;
    hist2_way   <= hist1_way;
    hist2_entry <= hist1_entry;
    hist2_plru  <= hist1_plru;
  end

  assign init_last = d4_valid & is_init & (set == LAST_SET);

endmodule
