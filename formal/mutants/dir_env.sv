module dir_env #(
    parameter NUM_CA   = 8,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14
) (
    clk,
    rst,
    s_top_valid,
    s_top_kind,
    s_top_trk,
    s_top_opcode,
    s_top_line,
    s_top_agent,
    s_top_txn,
    s_aop_valid,
    s_aop_kind,
    s_aop_trk,
    s_aop_opcode,
    s_aop_line,
    s_aop_agent,
    s_aop_txn,
    bw_mask,
    vic_free,
    vic_resv_valid,
    vic_resv_trk,
    vic_live,
    vic_line,
    s_eop_valid,
    s_eop_line,
    s_rop_valid,
    s_rop_kind,
    s_rop_line
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_top_valid;
  input wire [DOP_W-1:0] s_top_kind;
  input wire [TRK_W-1:0] s_top_trk;
  input wire [REQ_OP_W-1:0] s_top_opcode;
  input wire [LINE_W-1:0] s_top_line;
  input wire [AGENT_W-1:0] s_top_agent;
  input wire [TXN_W-1:0] s_top_txn;
  input wire s_aop_valid;
  input wire [DOP_W-1:0] s_aop_kind;
  input wire [TRK_W-1:0] s_aop_trk;
  input wire [REQ_OP_W-1:0] s_aop_opcode;
  input wire [LINE_W-1:0] s_aop_line;
  input wire [AGENT_W-1:0] s_aop_agent;
  input wire [TXN_W-1:0] s_aop_txn;
  input wire [NUM_WAYS-1:0] bw_mask;
  input wire [NUM_VIC-1:0] vic_free;
  input wire [NUM_VIC-1:0] vic_resv_valid;
  input wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  input wire [NUM_VIC-1:0] vic_live;
  input wire [NUM_VIC*LINE_W-1:0] vic_line;
  input wire s_eop_valid;
  input wire [LINE_W-1:0] s_eop_line;
  input wire s_rop_valid;
  input wire [DOP_W-1:0] s_rop_kind;
  input wire [LINE_W-1:0] s_rop_line;

  // DIRECTORY
  wire init_done;
  wire s_top_ready;
  wire s_aop_ready;
  wire [SET_W-1:0] bw_set;
  wire [TRK_W-1:0] bw_trk;
  wire bw_held = 1'b0;
  wire bw_own_wait = 1'b0;
  wire cfg_overflow_mode = 1'b0;  // the proof covers counted overflow only
  wire m_djob_valid;
  wire [TRK_W-1:0] m_djob_trk;
  wire [SNP_OP_W-1:0] m_djob_opcode;
  wire [LINE_W-1:0] m_djob_line;
  wire [SJOB_MODE_W-1:0] m_djob_mode;
  wire [SHR_W-1:0] m_djob_list;
  wire m_djob_excl_valid;
  wire [AGENT_W-1:0] m_djob_excl;
  wire [AGENT_W-1:0] m_djob_fwd_id;
  wire [TXN_W-1:0] m_djob_fwd_txn;
  wire m_mrd_valid;
  wire [TRK_W-1:0] m_mrd_trk;
  wire [LINE_W-1:0] m_mrd_line;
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
  wire m_ecomp_valid;
  wire [AGENT_W-1:0] m_ecomp_tgt;
  wire [TXN_W-1:0] m_ecomp_txn;
  wire ecc_valid;
  wire ecc_fatal;
  wire [SET_W-1:0] ecc_set;
  wire [WAY_W-1:0] ecc_way;
  wire [ECC_W-1:0] ecc_syndrome;
  wire s_eop_ready;
  wire s_rop_ready;
  wire inj_taken;
  wire rres_valid;
  wire [SET_W-1:0] rres_set;
  wire rres_again;

  // no error injection
  wire inj_valid = 1'b0;
  wire [CODE_W-1:0] inj_mask = {CODE_W{1'b0}};

  mkh_dir #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) dut (.*);

  // RESET
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (rst);
  end

  // the RAS unit issues only scrub and flush ops
  always @(*) begin
    if (s_rop_valid) assume ((s_rop_kind == DOP_SCRUB) || (s_rop_kind == DOP_FLUSH));
  end

`ifdef PTR_SLOT
  // POINTER-MODE VICTIM LISTS A SHARER
  reg vc_any_slot;
  integer s;
  always @(*) begin
    vc_any_slot = 1'b0;
    for (s = 0; s < NUM_PTRS; s = s + 1) vc_any_slot = vc_any_slot | vc_shr[s*SLOT_W+SLOT_VALID_BIT];
  end

  always @(*) begin
    if (!first && vc_valid && vc_state == DIR_PTR) assert (vc_any_slot);
  end

  always @(*) begin
    if (!first) cover (vc_valid && vc_state == DIR_PTR);
  end
`endif

`ifdef REMOVE_RESULT
  // FIX-UP RESULTS ANSWER FIX-UP OPS
  // Every remove or clear result belongs to an op of the same kind accepted
  // 4 cycles before, from either source, and carries its tracker.
  wire top_fix = s_top_valid && s_top_ready
      && ((s_top_kind == DOP_REMOVE) || (s_top_kind == DOP_CLEAR));
  wire aop_fix = s_aop_valid && s_aop_ready
      && ((s_aop_kind == DOP_REMOVE) || (s_aop_kind == DOP_CLEAR));
  wire res_fix = res_valid && ((res_kind == DOP_REMOVE) || (res_kind == DOP_CLEAR));
  reg [3:0] fix_issued;
  reg [4*TRK_W-1:0] fix_trk;
  reg [4*DOP_W-1:0] fix_kind;

  always @(posedge clk) begin
    if (rst) fix_issued <= 4'b0000;
    else fix_issued <= {fix_issued[2:0], top_fix || aop_fix};
    fix_trk <= {fix_trk[3*TRK_W-1:0], top_fix ? s_top_trk : s_aop_trk};
    fix_kind <= {fix_kind[3*DOP_W-1:0], top_fix ? s_top_kind : s_aop_kind};
  end

  always @(*) begin
    if (!first) begin
      assert (res_fix == fix_issued[3]);
      if (fix_issued[3]) begin
        assert (res_trk == fix_trk[3*TRK_W+:TRK_W]);
        assert (res_kind == fix_kind[3*DOP_W+:DOP_W]);
      end
    end
  end
`endif

endmodule
