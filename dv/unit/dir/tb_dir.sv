module tb_dir;
  parameter NUM_CA = 64;
  parameter NUM_IO = 16;
  parameter NUM_PTRS = 4;
  parameter NUM_TRK = 64;
  parameter NUM_SETS = 4096;
  parameter NUM_WAYS = 16;
  parameter MAX_RD = 48;
  `include "mkh_defs.vh"

  localparam NUM_SLOTS = NUM_SETS * NUM_WAYS;
  localparam LEVELS = $clog2(NUM_WAYS);
  localparam [SLICE_W-1:0] SLICE = 4'd5;

  // DUT PORTS
  reg clk = 1'b0;
  reg rst = 1'b1;
  wire init_done;
  reg s_top_valid = 1'b0;
  wire s_top_ready;
  reg [DOP_W-1:0] s_top_kind = '0;
  reg [TRK_W-1:0] s_top_trk = '0;
  reg [REQ_OP_W-1:0] s_top_opcode = '0;
  reg [LINE_W-1:0] s_top_line = '0;
  reg [AGENT_W-1:0] s_top_agent = '0;
  reg [TXN_W-1:0] s_top_txn = '0;
  reg s_aop_valid = 1'b0;
  wire s_aop_ready;
  reg [DOP_W-1:0] s_aop_kind = '0;
  reg [TRK_W-1:0] s_aop_trk = '0;
  reg [REQ_OP_W-1:0] s_aop_opcode = '0;
  reg [LINE_W-1:0] s_aop_line = '0;
  reg [AGENT_W-1:0] s_aop_agent = '0;
  reg [TXN_W-1:0] s_aop_txn = '0;
  wire [SET_W-1:0] bw_set;
  wire [NUM_WAYS-1:0] bw_mask;
  reg [NUM_VIC-1:0] vic_free = '1;
  reg [NUM_VIC-1:0] vic_resv_valid = '0;
  reg [NUM_VIC*TRK_W-1:0] vic_resv_trk = '0;
  reg [NUM_VIC-1:0] vic_live = '0;
  reg [NUM_VIC*LINE_W-1:0] vic_line = '0;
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
  reg overflow_mode = 1'b0;
  wire rres_valid;
  wire [SET_W-1:0] rres_set;
  wire rres_again;

  mkh_dir #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_top_valid      (s_top_valid),
      .s_top_ready      (s_top_ready),
      .s_top_kind       (s_top_kind),
      .s_top_trk        (s_top_trk),
      .s_top_opcode     (s_top_opcode),
      .s_top_line       (s_top_line),
      .s_top_agent      (s_top_agent),
      .s_top_txn        (s_top_txn),
      .s_aop_valid      (s_aop_valid),
      .s_aop_ready      (s_aop_ready),
      .s_aop_kind       (s_aop_kind),
      .s_aop_trk        (s_aop_trk),
      .s_aop_opcode     (s_aop_opcode),
      .s_aop_line       (s_aop_line),
      .s_aop_agent      (s_aop_agent),
      .s_aop_txn        (s_aop_txn),
      .s_rop_valid      (1'b0),
      .s_rop_ready      (),
      .s_rop_kind       (DOP_SCRUB),
      .s_rop_line       ({LINE_W{1'b0}}),
      .s_eop_valid      (1'b0),
      .s_eop_ready      (),
      .s_eop_line       ({LINE_W{1'b0}}),
      .bw_set           (bw_set),
      .bw_mask          (bw_mask),
      .bw_trk           (),
      .bw_held          (1'b0),
      .bw_own_wait      (1'b0),
      .cfg_overflow_mode(overflow_mode),
      .vic_free         (vic_free),
      .vic_resv_valid   (vic_resv_valid),
      .vic_resv_trk     (vic_resv_trk),
      .vic_live         (vic_live),
      .vic_line         (vic_line),
      .m_djob_valid     (m_djob_valid),
      .m_djob_trk       (m_djob_trk),
      .m_djob_opcode    (m_djob_opcode),
      .m_djob_line      (m_djob_line),
      .m_djob_mode      (m_djob_mode),
      .m_djob_list      (m_djob_list),
      .m_djob_excl_valid(m_djob_excl_valid),
      .m_djob_excl      (m_djob_excl),
      .m_djob_fwd_id    (m_djob_fwd_id),
      .m_djob_fwd_txn   (m_djob_fwd_txn),
      .m_mrd_valid      (m_mrd_valid),
      .m_mrd_trk        (m_mrd_trk),
      .m_mrd_line       (m_mrd_line),
      .res_valid        (res_valid),
      .res_trk          (res_trk),
      .res_kind         (res_kind),
      .res_bounce       (res_bounce),
      .res_bounce_why   (res_bounce_why),
      .res_reply        (res_reply),
      .res_grant        (res_grant),
      .res_snoop        (res_snoop),
      .res_mem_rd       (res_mem_rd),
      .res_mem_wr       (res_mem_wr),
      .res_way_valid    (res_way_valid),
      .res_set          (res_set),
      .res_way          (res_way),
      .vc_valid         (vc_valid),
      .vc_sel           (vc_sel),
      .vc_line          (vc_line),
      .vc_state         (vc_state),
      .vc_shr           (vc_shr),
      .m_ecomp_valid    (m_ecomp_valid),
      .m_ecomp_tgt      (m_ecomp_tgt),
      .m_ecomp_txn      (m_ecomp_txn),
      .ecc_valid        (ecc_valid),
      .ecc_fatal        (ecc_fatal),
      .ecc_set          (ecc_set),
      .ecc_way          (ecc_way),
      .ecc_syndrome     (ecc_syndrome),
      .inj_valid        (1'b0),
      .inj_mask         ({CODE_W{1'b0}}),
      .inj_taken        (),
      .rres_valid       (rres_valid),
      .rres_set         (rres_set),
      .rres_again       (rres_again)
  );

  // VICTIM ENGINE
  // Fed by the directory's victims, so each back-invalidation job can be checked against
  // the victim the model expects. The bench's own tracker side still drives the
  // directory's victim inputs.
  localparam [TRK_W-1:0] FIRST_VIC = NUM_REQ_TRK[TRK_W-1:0];
  reg [NUM_VIC-1:0] vjob_done = '0;
  reg [NUM_VIC-1:0] vcopy_done = '0;
  wire [NUM_VIC-1:0] vcopy_req;
  wire m_tjob_valid;
  wire [TRK_W-1:0] m_tjob_trk;
  wire [SNP_OP_W-1:0] m_tjob_opcode;
  wire [LINE_W-1:0] m_tjob_line;
  wire [SJOB_MODE_W-1:0] m_tjob_mode;
  wire [SHR_W-1:0] m_tjob_list;
  wire m_tjob_excl_valid;

  mkh_victim_eng #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_victims (
      .clk              (clk),
      .rst              (rst),
      .vc_valid         (vc_valid),
      .vc_sel           (vc_sel),
      .vc_line          (vc_line),
      .vc_state         (vc_state),
      .vc_shr           (vc_shr),
      .vc_link          (1'b0),
      .alloc_link       ({NUM_VIC{1'b0}}),
      .probe_line       ({LINE_W{1'b0}}),
      .probe_match      (),
      .snp_done         (vjob_done),
      .snp_sum_data     ({NUM_VIC{1'b0}}),
      .wr_done          ({NUM_VIC{1'b0}}),
      .dbuf_busy        ({NUM_VIC{1'b0}}),
      .amo_job_req      (vcopy_req),
      .amo_job_done     (vcopy_done),
      .m_tjob_valid     (m_tjob_valid),
      .m_tjob_ready     (1'b1),
      .m_tjob_trk       (m_tjob_trk),
      .m_tjob_opcode    (m_tjob_opcode),
      .m_tjob_line      (m_tjob_line),
      .m_tjob_mode      (m_tjob_mode),
      .m_tjob_list      (m_tjob_list),
      .m_tjob_excl_valid(m_tjob_excl_valid),
      .m_tjob_excl      (),
      .m_tjob_fwd_id    (),
      .m_tjob_fwd_txn   (),
      .mreq_req         (),
      .mreq_grant       ({NUM_VIC{1'b0}}),
      .mreq_held        ({NUM_VIC{1'b0}}),
      .vic_free         (),
      .vic_live         (),
      .vic_line         (),
      .vic_has_succ     (),
      .vic_done         ()
  );

  always #5 clk = ~clk;

  // RANDOM NUMBERS
  // A bench generator keeps runs equal in both simulators for one seed.
  longint unsigned rng_state = 64'h9e3779b97f4a7c15;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    rnd = (range == 0) ? 0 : int'(rng_state[47:16] % range);
  endfunction

  // OPS
  typedef struct {
    int id;
    bit top;
    logic [DOP_W-1:0] kind;
    logic [TRK_W-1:0] trk;
    logic [REQ_OP_W-1:0] opcode;
    logic [LINE_W-1:0] line;
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0] txn;
    bit mode;  // overflow mode at the op's D3
    longint not_before;
  } op_t;

  typedef struct {
    op_t op;
    longint accepted;
    logic [NUM_WAYS-1:0] bw;
  } flight_t;

  // outcome the model predicts for one op
  typedef struct {
    bit valid;
    int id;
    bit res;
    logic [DOP_W-1:0] kind;
    logic [REQ_OP_W-1:0] opcode;
    logic [LINE_W-1:0] line;
    logic [TRK_W-1:0] trk;
    bit bounce;
    logic [BNC_W-1:0] why;
    logic [RPL_W-1:0] reply;
    logic [LST_W-1:0] grant;
    bit snoop;
    bit mem_rd;
    bit mem_wr;
    bit way_valid;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    bit vc;
    logic [NUM_VIC-1:0] vc_sel;
    logic [LINE_W-1:0] vc_line;
    logic [STATE_W-1:0] vc_state;
    logic [SHR_W-1:0] vc_shr;
    bit ecomp;
    logic [AGENT_W-1:0] ecomp_tgt;
    logic [TXN_W-1:0] ecomp_txn;
    bit ecc;
    bit ecc_fatal;
    logic [WAY_W-1:0] ecc_way;
    logic [ECC_W-1:0] ecc_syndrome;
    bit claim;
    bit rres;
    bit rres_again;
    longint d4_cycle;
  } expect_t;

  op_t top_q[$];
  op_t aop_q[$];
  flight_t flight[$];
  expect_t outcome[int];
  expect_t d4_expect;
  int next_id = 0;

  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int bounces[3] = '{0, 0, 0};
  int victims = 0;
  int jobs = 0;
  int reads = 0;
  int ecc_events = 0;
  int counted_seen = 0;
  int coarse_seen = 0;
  int coarse_jobs = 0;
  int audits = 0;
  int flushes = 0;  // flush ops that took a way
  int victim_jobs = 0;
  int coarse_victim_jobs = 0;

  // back-invalidation job each victim tracker owes
  typedef struct {
    bit valid;
    int id;
    logic [SNP_OP_W-1:0] opcode;
    logic [SJOB_MODE_W-1:0] mode;
    logic [SHR_W-1:0] list;
    logic [LINE_W-1:0] line;
  } vjob_t;
  vjob_t vjob_owed[NUM_VIC];
  int coarse_flushes = 0;
  int stash_seen[3] = '{0, 0, 0};  // offers, confirms, frees
  int stash_evicts = 0;  // Evicts that found an offered entry

  // MODEL STATE, one entry per set and way
  logic [STATE_W-1:0] m_state[NUM_SLOTS];
  logic [TAG_W-1:0] m_tag[NUM_SLOTS];
  logic [SHR_W-1:0] m_shr[NUM_SLOTS];
  logic [PLRU_W-1:0] m_plru[NUM_SETS];
  int m_err[NUM_SLOTS];  // 0 none, 1 single, 2 double
  logic [ECC_W-1:0] m_err_syn[NUM_SLOTS];

  // claims by recent ops, by the cycle their result left D4
  typedef struct {
    longint d4_cycle;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } claim_t;
  claim_t recent_claims[$];

  // lookups bounced for want of a way or a victim tracker, which join their set's
  // queue, by the cycle their result left D4
  typedef struct {
    longint d4_cycle;
    logic [SET_W-1:0] set;
  } wait_t;
  wait_t recent_waits[$];

  // TRACKER SIDE
  typedef struct {
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    longint release_at;
  } lock_t;
  lock_t locks[$];
  logic [NUM_WAYS-1:0] lock_mask[NUM_SETS];

  // An offered line's way is held from the lookup's result to the pass's result. Until
  // the pass is seen, stimulus sends only Evicts and scrubs to the line, as the stash
  // tracker's line lock would.
  localparam longint OFFER_HOLD = -2;
  localparam int OFFER_LOOKUP = 1;  // lookup sent
  localparam int OFFER_OPEN = 2;  // entry offered, a pass may be sent
  localparam int OFFER_PASS = 3;  // pass sent
  int offer_state[logic [LINE_W-1:0]];
  logic [AGENT_W-1:0] offer_target[logic [LINE_W-1:0]];
  int stash_rate = 6;
  int atomic_rate = 3;
  assign bw_mask = lock_mask[bw_set];

  int lock_min = 4;
  int lock_span = 2;
  int vic_min = 3;
  int vic_span = 30;
  bit vic_auto = 1'b1;
  bit resv_random = 1'b0;
  longint vic_release_at[NUM_VIC];

  // tests change the victim trackers through the monitor, which owns them
  bit vic_set_req = 1'b0;
  logic [NUM_VIC-1:0] vic_set_live;
  logic [NUM_VIC-1:0] vic_set_free;
  logic [NUM_VIC-1:0] vic_set_resv;
  logic [TRK_W-1:0] vic_set_resv_trk;
  logic [SET_W-1:0] refresh_req[$];
  longint resv_release_at[NUM_VIC];

  // stimulus mix
  int top_rate = 0;
  int aop_rate = 0;
  int num_hot_sets = 3;
  int num_tags = 8;
  int num_agents = 10;
  bit read_heavy = 1'b0;
  logic [SET_W-1:0] hot_sets[8];

  // overflow mode of new ops, or a random one per op
  bit op_mode = 1'b0;
  bit mode_random = 1'b0;

  // HELPERS
  function automatic int slot_index(input logic [SET_W-1:0] set, input int way);
    slot_index = int'(set) * NUM_WAYS + way;
  endfunction

  function automatic logic [LINE_W-1:0] make_line(input int tag, input logic [SET_W-1:0] set);
    logic [LINE_W-1:0] line;
    line = '0;
    line[LINE_TAG_LSB+:TAG_W] = TAG_W'(tag);
    line[LINE_SET_LSB+:SET_W] = set;
    line[LINE_SLICE_LSB+:SLICE_W] = SLICE;
    make_line = line;
  endfunction

  function automatic logic [PTR_W-1:0] slot_ptr(input logic [SHR_W-1:0] shr, input int slot);
    slot_ptr = shr[slot*SLOT_W+:PTR_W];
  endfunction

  function automatic bit slot_used(input logic [SHR_W-1:0] shr, input int slot);
    slot_used = shr[slot*SLOT_W+SLOT_VALID_BIT];
  endfunction

  // agent listed by a pointer or owner entry
  function automatic bit listed(input logic [STATE_W-1:0] state, input logic [SHR_W-1:0] shr,
                                input logic [AGENT_W-1:0] agent);
    listed = 1'b0;
    if (int'(agent) < NUM_CA) begin
      if (state == DIR_PTR) begin
        for (int k = 0; k < NUM_PTRS; k++)
        if (slot_used(shr, k) && slot_ptr(shr, k) == agent[PTR_W-1:0]) listed = 1'b1;
      end else if (state == DIR_OWN) begin
        listed = slot_used(shr, 0) && slot_ptr(shr, 0) == agent[PTR_W-1:0];
      end
    end
  endfunction

  // COARSE GROUPS
  // Agent a lies in group a / GROUP_SIZE, and the vector sits above the count.
  function automatic logic [NUM_GROUPS-1:0] group_of(input int agent);
    group_of = '0;
    group_of[agent/GROUP_SIZE] = 1'b1;
  endfunction

  function automatic logic [NUM_GROUPS-1:0] shr_groups(input logic [SHR_W-1:0] shr);
    shr_groups = shr[SHR_GROUP_LSB+:NUM_GROUPS];
  endfunction

  // SHARER MODEL
  // Counted and coarse entries have no membership, so every add counts.
  task automatic model_add(inout logic [STATE_W-1:0] state, inout logic [SHR_W-1:0] shr,
                           input logic [AGENT_W-1:0] agent, input bit mode);
    int free_slot;
    logic [CNT_W-1:0] count;
    logic [NUM_GROUPS-1:0] groups;
    if (state == DIR_CNT || state == DIR_COARSE) begin
      count = shr[CNT_W-1:0];
      if (int'(count) < NUM_CA) shr[CNT_W-1:0] = count + 1'b1;
      if (state == DIR_COARSE) shr[SHR_GROUP_LSB+:NUM_GROUPS] = shr_groups(shr) | group_of(int'(agent));
    end else if (!listed(state, shr, agent)) begin
      if (state == DIR_OWN) shr = {{(SHR_W - SLOT_W) {1'b0}}, shr[SLOT_W-1:0]};
      free_slot = -1;
      for (int k = NUM_PTRS - 1; k >= 0; k--) if (!slot_used(shr, k)) free_slot = k;
      if (free_slot < 0) begin
        groups = group_of(int'(agent));
        for (int k = 0; k < NUM_PTRS; k++) groups |= group_of(int'(slot_ptr(shr, k)));
        state = mode ? DIR_COARSE : DIR_CNT;
        shr = '0;
        shr[CNT_W-1:0] = CNT_W'(NUM_PTRS + 1);
        if (mode) shr[SHR_GROUP_LSB+:NUM_GROUPS] = groups;
      end else begin
        state = DIR_PTR;
        shr[free_slot*SLOT_W+:SLOT_W] = {1'b1, agent[PTR_W-1:0]};
      end
    end
  endtask

  task automatic model_remove(inout logic [STATE_W-1:0] state, inout logic [SHR_W-1:0] shr,
                              input logic [AGENT_W-1:0] agent);
    bit any_left;
    if (state == DIR_CNT || state == DIR_COARSE) begin
      if (shr[CNT_W-1:0] <= 1) begin
        state = DIR_INV;
        shr   = '0;
      end else begin
        shr[CNT_W-1:0] = shr[CNT_W-1:0] - 1'b1;
      end
    end else if (state == DIR_OWN) begin
      if (listed(state, shr, agent)) begin
        state = DIR_INV;
        shr   = '0;
      end
    end else if (state == DIR_PTR && listed(state, shr, agent)) begin
      any_left = 1'b0;
      for (int k = 0; k < NUM_PTRS; k++) begin
        if (slot_used(shr, k) && slot_ptr(shr, k) == agent[PTR_W-1:0]) shr[k*SLOT_W+:SLOT_W] = '0;
        else if (slot_used(shr, k)) any_left = 1'b1;
      end
      if (!any_left) begin
        state = DIR_INV;
        shr   = '0;
      end
    end
  endtask

  // snoop targets of an entry with the requester left out
  function automatic logic [SHR_W-1:0] model_targets(input logic [STATE_W-1:0] state,
                                                     input logic [SHR_W-1:0] shr,
                                                     input logic [AGENT_W-1:0] agent);
    logic [SHR_W-1:0] list;
    list = '0;
    if (state == DIR_PTR) begin
      for (int k = 0; k < NUM_PTRS; k++)
      if (slot_used(shr, k) && !(int'(agent) < NUM_CA && slot_ptr(shr, k) == agent[PTR_W-1:0]))
        list[k*SLOT_W+:SLOT_W] = shr[k*SLOT_W+:SLOT_W];
    end else if (state == DIR_OWN) begin
      if (!(int'(agent) < NUM_CA && slot_ptr(shr, 0) == agent[PTR_W-1:0]))
        list[SLOT_W-1:0] = shr[SLOT_W-1:0];
    end else if (state == DIR_COARSE) begin
      list[NUM_GROUPS-1:0] = shr_groups(shr);
    end
    model_targets = list;
  endfunction

  function automatic logic [SJOB_MODE_W-1:0] many_mode(input logic [STATE_W-1:0] state);
    many_mode = (state == DIR_CNT) ? SJOB_BCAST : (state == DIR_COARSE) ? SJOB_COARSE : SJOB_LIST;
  endfunction

  // PLRU MODEL
  function automatic int plru_pick(input logic [PLRU_W-1:0] bits, input logic [NUM_WAYS-1:0] avail);
    int node;
    int low;
    int size;
    bit left_avail;
    bit right_avail;
    node = 0;
    low  = 0;
    size = NUM_WAYS;
    while (size > 1) begin
      left_avail  = 1'b0;
      right_avail = 1'b0;
      for (int w = low; w < low + size / 2; w++) if (avail[w]) left_avail = 1'b1;
      for (int w = low + size / 2; w < low + size; w++) if (avail[w]) right_avail = 1'b1;
      if ((bits[node] && right_avail) || !left_avail) begin
        low  = low + size / 2;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
      size = size / 2;
    end
    plru_pick = low;
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits, input int way);
    int node;
    int low;
    int size;
    node = 0;
    low  = 0;
    size = NUM_WAYS;
    while (size > 1) begin
      if (way >= low + size / 2) begin
        bits[node] = 1'b0;
        low = low + size / 2;
        node = 2 * node + 2;
      end else begin
        bits[node] = 1'b1;
        node = 2 * node + 1;
      end
      size = size / 2;
    end
    plru_touch = bits;
  endfunction

  // ECC MODEL
  // Hamming position of a codeword bit: data bits skip powers of two, check bit j sits at 2^j.
  function automatic int code_pos(input int bit_index);
    int seen;
    code_pos = 0;
    if (bit_index < ENTRY_W) begin
      seen = 0;
      for (int pos = 3; pos < 512; pos++) begin
        if ((pos & (pos - 1)) != 0) begin
          if (seen == bit_index) code_pos = pos;
          seen++;
        end
      end
    end else if (bit_index < ENTRY_W + ECC_R) begin
      code_pos = 1 << (bit_index - ENTRY_W);
    end
  endfunction

  // CHECKING
  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // the model applied to one op in its D3 cycle
  task automatic model_step(input flight_t f, output expect_t e, output bit job,
                            output logic [SNP_OP_W-1:0] job_op,
                            output logic [SJOB_MODE_W-1:0] job_mode,
                            output logic [SHR_W-1:0] job_list, output bit job_excl, output bit mrd);
    op_t op;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    int hit_way;
    int free_way;
    int way;
    int report_way;
    bit report_fatal;
    logic [NUM_WAYS-1:0] busy;
    logic [NUM_VIC-1:0] usable;
    bit victim_match;
    bit need_alloc;
    bit need_victim;
    bit set_held;
    bit change;
    bit is_rs, is_ru, is_up, is_wb, is_ro, is_wp, is_ws, is_at;
    bit is_pass;
    bit member;
    logic [STATE_W-1:0] state;
    logic [SHR_W-1:0] shr;
    logic [STATE_W-1:0] new_state;
    logic [SHR_W-1:0] new_shr;
    logic [SHR_W-1:0] targets;
    bit many;
    int flush_way;
    int flush_count;
    bit flush_busy;
    int idx;

    op = f.op;
    e = '{default: 0};
    e.valid = 1'b1;
    e.id = op.id;
    e.kind = op.kind;
    e.opcode = op.opcode;
    e.line = op.line;
    e.trk = op.trk;
    e.d4_cycle = f.accepted + 4;
    job = 1'b0;
    job_op = SNP_INV;
    job_mode = SJOB_LIST;
    job_list = '0;
    job_excl = 1'b0;
    mrd = 1'b0;
    set = op.line[LINE_SET_LSB+:SET_W];
    tag = op.line[LINE_TAG_LSB+:TAG_W];
    e.set = set;

    // uncorrectable ways read as invalid
    report_way = -1;
    report_fatal = 1'b0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      idx = slot_index(set, w);
      if (m_err[idx] == 2) begin
        m_state[idx] = DIR_INV;
        m_tag[idx]   = '0;
        m_shr[idx]   = '0;
      end
    end
    for (int w = NUM_WAYS - 1; w >= 0; w--)
      if (m_err[slot_index(set, w)] == 2) begin
        report_way   = w;
        report_fatal = 1'b1;
      end
    if (!report_fatal)
      for (int w = NUM_WAYS - 1; w >= 0; w--) if (m_err[slot_index(set, w)] != 0) report_way = w;

    // lookup and free ways
    hit_way  = -1;
    free_way = -1;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      idx = slot_index(set, w);
      if (m_state[idx] != DIR_INV && m_tag[idx] == tag) begin
        if (hit_way >= 0) fail($sformatf("model holds two entries for line %h", op.line));
        hit_way = w;
      end
      if (m_state[idx] == DIR_INV) free_way = w;
    end
    state = (hit_way >= 0) ? m_state[slot_index(set, hit_way)] : DIR_INV;
    shr   = (hit_way >= 0) ? m_shr[slot_index(set, hit_way)] : '0;

    // ways held by trackers: the mask read in D1 and claims made since
    busy  = f.bw;
    foreach (recent_claims[i])
      if (recent_claims[i].set == set && recent_claims[i].d4_cycle >= f.accepted + 1 &&
        recent_claims[i].d4_cycle <= f.accepted + 3)
        busy[recent_claims[i].way] = 1'b1;

    // victim trackers as seen in D3, less the one the op in D4 takes
    victim_match = 1'b0;
    for (int v = 0; v < NUM_VIC; v++) begin
      usable[v] = vic_free[v] && (!vic_resv_valid[v] || vic_resv_trk[v*TRK_W+:TRK_W] == op.trk);
      if (d4_expect.valid && d4_expect.d4_cycle == f.accepted + 3 && d4_expect.vc &&
          d4_expect.vc_sel[v])
        usable[v] = 1'b0;
      if (vic_live[v] && vic_line[v*LINE_W+:LINE_W] == op.line) victim_match = 1'b1;
    end
    if (d4_expect.valid && d4_expect.d4_cycle == f.accepted + 3 && d4_expect.vc &&
        d4_expect.vc_line == op.line)
      victim_match = 1'b1;

    is_rs = op.opcode == REQ_READ_SHARED;
    is_ru = op.opcode == REQ_READ_UNIQUE;
    is_up = op.opcode == REQ_UPGRADE;
    is_wb = op.opcode == REQ_WRITE_BACK;
    is_ro = op.opcode == REQ_READ_ONCE;
    is_wp = op.opcode == REQ_WRITE_PARTIAL;
    is_ws = op.opcode == REQ_WRITE_STASH;
    is_at = op.opcode == REQ_ATOMIC_ALU || op.opcode == REQ_ATOMIC_CAS;
    is_pass = op.kind == DOP_STASH_CONFIRM || op.kind == DOP_STASH_FREE;
    member = listed(state, shr, op.agent);
    targets = model_targets(state, shr, op.agent);
    many = state == DIR_CNT || state == DIR_COARSE;

    need_alloc = op.kind == DOP_LOOKUP && hit_way < 0 && (is_rs || is_ru || is_up || is_ws || is_at);
    if (state == DIR_STASH) begin
      if (op.kind == DOP_LOOKUP || op.kind == DOP_REMOVE || op.kind == DOP_CLEAR)
        fail($sformatf("bench sent op %0d of kind %0d to an offered line", op.id, op.kind));
      if (op.kind == DOP_EVICT) stash_evicts++;
    end
    need_victim = need_alloc && free_way < 0;
    way = (hit_way >= 0) ? hit_way : (free_way >= 0) ? free_way : plru_pick(m_plru[set], ~busy);

    // A join to the set's queue by an op up to three stages ahead, which the tracker
    // side has not seen yet, holds the set for every lookup that would claim a way.
    // The testbench's tracker side reports no queue, so that is the only hold.
    set_held = 1'b0;
    foreach (recent_waits[i])
      if (recent_waits[i].set == set && recent_waits[i].d4_cycle >= f.accepted &&
          recent_waits[i].d4_cycle <= f.accepted + 3)
        set_held = 1'b1;

    // bounce
    if (op.kind == DOP_LOOKUP) begin
      if (victim_match) begin
        e.bounce = 1'b1;
        e.why = BNC_VICTIM_MATCH;
      end else if ((need_victim && busy == '1) || (set_held && (hit_way >= 0 || need_alloc))) begin
        e.bounce = 1'b1;
        e.why = BNC_SET_BUSY;
      end else if (need_victim && usable == '0) begin
        e.bounce = 1'b1;
        e.why = BNC_NO_VICTIM;
      end
    end

    // action table
    new_state = state;
    new_shr   = shr;
    e.reply   = RPL_NONE;
    e.grant   = LST_I;
    if (op.kind == DOP_LOOKUP && !e.bounce) begin
      if (state == DIR_HOME && (is_rs || is_ru || is_up)) begin
        // recall from the home buffer, the requester becomes owner
        new_state = DIR_OWN;
        new_shr = '0;
        new_shr[SLOT_W-1:0] = {1'b1, op.agent[PTR_W-1:0]};
        e.reply = RPL_RECALL;
        e.grant = is_rs ? LST_E : LST_M;
      end else if (state == DIR_HOME && (is_ro || is_wp || is_ws)) begin
        e.reply = RPL_RECALL;
      end else if (state == DIR_HOME && is_at) begin
        e.reply = RPL_AMO_HIT;
      end else if (is_at) begin
        new_state = DIR_HOME;
        new_shr = '0;
        e.reply = RPL_AMO_FILL;
        job = many || targets != '0;
        job_mode = many_mode(state);
        job_list = targets;
        if (state == DIR_OWN) begin
          job_op = SNP_INV_DATA;
          mrd = !job;
        end else mrd = 1'b1;
      end else if (is_ws) begin
        // every holder is snooped, the target too, and the target is written as the
        // owner to be; no memory access
        targets = model_targets(state, shr, AGENT_W'(NUM_CA));
        new_state = DIR_STASH;
        new_shr = '0;
        new_shr[SLOT_W-1:0] = {1'b1, op.agent[PTR_W-1:0]};
        e.reply = RPL_COMP;
        job = many || targets != '0;
        job_mode = many_mode(state);
        job_list = targets;
        if (state == DIR_OWN) job_op = SNP_INV_DATA;
      end else if (is_rs) begin
        if (state == DIR_INV) begin
          new_state = DIR_OWN;
          new_shr = '0;
          new_shr[SLOT_W-1:0] = {1'b1, op.agent[PTR_W-1:0]};
          mrd = 1'b1;
          e.reply = RPL_COMP_DATA;
          e.grant = LST_E;
        end else if (state == DIR_PTR || many) begin
          model_add(new_state, new_shr, op.agent, op.mode);
          mrd = 1'b1;
          e.reply = RPL_COMP_DATA;
          e.grant = LST_S;
        end else if (state == DIR_OWN && !member) begin
          model_add(new_state, new_shr, op.agent, op.mode);
          job = 1'b1;
          job_op = SNP_FWD_SHARED;
          job_list = targets;
          e.reply = RPL_FWD;
          e.grant = LST_S;
        end else begin
          mrd = 1'b1;
          e.reply = RPL_COMP_DATA;
          e.grant = LST_S;
        end
      end else if (is_ru || is_up) begin
        e.grant = LST_E;
        if (state == DIR_PTR || many || state == DIR_INV || (state == DIR_OWN && !member)) begin
          new_state = DIR_OWN;
          new_shr = '0;
          new_shr[SLOT_W-1:0] = {1'b1, op.agent[PTR_W-1:0]};
        end
        if (state == DIR_INV) begin
          mrd = 1'b1;
          e.reply = RPL_COMP_DATA;
        end else if (state == DIR_PTR) begin
          job = targets != '0;
          job_list = targets;
          if (is_up && member) e.reply = RPL_COMP;
          else begin
            mrd = 1'b1;
            e.reply = RPL_COMP_DATA;
          end
        end else if (many) begin
          // an Upgrade on a coarse entry is served as ReadUnique, as on a counted one
          job = 1'b1;
          job_mode = many_mode(state);
          job_list = targets;
          job_excl = int'(op.agent) < NUM_CA;
          mrd = 1'b1;
          e.reply = RPL_COMP_DATA;
        end else if (state == DIR_OWN && !member) begin
          job = 1'b1;
          job_op = SNP_FWD_UNIQUE;
          job_list = targets;
          e.reply = RPL_FWD;
        end else begin
          mrd = 1'b1;
          e.reply = RPL_COMP_DATA;
        end
      end else if (is_wb) begin
        if (state == DIR_OWN && member) begin
          new_state = DIR_INV;
          new_shr   = '0;
          e.mem_wr  = 1'b1;
          e.reply   = RPL_COMP_DBID;
        end else e.reply = RPL_COMP;
      end else if (is_ro) begin
        if (state == DIR_OWN && !member) begin
          job = 1'b1;
          job_op = SNP_FWD_ONCE;
          job_list = targets;
          e.reply = RPL_FWD;
        end else begin
          mrd = 1'b1;
          e.reply = RPL_COMP_DATA;
        end
      end else if (is_wp) begin
        e.mem_wr = 1'b1;
        e.reply  = RPL_COMP;
        if (state == DIR_PTR || many || state == DIR_OWN) begin
          new_state = DIR_INV;
          new_shr = '0;
          job = many || targets != '0;
          job_mode = many_mode(state);
          job_list = targets;
          if (state == DIR_OWN) job_op = SNP_INV_DATA;
        end
      end
    end else if ((op.kind == DOP_EVICT && !victim_match) || op.kind == DOP_REMOVE) begin
      if (hit_way >= 0) model_remove(new_state, new_shr, op.agent);
    end else if (op.kind == DOP_CLEAR) begin
      if (hit_way >= 0) begin
        new_state = DIR_INV;
        new_shr   = '0;
      end
    end else if (is_pass && hit_way >= 0 && state == DIR_STASH) begin
      if (op.kind == DOP_STASH_CONFIRM) begin
        new_state = DIR_OWN;
        new_shr = '0;
        new_shr[SLOT_W-1:0] = {1'b1, op.agent[PTR_W-1:0]};
      end else begin
        new_state = DIR_INV;
        new_shr   = '0;
      end
    end
    if (job_mode == SJOB_BCAST) job_list = '0;

    // results
    e.res = op.kind == DOP_LOOKUP || op.kind == DOP_REMOVE || op.kind == DOP_CLEAR || is_pass;
    e.snoop = job;
    e.mem_rd = mrd;
    e.claim = op.kind == DOP_LOOKUP && !e.bounce && (hit_way >= 0 || need_alloc);
    e.way_valid = e.claim || ((op.kind == DOP_REMOVE || op.kind == DOP_CLEAR) && hit_way >= 0) ||
        (is_pass && hit_way >= 0 && state == DIR_STASH);
    e.way = WAY_W'(way);
    e.ecomp = op.kind == DOP_EVICT;
    e.ecomp_tgt = op.agent;
    e.ecomp_txn = op.txn;

    // A flush takes the lowest valid way that no tracker holds and writes it invalid, and
    // asks again while another valid way is left or no victim tracker was usable.
    flush_way = -1;
    flush_count = 0;
    flush_busy = 1'b0;
    if (op.kind == DOP_FLUSH) begin
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        idx = slot_index(set, w);
        if (m_state[idx] != DIR_INV && !busy[w]) begin
          flush_way = w;
          flush_count++;
        end
        if (m_state[idx] != DIR_INV && busy[w]) flush_busy = 1'b1;
      end
      e.rres = 1'b1;
      e.rres_again = flush_count > 1 || flush_busy || (flush_way >= 0 && usable == '0);
      if (usable == '0) flush_way = -1;
    end

    if (!e.bounce) begin
      // flushed way
      if (flush_way >= 0) begin
        idx = slot_index(set, flush_way);
        e.vc = 1'b1;
        e.vc_sel = usable[0] ? 2'b01 : 2'b10;
        e.vc_line = make_line(int'(m_tag[idx]), set);
        e.vc_state = m_state[idx];
        e.vc_shr = m_shr[idx];
        flushes++;
        if (m_state[idx] == DIR_COARSE) coarse_flushes++;
        m_state[idx] = DIR_INV;
        m_tag[idx] = '0;
        m_shr[idx] = '0;
      end

      // victim out of the chosen way
      if (need_victim) begin
        idx = slot_index(set, way);
        e.vc = 1'b1;
        e.vc_sel = usable[0] ? 2'b01 : 2'b10;
        e.vc_line = make_line(int'(m_tag[idx]), set);
        e.vc_state = m_state[idx];
        e.vc_shr = m_shr[idx];
      end

      // ECC report and repair of the whole row
      if (report_way >= 0) begin
        e.ecc = 1'b1;
        e.ecc_fatal = report_fatal;
        e.ecc_way = WAY_W'(report_way);
        e.ecc_syndrome = m_err_syn[slot_index(set, report_way)];
      end
      for (int w = 0; w < NUM_WAYS; w++) m_err[slot_index(set, w)] = 0;

      // new entry and PLRU
      if (op.kind != DOP_FLUSH && (hit_way >= 0 || need_alloc)) begin
        idx = slot_index(set, way);
        m_state[idx] = new_state;
        m_shr[idx] = (new_state == DIR_INV) ? '0 : new_shr;
        m_tag[idx] = (new_state == DIR_INV) ? '0 : tag;
        if (new_state == DIR_CNT) counted_seen++;
        if (new_state == DIR_COARSE) coarse_seen++;
      end
      if (e.claim) begin
        m_plru[set] = plru_touch(m_plru[set], way);
        recent_claims.push_back('{f.accepted + 4, set, WAY_W'(way)});
      end
    end
    if (op.kind == DOP_LOOKUP && e.bounce && e.why != BNC_VICTIM_MATCH)
      recent_waits.push_back('{f.accepted + 4, set});
    while (recent_claims.size() > 0 && recent_claims[0].d4_cycle + 8 < cycle)
      void'(recent_claims.pop_front());
    while (recent_waits.size() > 0 && recent_waits[0].d4_cycle + 8 < cycle)
      void'(recent_waits.pop_front());
  endtask

  // MONITOR AND TRACKER SIDE
  logic [SNP_OP_W-1:0] seen_job_op[int];
  bit seen_job_bcast[int];
  logic [SJOB_MODE_W-1:0] seen_job_mode[int];
  logic [SHR_W-1:0] seen_job_list[int];
  bit seen_job_excl[int];
  flight_t d3_flight;
  bit d3_have;
  expect_t e_now;
  bit e_job;
  logic [SNP_OP_W-1:0] e_job_op;
  logic [SJOB_MODE_W-1:0] e_job_mode;
  logic [SHR_W-1:0] e_job_list;
  bit e_job_excl;
  bit e_mrd;

  always @(posedge clk) begin
    if (!rst && init_done) begin
      // ACCEPT
      if (s_top_valid && s_top_ready) begin
        flight.push_back('{top_q[0], cycle, '0});
        void'(top_q.pop_front());
      end else if (s_aop_valid && s_aop_ready) begin
        flight.push_back('{aop_q[0], cycle, '0});
        void'(aop_q.pop_front());
      end

      // D1 busy query
      foreach (flight[i]) begin
        if (flight[i].accepted == cycle - 1) begin
          if (bw_set !== flight[i].op.line[LINE_SET_LSB+:SET_W])
            fail($sformatf(
                 "bw_set %0d, op %0d is on set %0d",
                 bw_set,
                 flight[i].op.id,
                 flight[i].op.line[LINE_SET_LSB+:SET_W]
                 ));
          flight[i].bw = bw_mask;
        end
      end

      // D4 CHECKS
      if (d4_expect.valid && d4_expect.d4_cycle == cycle) begin
        check_d4(d4_expect);
        outcome[d4_expect.id] = d4_expect;
        apply_tracker_side(d4_expect);
      end else begin
        if (res_valid !== 1'b0) fail("res_valid with no op in D4");
        if (vc_valid !== 1'b0) fail("vc_valid with no op in D4");
        if (m_ecomp_valid !== 1'b0) fail("m_ecomp_valid with no op in D4");
        if (rres_valid !== 1'b0) fail("rres_valid with no op in D4");
        if (ecc_valid !== 1'b0) fail("ecc_valid with no op in D4");
      end

      // D3 MODEL STEP AND CHECKS
      d3_have = 1'b0;
      while (flight.size() > 0 && flight[0].accepted <= cycle - 3) begin
        if (flight[0].accepted == cycle - 3) begin
          d3_flight = flight[0];
          d3_have   = 1'b1;
        end
        void'(flight.pop_front());
      end
      if (d3_have) begin
        if (overflow_mode !== d3_flight.op.mode)
          fail($sformatf("bench drove mode %b in the D3 cycle of op %0d", overflow_mode,
                         d3_flight.op.id));
        model_step(d3_flight, e_now, e_job, e_job_op, e_job_mode, e_job_list, e_job_excl, e_mrd);
        check_d3(d3_flight.op, e_job, e_job_op, e_job_mode, e_job_list, e_job_excl, e_mrd);
        d4_expect <= e_now;
      end else begin
        if (m_djob_valid !== 1'b0) fail("m_djob_valid with no op in D3");
        if (m_mrd_valid !== 1'b0) fail("m_mrd_valid with no op in D3");
        d4_expect.valid <= 1'b0;
      end

      // the mode input follows the op that reaches D3 next cycle
      foreach (flight[i]) if (flight[i].accepted == cycle - 2) overflow_mode <= flight[i].op.mode;

      release_tracker_side();
      if (vic_set_req) begin
        vic_live <= vic_set_live;
        vic_free <= vic_set_free;
        vic_resv_valid <= vic_set_resv;
        vic_resv_trk <= {NUM_VIC{vic_set_resv_trk}};
        vic_set_req = 1'b0;
      end
      while (refresh_req.size() > 0) refresh_mask(refresh_req.pop_front());
      drive();
    end
    cycle <= cycle + 1;
  end

  task automatic check_d3(input op_t op, input bit job, input logic [SNP_OP_W-1:0] job_op,
                          input logic [SJOB_MODE_W-1:0] job_mode, input logic [SHR_W-1:0] job_list,
                          input bit job_excl, input bit mrd);
    checked++;
    if (m_djob_valid === 1'b1) begin
      seen_job_op[op.id] = m_djob_opcode;
      seen_job_bcast[op.id] = m_djob_mode == SJOB_BCAST;
      seen_job_mode[op.id] = m_djob_mode;
      seen_job_list[op.id] = m_djob_list;
      seen_job_excl[op.id] = m_djob_excl_valid;
    end
    if (m_djob_valid !== job)
      fail($sformatf("op %0d: m_djob_valid %b, model %b", op.id, m_djob_valid, job));
    else if (job) begin
      jobs++;
      if (m_djob_trk !== op.trk || m_djob_line !== op.line)
        fail($sformatf("op %0d: snoop job names the wrong op", op.id));
      // only forward snoops name the requester; the others carry zero
      if (job_op == SNP_FWD_SHARED || job_op == SNP_FWD_UNIQUE || job_op == SNP_FWD_ONCE) begin
        if (m_djob_fwd_id !== op.agent || m_djob_fwd_txn !== op.txn)
          fail($sformatf("op %0d: forward snoop names the wrong requester", op.id));
      end else if (m_djob_fwd_id !== '0 || m_djob_fwd_txn !== '0)
        fail($sformatf("op %0d: non-forward snoop carries requester fields", op.id));
      if (m_djob_opcode !== job_op)
        fail($sformatf("op %0d: snoop opcode %0d, model %0d", op.id, m_djob_opcode, job_op));
      if (job_mode == SJOB_COARSE) coarse_jobs++;
      if (m_djob_mode !== job_mode)
        fail($sformatf("op %0d: snoop mode %0d, model %0d", op.id, m_djob_mode, job_mode));
      if (job_mode != SJOB_BCAST && m_djob_list !== job_list)
        fail($sformatf("op %0d: snoop list %h, model %h", op.id, m_djob_list, job_list));
      if (m_djob_excl_valid !== job_excl)
        fail($sformatf("op %0d: exclusion %b, model %b", op.id, m_djob_excl_valid, job_excl));
      else if (job_excl && m_djob_excl !== op.agent)
        fail($sformatf("op %0d: excluded agent %0d", op.id, m_djob_excl));
    end
    if (m_mrd_valid !== mrd)
      fail($sformatf("op %0d: m_mrd_valid %b, model %b", op.id, m_mrd_valid, mrd));
    else if (mrd) begin
      reads++;
      if (m_mrd_trk !== op.trk || m_mrd_line !== op.line)
        fail($sformatf("op %0d: memory read names the wrong op", op.id));
    end
  endtask

  task automatic check_d4(input expect_t e);
    checked++;
    if (res_valid !== e.res)
      fail($sformatf("op %0d: res_valid %b, model %b", e.id, res_valid, e.res));
    else if (e.res) begin
      if (res_trk !== e.trk || res_kind !== e.kind)
        fail($sformatf("op %0d: result for trk %0d kind %0d", e.id, res_trk, res_kind));
      if (res_bounce !== e.bounce || (e.bounce && res_bounce_why !== e.why))
        fail($sformatf(
             "op %0d: bounce %b why %0d, model %b why %0d",
             e.id,
             res_bounce,
             res_bounce_why,
             e.bounce,
             e.why
             ));
      if (res_reply !== e.reply || res_grant !== e.grant)
        fail($sformatf(
             "op %0d: reply %0d grant %0d, model %0d %0d",
             e.id,
             res_reply,
             res_grant,
             e.reply,
             e.grant
             ));
      if (res_snoop !== e.snoop || res_mem_rd !== e.mem_rd || res_mem_wr !== e.mem_wr)
        fail($sformatf(
             "op %0d: snoop/rd/wr %b%b%b, model %b%b%b",
             e.id,
             res_snoop,
             res_mem_rd,
             res_mem_wr,
             e.snoop,
             e.mem_rd,
             e.mem_wr
             ));
      if (res_set !== e.set) fail($sformatf("op %0d: res_set %0d", e.id, res_set));
      if (res_way_valid !== e.way_valid || (e.way_valid && res_way !== e.way))
        fail($sformatf(
             "op %0d: way %b/%0d, model %b/%0d", e.id, res_way_valid, res_way, e.way_valid, e.way));
      if (e.bounce) bounces[e.why]++;
      if (e.kind == DOP_LOOKUP && e.opcode == REQ_WRITE_STASH && !e.bounce) stash_seen[0]++;
      if (e.kind == DOP_STASH_CONFIRM && e.way_valid) stash_seen[1]++;
      if (e.kind == DOP_STASH_FREE && e.way_valid) stash_seen[2]++;
    end
    if (vc_valid !== e.vc) fail($sformatf("op %0d: vc_valid %b, model %b", e.id, vc_valid, e.vc));
    else if (e.vc) begin
      victims++;
      owe_victim_job(e);
      if (vc_sel !== e.vc_sel || vc_line !== e.vc_line || vc_state !== e.vc_state ||
          vc_shr !== e.vc_shr)
        fail($sformatf(
             "op %0d: victim %b %h %0d %h, model %b %h %0d %h",
             e.id,
             vc_sel,
             vc_line,
             vc_state,
             vc_shr,
             e.vc_sel,
             e.vc_line,
             e.vc_state,
             e.vc_shr
             ));
    end
    if (rres_valid !== e.rres)
      fail($sformatf("op %0d: rres_valid %b, model %b", e.id, rres_valid, e.rres));
    else if (e.rres && (rres_set !== e.set || rres_again !== e.rres_again))
      fail($sformatf("op %0d: flush result set %0d again %b, model %0d %b", e.id, rres_set,
                     rres_again, e.set, e.rres_again));
    if (m_ecomp_valid !== e.ecomp)
      fail($sformatf("op %0d: m_ecomp_valid %b, model %b", e.id, m_ecomp_valid, e.ecomp));
    else if (e.ecomp && (m_ecomp_tgt !== e.ecomp_tgt || m_ecomp_txn !== e.ecomp_txn))
      fail($sformatf("op %0d: Comp to the wrong agent", e.id));
    if (ecc_valid !== e.ecc)
      fail($sformatf("op %0d: ecc_valid %b, model %b", e.id, ecc_valid, e.ecc));
    else if (e.ecc) begin
      ecc_events++;
      if (ecc_fatal !== e.ecc_fatal || ecc_set !== e.set || ecc_way !== e.ecc_way ||
          ecc_syndrome !== e.ecc_syndrome)
        fail($sformatf(
             "op %0d: ecc %b set %0d way %0d syn %h, model %b %0d %0d %h",
             e.id,
             ecc_fatal,
             ecc_set,
             ecc_way,
             ecc_syndrome,
             e.ecc_fatal,
             e.set,
             e.ecc_way,
             e.ecc_syndrome
             ));
    end
  endtask

  // The victim's snoop set: the owner with data, the listed pointers, every caching agent, or
  // the agents of the set groups. No victim job leaves anyone out. A home-owned victim is
  // copied from the home buffer instead.
  task automatic owe_victim_job(input expect_t e);
    int v;
    vjob_t job;
    v = e.vc_sel[0] ? 0 : 1;
    if (vjob_owed[v].valid) fail($sformatf("op %0d: victim %0d made before its job left", e.id, v));
    job = '{default: 0};
    job.id = e.id;
    job.line = e.vc_line;
    job.opcode = SNP_INV;
    job.valid = 1'b1;
    case (e.vc_state)
      DIR_OWN: begin
        job.opcode = SNP_INV_DATA;
        job.list[SLOT_W-1:0] = e.vc_shr[SLOT_W-1:0];
      end
      DIR_PTR: job.list = e.vc_shr;
      DIR_CNT: job.mode = SJOB_BCAST;
      DIR_COARSE: begin
        job.mode = SJOB_COARSE;
        job.list[NUM_GROUPS-1:0] = shr_groups(e.vc_shr);
      end
      default: job.valid = 1'b0;
    endcase
    vjob_owed[v] = job;
  endtask

  always @(posedge clk) begin
    int v;
    vjob_done <= '0;
    vcopy_done <= vcopy_req;
    if (!rst && m_tjob_valid === 1'b1) begin
      v = int'(m_tjob_trk) - int'(FIRST_VIC);
      if (v < 0 || v >= NUM_VIC || !vjob_owed[v].valid) begin
        fail($sformatf("victim job from tracker %0d that owes none", m_tjob_trk));
      end else begin
        victim_jobs++;
        if (vjob_owed[v].mode == SJOB_COARSE) coarse_victim_jobs++;
        if (m_tjob_opcode !== vjob_owed[v].opcode || m_tjob_mode !== vjob_owed[v].mode ||
            m_tjob_line !== vjob_owed[v].line || m_tjob_excl_valid !== 1'b0 ||
            (vjob_owed[v].mode != SJOB_BCAST && m_tjob_list !== vjob_owed[v].list))
          fail($sformatf(
               "victim of op %0d: job op %0d mode %0d list %h excl %b, model %0d %0d %h",
               vjob_owed[v].id,
               m_tjob_opcode,
               m_tjob_mode,
               m_tjob_list,
               m_tjob_excl_valid,
               vjob_owed[v].opcode,
               vjob_owed[v].mode,
               vjob_owed[v].list
               ));
        vjob_owed[v].valid = 1'b0;
        vjob_done[v] <= 1'b1;
      end
    end
  end

  // locks and victims follow the results, one cycle later as tracker registers would
  task automatic refresh_mask(input logic [SET_W-1:0] set);
    logic [NUM_WAYS-1:0] mask;
    mask = '0;
    foreach (locks[i]) if (locks[i].set == set) mask[locks[i].way] = 1'b1;
    lock_mask[set] <= mask;
  endtask

  // a way held by a tracker the bench does not run
  task automatic hold_way(input logic [SET_W-1:0] set, input int way);
    locks.push_back('{set, WAY_W'(way), -1});
    refresh_req.push_back(set);
  endtask

  task automatic drop_locks(input logic [SET_W-1:0] set);
    for (int i = locks.size() - 1; i >= 0; i--)
      if (locks[i].set == set && locks[i].release_at != OFFER_HOLD) locks.delete(i);
    refresh_req.push_back(set);
  endtask

  task automatic set_victims(input logic [NUM_VIC-1:0] live, input logic [NUM_VIC-1:0] free,
                             input logic [NUM_VIC-1:0] resv, input int resv_trk);
    vic_set_live = live;
    vic_set_free = free;
    vic_set_resv = resv;
    vic_set_resv_trk = TRK_W'(resv_trk);
    vic_set_req = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic apply_tracker_side(input expect_t e);
    int v;
    bit offered;
    offered = e.res && e.kind == DOP_LOOKUP && e.opcode == REQ_WRITE_STASH && !e.bounce &&
        e.reply == RPL_COMP;
    if (e.res && e.kind == DOP_LOOKUP && e.way_valid) begin
      locks.push_back('{e.set, e.way,
                      offered ? OFFER_HOLD : cycle + longint'(lock_min) + longint'(rnd(lock_span))
                      });
      refresh_mask(e.set);
    end
    if (e.res && e.kind == DOP_LOOKUP && e.opcode == REQ_WRITE_STASH && offer_state.exists(
            e.line
        )) begin
      if (offered) offer_state[e.line] = OFFER_OPEN;
      else offer_state.delete(e.line);
    end
    if (e.res && (e.kind == DOP_STASH_CONFIRM || e.kind == DOP_STASH_FREE)) begin
      if (e.way_valid) begin
        for (int i = locks.size() - 1; i >= 0; i--)
        if (locks[i].set == e.set && locks[i].way == e.way && locks[i].release_at == OFFER_HOLD)
          locks.delete(i);
        refresh_mask(e.set);
      end
      offer_state.delete(e.line);
    end
    if (e.vc) begin
      v = e.vc_sel[0] ? 0 : 1;
      vic_live[v] <= 1'b1;
      vic_free[v] <= 1'b0;
      vic_line[v*LINE_W+:LINE_W] <= e.vc_line;
      vic_release_at[v] = vic_auto ? cycle + longint'(vic_min) + longint'(rnd(vic_span)) : -1;
      if (vic_resv_valid[v] && vic_resv_trk[v*TRK_W+:TRK_W] == e.trk) vic_resv_valid[v] <= 1'b0;
    end
  endtask

  task automatic release_tracker_side();
    logic [SET_W-1:0] touched[$];
    for (int i = locks.size() - 1; i >= 0; i--) begin
      if (locks[i].release_at == cycle) begin
        touched.push_back(locks[i].set);
        locks.delete(i);
      end
    end
    foreach (touched[i]) refresh_mask(touched[i]);
    for (int v = 0; v < NUM_VIC; v++) begin
      if (vic_release_at[v] == cycle) begin
        vic_live[v] <= 1'b0;
        vic_free[v] <= 1'b1;
        if (resv_random && rnd(3) == 0) begin
          vic_resv_valid[v] <= 1'b1;
          vic_resv_trk[v*TRK_W+:TRK_W] <= TRK_W'(rnd(NUM_TRK - 2));
          resv_release_at[v] = cycle + 2 + longint'(rnd(12));
        end
      end
      if (resv_release_at[v] == cycle) vic_resv_valid[v] <= 1'b0;
    end
  endtask

  // DRIVER
  // Runs after the accepted op left its queue, so the head is the next op to present.
  task automatic drive();
    if (!(s_top_valid && !s_top_ready)) begin
      if (top_q.size() > 0 && top_q[0].not_before <= cycle + 1) begin
        s_top_valid <= 1'b1;
        s_top_kind <= top_q[0].kind;
        s_top_trk <= top_q[0].trk;
        s_top_opcode <= top_q[0].opcode;
        s_top_line <= top_q[0].line;
        s_top_agent <= top_q[0].agent;
        s_top_txn <= top_q[0].txn;
      end else begin
        s_top_valid <= 1'b0;
      end
    end
    if (!(s_aop_valid && !s_aop_ready)) begin
      if (aop_q.size() > 0 && aop_q[0].not_before <= cycle + 1) begin
        s_aop_valid <= 1'b1;
        s_aop_kind <= aop_q[0].kind;
        s_aop_trk <= aop_q[0].trk;
        s_aop_opcode <= aop_q[0].opcode;
        s_aop_line <= aop_q[0].line;
        s_aop_agent <= aop_q[0].agent;
        s_aop_txn <= aop_q[0].txn;
      end else begin
        s_aop_valid <= 1'b0;
      end
    end
  endtask

  // STIMULUS HELPERS
  function automatic op_t make_op(input bit top, input logic [DOP_W-1:0] kind,
                                  input logic [REQ_OP_W-1:0] opcode, input logic [LINE_W-1:0] line,
                                  input int agent, input int trk);
    op_t op;
    op.id = next_id;
    next_id++;
    op.top = top;
    op.kind = kind;
    op.trk = TRK_W'(trk);
    op.opcode = opcode;
    op.line = line;
    op.agent = AGENT_W'(agent);
    op.txn = TXN_W'(rnd(256));
    op.mode = mode_random ? rnd(2) : op_mode;
    op.not_before = 0;
    make_op = op;
  endfunction

  // queue an op, at the earliest gap cycles after the one queued before it
  longint last_issue = 0;
  task automatic issue(input op_t op, input int gap, output int id);
    op.not_before = (gap < 0) ? 0 : last_issue + longint'(gap);
    if (gap >= 0) last_issue = op.not_before;
    id = op.id;
    if (op.top) top_q.push_back(op);
    else aop_q.push_back(op);
  endtask

  // back-to-back ops on the tracker stream
  task automatic lookup(input logic [REQ_OP_W-1:0] opcode, input logic [LINE_W-1:0] line,
                        input int agent, input int gap, output int id);
    issue(make_op(1'b1, DOP_LOOKUP, opcode, line, agent, rnd(NUM_TRK - 2)), gap, id);
  endtask

  task automatic evict(input logic [LINE_W-1:0] line, input int agent, input int gap,
                       output int id);
    issue(make_op(1'b1, DOP_EVICT, REQ_EVICT, line, agent, 0), gap, id);
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (top_q.size() == 0 && aop_q.size() == 0 && flight.size() == 0 && !s_top_valid &&
          !s_aop_valid)
        quiet++;
      else quiet = 0;
    end
    last_issue = cycle;
  endtask

  task automatic sync();
    @(posedge clk);
    last_issue = cycle + 1;
  endtask

  // outcome of a finished op, checked by the directed tests themselves
  task automatic expect_outcome(input int id, input bit bounce, input logic [BNC_W-1:0] why,
                                input logic [RPL_W-1:0] reply, input string what);
    expect_t e;
    if (!outcome.exists(id)) begin
      fail($sformatf("%s: op %0d never finished", what, id));
      return;
    end
    e = outcome[id];
    if (e.bounce !== bounce || (bounce && e.why !== why) || (!bounce && e.reply !== reply))
      fail($sformatf("%s: op %0d bounce %b why %0d reply %0d", what, id, e.bounce, e.why, e.reply));
  endtask

  task automatic expect_entry(input logic [LINE_W-1:0] line, input logic [STATE_W-1:0] state,
                              input int count, input string what);
    logic [SET_W-1:0] set;
    int found;
    set   = line[LINE_SET_LSB+:SET_W];
    found = -1;
    for (int w = 0; w < NUM_WAYS; w++)
      if (m_state[slot_index(
              set, w
          )] != DIR_INV && m_tag[slot_index(
              set, w
          )] == line[LINE_TAG_LSB+:TAG_W])
        found = w;
    if (state == DIR_INV) begin
      if (found >= 0) fail($sformatf("%s: line %h still has an entry", what, line));
    end else if (found < 0) begin
      fail($sformatf("%s: line %h has no entry", what, line));
    end else begin
      if (m_state[slot_index(set, found)] !== state)
        fail($sformatf(
             "%s: line %h state %0d, wanted %0d", what, line, m_state[slot_index(set, found)], state
             ));
      if ((state == DIR_CNT || state == DIR_COARSE) &&
          int'(m_shr[slot_index(set, found)][CNT_W-1:0]) != count)
        fail($sformatf(
             "%s: count %0d, wanted %0d", what, m_shr[slot_index(set, found)][CNT_W-1:0], count));
    end
  endtask

  // ECC INJECTION through the macro models of the RAM wrapper
  localparam MACRO_DEPTH = (NUM_SETS <= 32) ? 32 : 64;
  localparam MACRO_WIDTH = (NUM_SETS <= 32) ? 46 : 64;
  localparam COLUMNS = (ROW_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (NUM_SETS + MACRO_DEPTH - 1) / MACRO_DEPTH;

  event inject_event;
  logic [SET_W-1:0] inject_set;
  logic [COLUMNS*MACRO_WIDTH-1:0] inject_flip;

  genvar bank;
  genvar column;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : gen_bank
      for (column = 0; column < COLUMNS; column++) begin : gen_column
        always @(inject_event) begin
          if (int'(inject_set) / MACRO_DEPTH == bank)
            dut.u_ram.g_macros.bank[bank].column[column].g_64x64.regfile.mem[int'(inject_set) % MACRO_DEPTH] ^=
                inject_flip[column*MACRO_WIDTH+:MACRO_WIDTH];
        end
      end
    end
  endgenerate

  // flip one or two bits of one way, only while the pipeline is idle
  task automatic inject(input logic [SET_W-1:0] set, input int way, input int first,
                        input int second);
    int idx;
    inject_set = set;
    inject_flip = '0;
    inject_flip[way*CODE_W+first] = 1'b1;
    if (second >= 0) inject_flip[way*CODE_W+second] = 1'b1;
    @(negedge clk);
    ->inject_event;
    @(posedge clk);
    idx = slot_index(set, way);
    if (second < 0) begin
      m_err[idx] = 1;
      m_err_syn[idx] = {1'b1, ECC_R'(code_pos(first))};
    end else begin
      m_err[idx] = 2;
      m_err_syn[idx] = {1'b0, ECC_R'(code_pos(first) ^ code_pos(second))};
    end
    sync();
  endtask

  // TESTS
  string test_name;
  int seed;
  int ops_target;

  // fill ways 0 .. count-1 of a set with lines of tags base .. base+count-1, owned by agent 1
  task automatic fill_set(input logic [SET_W-1:0] set, input int base, input int count);
    int id;
    for (int t = 0; t < count; t++) lookup(REQ_READ_UNIQUE, make_line(base + t, set), 1, 1, id);
    drain();
  endtask

  task automatic test_same_set_back_to_back();
    int id;
    logic [SET_W-1:0] set;
    set = SET_W'(rnd(NUM_SETS));
    // consecutive allocations on one set must take distinct ways
    for (int gap = 0; gap < 6; gap++) begin
      set = set + 1'b1;
      for (int t = 0; t < 2; t++)
      lookup(REQ_READ_SHARED, make_line(100 + gap * 2 + t, set), t + 1, gap, id);
      drain();
      // two trackers finishing on lines of the set in consecutive cycles
      lookup(REQ_READ_SHARED, make_line(100 + gap * 2, set), 3, 0, id);
      lookup(REQ_READ_SHARED, make_line(100 + gap * 2 + 1, set), 4, gap, id);
      lookup(REQ_READ_SHARED, make_line(100 + gap * 2, set), 5, gap, id);
      lookup(REQ_READ_SHARED, make_line(100 + gap * 2 + 1, set), 6, gap, id);
      evict(make_line(100 + gap * 2, set), 3, gap, id);
      evict(make_line(100 + gap * 2 + 1, set), 4, gap, id);
      drain();
      expect_entry(make_line(100 + gap * 2, set), NUM_PTRS >= 3 ? DIR_PTR : DIR_CNT, 2, "pair");
      // each of the window slots: a pointer added then removed on one line
      lookup(REQ_READ_SHARED, make_line(100 + gap * 2, set), 7, 0, id);
      evict(make_line(100 + gap * 2, set), 7, gap, id);
      lookup(REQ_READ_SHARED, make_line(100 + gap * 2, set), 7, gap, id);
      drain();
      // random pairs of ops on the set at this distance
      for (int n = 0; n < 12; n++) begin
        if (rnd(2) == 0)
          lookup(REQ_READ_SHARED, make_line(100 + rnd(4), set), 1 + rnd(num_agents), gap, id);
        else evict(make_line(100 + rnd(4), set), 1 + rnd(num_agents), gap, id);
      end
      drain();
    end
  endtask

  task automatic test_alloc_free_race();
    int id;
    int first;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] line;
    set = SET_W'(rnd(NUM_SETS));
    for (int gap = 0; gap < 6; gap++) begin
      line = make_line(200 + gap, set + SET_W'(gap));
      // allocate, then the owner's WriteBack frees, then a new reader allocates again
      lookup(REQ_READ_SHARED, line, 2, 0, id);
      lookup(REQ_WRITE_BACK, line, 2, gap, id);
      expect_outcome_later(id, RPL_COMP_DBID);
      lookup(REQ_READ_SHARED, line, 3, gap, id);
      drain();
      check_pending();
      expect_entry(line, DIR_OWN, 0, "reallocated");
      // a free racing an allocate of the same line
      lookup(REQ_READ_SHARED, line, 4, 0, id);
      evict(line, 4, gap, id);
      evict(line, 3, gap, id);
      lookup(REQ_READ_UNIQUE, line, 5, gap, id);
      drain();
      expect_entry(line, DIR_OWN, 0, "owner after race");
      lookup(REQ_WRITE_PARTIAL, line, NUM_CA, 0, id);
      lookup(REQ_READ_SHARED, line, 6, gap, id);
      expect_outcome_later(id, RPL_COMP_DATA);
      drain();
      check_pending();
    end
  endtask

  int pending_id[$];
  logic [RPL_W-1:0] pending_reply[$];
  task automatic expect_outcome_later(input int id, input logic [RPL_W-1:0] reply);
    pending_id.push_back(id);
    pending_reply.push_back(reply);
  endtask
  task automatic check_pending();
    while (pending_id.size() > 0) begin
      expect_outcome(pending_id[0], 1'b0, BNC_NO_VICTIM, pending_reply[0], "directed");
      void'(pending_id.pop_front());
      void'(pending_reply.pop_front());
    end
  endtask

  task automatic test_overflow_return();
    int id;
    logic [LINE_W-1:0] line;
    line = make_line(300, SET_W'(rnd(NUM_SETS)));
    for (int a = 0; a <= NUM_PTRS; a++) lookup(REQ_READ_SHARED, line, a, 1, id);
    drain();
    expect_entry(line, DIR_CNT, NUM_PTRS + 1, "overflow");
    lookup(REQ_READ_SHARED, line, NUM_PTRS + 1, 0, id);
    lookup(REQ_READ_SHARED, line, NUM_PTRS + 2, 0, id);
    evict(line, 0, 0, id);
    drain();
    expect_entry(line, DIR_CNT, NUM_PTRS + 2, "counted");
    // an invalidation returns the entry to pointer mode with the requester as owner
    lookup(REQ_UPGRADE, line, 1, 0, id);
    expect_outcome_later(id, RPL_COMP_DATA);
    drain();
    check_pending();
    expect_entry(line, DIR_OWN, 0, "returned");
    lookup(REQ_READ_SHARED, line, 2, 0, id);
    expect_outcome_later(id, RPL_FWD);
    lookup(REQ_UPGRADE, line, 2, 0, id);
    expect_outcome_later(id, (NUM_PTRS >= 2) ? RPL_COMP : RPL_COMP_DATA);
    drain();
    check_pending();
    expect_entry(line, DIR_OWN, 0, "upgrade");
    // overflow again, back to back, then a ReadUnique
    for (int a = 0; a <= NUM_PTRS + 2; a++) lookup(REQ_READ_SHARED, line, a + 3, 0, id);
    lookup(REQ_READ_UNIQUE, line, 0, 0, id);
    drain();
    expect_entry(line, DIR_OWN, 0, "returned twice");
  endtask

  task automatic test_count_zero();
    int id;
    logic [LINE_W-1:0] line;
    line = make_line(400, SET_W'(rnd(NUM_SETS)));
    for (int a = 0; a <= NUM_PTRS; a++) lookup(REQ_READ_SHARED, line, a, 0, id);
    drain();
    expect_entry(line, DIR_CNT, NUM_PTRS + 1, "overflow");
    for (int a = 0; a < NUM_PTRS; a++) evict(line, a, 0, id);
    drain();
    expect_entry(line, DIR_CNT, 1, "one left");
    issue(make_op(1'b1, DOP_REMOVE, REQ_EVICT, line, NUM_PTRS, 7), 0, id);
    drain();
    expect_entry(line, DIR_INV, 0, "freed at zero");
    lookup(REQ_READ_SHARED, line, 3, 0, id);
    expect_outcome_later(id, RPL_COMP_DATA);
    drain();
    check_pending();
    expect_entry(line, DIR_OWN, 0, "allocated after free");
    // counted entry emptied by Evicts back to back with a new reader right behind
    for (int a = 0; a <= NUM_PTRS; a++) lookup(REQ_READ_SHARED, line, a + 4, 0, id);
    for (int a = 0; a <= NUM_PTRS + 1; a++) evict(line, a + 3, 0, id);
    lookup(REQ_READ_SHARED, line, 1, 0, id);
    drain();
    expect_entry(line, DIR_OWN, 0, "owner after count zero");
    // a stale Evict on a freed line is answered and changes nothing
    evict(line, 2, 0, id);
    issue(make_op(1'b1, DOP_CLEAR, REQ_EVICT, line, 0, 3), 0, id);
    evict(line, 1, 0, id);
    drain();
    expect_entry(line, DIR_INV, 0, "cleared");
  endtask

  task automatic test_dr3_victim_pending();
    int id;
    int victim_id;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] old_line;
    set = SET_W'(rnd(NUM_SETS));
    vic_auto = 1'b0;
    for (int round = 0; round < 4; round++) begin
      set = set + 1'b1;
      fill_set(set, 500 + round * 40, NUM_WAYS);
      // the PLRU victim is the way of the line used longest ago
      old_line = make_line(500 + round * 40 + plru_pick(m_plru[set], '1), set);
      lookup(REQ_READ_SHARED, make_line(500 + round * 40 + NUM_WAYS, set), 2, 0, victim_id);
      case (round)
        0: lookup(REQ_READ_SHARED, old_line, 3, 0, id);
        1: lookup(REQ_READ_SHARED, old_line, 3, 1, id);
        2: evict(old_line, 1, 0, id);
        default: lookup(REQ_READ_SHARED, old_line, 3, 4, id);
      endcase
      drain();
      if (!outcome[victim_id].vc) fail("replacing miss made no victim");
      if (round != 2) expect_outcome(id, 1'b1, BNC_VICTIM_MATCH, RPL_NONE, "dr3 lookup");
      // once the victim is done the line can be looked up again
      set_victims('0, '1, '0, 0);
      lookup(REQ_READ_SHARED, old_line, 3, 0, id);
      drain();
      expect_outcome(id, 1'b0, BNC_NO_VICTIM, RPL_COMP_DATA, "replay after victim");
      set_victims('0, '1, '0, 0);
    end
    // both victim trackers busy or reserved for someone else
    set = set + 1'b1;
    fill_set(set, 700, NUM_WAYS);
    set_victims('0, '0, '0, 0);
    lookup(REQ_READ_SHARED, make_line(760, set), 2, 0, id);
    drain();
    expect_outcome(id, 1'b1, BNC_NO_VICTIM, RPL_NONE, "no victim");
    set_victims('0, '1, '1, NUM_TRK - 3);
    issue(make_op(1'b1, DOP_LOOKUP, REQ_READ_SHARED, make_line(760, set), 2, 1), 0, id);
    drain();
    expect_outcome(id, 1'b1, BNC_NO_VICTIM, RPL_NONE, "reserved victim");
    issue(make_op(1'b1, DOP_LOOKUP, REQ_READ_SHARED, make_line(760, set), 2, NUM_TRK - 3), 0, id);
    issue(make_op(1'b1, DOP_LOOKUP, REQ_READ_SHARED, make_line(761, set), 2, NUM_TRK - 3), 0, id);
    drain();
    set_victims('0, '1, '0, 0);
    vic_auto = 1'b1;
  endtask

  task automatic test_dr4_busy_way();
    int id;
    int a_id;
    int b_id;
    int c_id;
    logic [SET_W-1:0] set;
    set = SET_W'(rnd(NUM_SETS));
    for (int gap = 1; gap <= 4; gap++) begin
      // lines in ways 0 .. NUM_WAYS-1, every way but 0 and 2 held by a tracker
      set = set + 1'b1;
      fill_set(set, 800, NUM_WAYS);
      for (int w = 0; w < NUM_WAYS; w++) if (w != 0 && w != 2) hold_way(set, w);
      lock_min = 1000;
      @(posedge clk);
      sync();
      // A hits way 0, B hits way 2, miss C one cycle behind B
      lookup(REQ_READ_SHARED, make_line(800, set), 4, 1, a_id);
      lookup(REQ_READ_SHARED, make_line(802, set), 5, gap, b_id);
      lookup(REQ_READ_SHARED, make_line(800 + NUM_WAYS, set), 6, 1, c_id);
      drain();
      expect_outcome(a_id, 1'b0, BNC_NO_VICTIM, RPL_FWD, "dr4 A");
      expect_outcome(b_id, 1'b0, BNC_NO_VICTIM, RPL_FWD, "dr4 B");
      expect_outcome(c_id, 1'b1, BNC_SET_BUSY, RPL_NONE, "dr4 C");
      drop_locks(set);
      lock_min = 4;
      @(posedge clk);
      // with the set free again the miss replaces a line
      lookup(REQ_READ_SHARED, make_line(800 + NUM_WAYS, set), 6, 0, c_id);
      drain();
      if (!outcome[c_id].vc) fail("dr4 replay made no victim");
    end
  endtask

  task automatic test_ecc();
    int id;
    int way;
    int first;
    int second;
    int base;
    logic [SET_W-1:0] set;
    set = SET_W'(rnd(NUM_SETS));
    for (int round = 0; round < 24; round++) begin
      set  = set + 1'b1;
      base = 900 + round * 40;
      fill_set(set, base, (round % 4 == 3) ? NUM_WAYS : 1 + rnd(NUM_WAYS));
      way = rnd(NUM_WAYS);
      first = rnd(CODE_W);
      second = (round % 3 == 2) ? (first + 1 + rnd(CODE_W - 1)) % CODE_W : -1;
      if (round % 4 == 3) set_victims('0, '0, '0, 0);
      inject(set, way, first, second);
      if (round % 5 == 1) inject(set, (way + 1) % NUM_WAYS, rnd(CODE_W), -1);
      case (round % 4)
        0: lookup(REQ_READ_SHARED, make_line(base + rnd(2), set), 7, 0, id);
        1: issue(make_op(1'b0, DOP_SCRUB, REQ_EVICT, make_line(0, set), 0, 0), 0, id);
        2: evict(make_line(base + rnd(4), set), 1, 0, id);
        default: begin
          // bounced ops write nothing, so the error waits for the next op
          lookup(REQ_READ_SHARED, make_line(base + NUM_WAYS, set), 7, 0, id);
          lookup(REQ_READ_SHARED, make_line(base + NUM_WAYS, set), 7, 1, id);
          drain();
          // A lost entry frees its way, so only a single error keeps the set full. The
          // first lookup joined the set's queue right ahead, so the second waits behind it.
          if (second < 0) expect_outcome(id, 1'b1, BNC_SET_BUSY, RPL_NONE, "ecc bounce");
          set_victims('0, '1, '0, 0);
          issue(make_op(1'b1, DOP_SCRUB, REQ_EVICT, make_line(0, set), 0, 0), 0, id);
        end
      endcase
      // ops right behind the repair see the repaired row and report nothing more
      lookup(REQ_READ_SHARED, make_line(base + rnd(4), set), 8, 1 + round % 4, id);
      lookup(REQ_READ_SHARED, make_line(base + rnd(4), set), 9, 1, id);
      drain();
      issue(make_op(1'b1, DOP_SCRUB, REQ_EVICT, make_line(0, set), 0, 0), 0, id);
      drain();
    end
    if (ecc_events == 0) fail("no ECC event seen");
  endtask

  // RAM AUDIT
  // After a drain, every way of a set in the RAM must hold the model's entry.
  event audit_event;
  logic [SET_W-1:0] audit_index;
  logic [COLUMNS*MACRO_WIDTH-1:0] audit_row;

  generate
    for (bank = 0; bank < BANKS; bank++) begin : gen_audit_bank
      for (column = 0; column < COLUMNS; column++) begin : gen_audit_column
        always @(audit_event) begin
          if (int'(audit_index) / MACRO_DEPTH == bank)
            audit_row[column*MACRO_WIDTH+:MACRO_WIDTH] =
                dut.u_ram.g_macros.bank[bank].column[column].g_64x64.regfile.mem[int'(audit_index) % MACRO_DEPTH];
        end
      end
    end
  endgenerate

  task automatic audit_set(input logic [SET_W-1:0] set, input string what);
    int idx;
    logic [ENTRY_W-1:0] entry;
    logic [STATE_W-1:0] state;
    audit_index = set;
    @(negedge clk);
    ->audit_event;
    #1;
    audits++;
    for (int w = 0; w < NUM_WAYS; w++) begin
      idx = slot_index(set, w);
      if (m_err[idx] != 0) continue;
      entry = audit_row[w*CODE_W+:ENTRY_W];
      state = entry[ENT_STATE_LSB+:STATE_W];
      if (state !== m_state[idx] || (m_state[idx] != DIR_INV &&
          (entry[ENT_TAG_LSB+:TAG_W] !== m_tag[idx] || entry[ENT_SHR_LSB+:SHR_W] !== m_shr[idx])))
        fail($sformatf(
             "%s: set %0d way %0d holds state %0d tag %h sharers %h, model %0d %h %h",
             what,
             set,
             w,
             state,
             entry[ENT_TAG_LSB+:TAG_W],
             entry[ENT_SHR_LSB+:SHR_W],
             m_state[idx],
             m_tag[idx],
             m_shr[idx]
             ));
    end
    @(posedge clk);
    sync();
  endtask

  // COARSE TESTS
  // groups of agents first .. first+count-1, as the plan's formula gives them
  function automatic logic [NUM_GROUPS-1:0] groups_of_range(input int first, input int count);
    groups_of_range = '0;
    for (int a = first; a < first + count; a++) groups_of_range |= group_of(a);
  endfunction

  task automatic expect_coarse(input logic [LINE_W-1:0] line, input int count,
                               input logic [NUM_GROUPS-1:0] groups, input string what);
    logic [SET_W-1:0] set;
    int idx;
    expect_entry(line, DIR_COARSE, count, what);
    set = line[LINE_SET_LSB+:SET_W];
    for (int w = 0; w < NUM_WAYS; w++) begin
      idx = slot_index(set, w);
      if (m_state[idx] == DIR_COARSE && m_tag[idx] == line[LINE_TAG_LSB+:TAG_W] &&
          shr_groups(m_shr[idx]) !== groups)
        fail($sformatf("%s: line %h groups %b, wanted %b", what, line, shr_groups(m_shr[idx]),
                       groups));
    end
    audit_set(set, what);
  endtask

  // a coarse entry read by agents first .. first+NUM_PTRS
  task automatic make_coarse(input logic [LINE_W-1:0] line, input int first, input int gap);
    int id;
    op_mode = 1'b1;
    for (int a = first; a <= first + NUM_PTRS; a++) lookup(REQ_READ_SHARED, line, a % NUM_CA, gap, id);
    drain();
  endtask

  // snoop job of an op: mode, groups and exclusion
  task automatic expect_job(input int id, input logic [SNP_OP_W-1:0] job_op,
                            input logic [SJOB_MODE_W-1:0] mode, input logic [NUM_GROUPS-1:0] groups,
                            input bit excl, input string what);
    if (!seen_job_op.exists(id)) begin
      fail($sformatf("%s: op %0d sent no snoop job", what, id));
      return;
    end
    if (seen_job_op[id] !== job_op || seen_job_mode[id] !== mode || seen_job_excl[id] !== excl ||
        (mode == SJOB_COARSE && seen_job_list[id] !== {{(SHR_W - NUM_GROUPS) {1'b0}}, groups}))
      fail($sformatf(
           "%s: op %0d job op %0d mode %0d list %h excl %b, wanted %0d %0d %b %b",
           what,
           id,
           seen_job_op[id],
           seen_job_mode[id],
           seen_job_list[id],
           seen_job_excl[id],
           job_op,
           mode,
           groups,
           excl
           ));
  endtask

  // every request kind on a coarse entry, with the mode changed under it
  task automatic test_coarse_ops();
    int id;
    int pid;
    int top;
    int count;
    logic [NUM_GROUPS-1:0] groups;
    logic [NUM_GROUPS-1:0] all_groups;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] line;
    top = NUM_CA - 1;
    all_groups = groups_of_range(0, NUM_CA);
    set = SET_W'(rnd(NUM_SETS));

    // overflow, then a reader in a set group that holds nothing counts as a new sharer
    line = make_line(2000, set);
    make_coarse(line, 0, 0);
    groups = groups_of_range(0, NUM_PTRS + 1);
    expect_coarse(line, NUM_PTRS + 1, groups, "overflow to coarse");
    lookup(REQ_READ_SHARED, line, NUM_PTRS + 1, 0, id);
    expect_outcome_later(id, RPL_COMP_DATA);
    drain();
    check_pending();
    if (outcome[id].grant !== LST_S) fail("coarse add granted other than S");
    groups |= group_of(NUM_PTRS + 1);
    expect_coarse(line, NUM_PTRS + 2, groups, "coarse add in a set group");
    lookup(REQ_READ_SHARED, line, top, 0, id);
    drain();
    groups |= group_of(top);
    expect_coarse(line, NUM_PTRS + 3, groups, "coarse add in the last group");

    // mode 0 converts nothing: the coarse entry keeps its kind
    op_mode = 1'b0;
    lookup(REQ_READ_SHARED, line, top - 1, 0, id);
    drain();
    groups |= group_of(top - 1);
    expect_coarse(line, NUM_PTRS + 4, groups, "coarse add under mode 0");

    // a ReadUnique leaves out its requester; the entry returns to pointer mode
    lookup(REQ_READ_UNIQUE, line, 1, 0, id);
    expect_outcome_later(id, RPL_COMP_DATA);
    drain();
    check_pending();
    expect_job(id, SNP_INV, SJOB_COARSE, groups, 1'b1, "ReadUnique on coarse");
    expect_slot0(line, DIR_OWN, 1, "ReadUnique on coarse");
    audit_set(set, "ReadUnique on coarse");

    // an Upgrade from a sharer is served with data
    set = set + 1'b1;
    line = make_line(2001, set);
    make_coarse(line, 2, 0);
    groups = groups_of_range(2, NUM_PTRS + 1);
    lookup(REQ_UPGRADE, line, 2, 0, id);
    expect_outcome_later(id, RPL_COMP_DATA);
    drain();
    check_pending();
    expect_job(id, SNP_INV, SJOB_COARSE, groups, 1'b1, "Upgrade on coarse");
    expect_slot0(line, DIR_OWN, 2, "Upgrade on coarse");

    // WritePartial, atomic and WriteStash leave nobody out
    set = set + 1'b1;
    line = make_line(2002, set);
    make_coarse(line, 1, 0);
    groups = groups_of_range(1, NUM_PTRS + 1);
    lookup(REQ_WRITE_PARTIAL, line, NUM_CA, 0, id);
    expect_outcome_later(id, RPL_COMP);
    drain();
    check_pending();
    expect_job(id, SNP_INV, SJOB_COARSE, groups, 1'b0, "WritePartial on coarse");
    expect_entry(line, DIR_INV, 0, "WritePartial on coarse");
    make_coarse(line, 3, 0);
    groups = groups_of_range(3, NUM_PTRS + 1);
    lookup(REQ_ATOMIC_ALU, line, 3, 0, id);
    expect_outcome_later(id, RPL_AMO_FILL);
    drain();
    check_pending();
    expect_job(id, SNP_INV, SJOB_COARSE, groups, 1'b0, "atomic on coarse");
    expect_entry(line, DIR_HOME, 0, "atomic on coarse");
    set = set + 1'b1;
    line = make_line(2003, set);
    make_coarse(line, 0, 1);
    groups = groups_of_range(0, NUM_PTRS + 1);
    stash(line, 1, 0, id);
    drain();
    expect_stash(id, RPL_COMP, 1'b1, "stash on coarse");
    expect_job(id, SNP_INV, SJOB_COARSE, groups, 1'b0, "stash on coarse");
    expect_slot0(line, DIR_STASH, 1, "stash on coarse");
    stash_pass(DOP_STASH_CONFIRM, line, 1, 0, pid);
    drain();
    expect_slot0(line, DIR_OWN, 1, "confirmed after coarse");

    // a ReadOnce reads memory and changes nothing
    set = set + 1'b1;
    line = make_line(2004, set);
    make_coarse(line, 4, 0);
    groups = groups_of_range(4, NUM_PTRS + 1);
    lookup(REQ_READ_ONCE, line, NUM_CA, 0, id);
    expect_outcome_later(id, RPL_COMP_DATA);
    drain();
    check_pending();
    if (outcome[id].snoop) fail("ReadOnce on coarse snooped");
    expect_coarse(line, NUM_PTRS + 1, groups, "ReadOnce on coarse");

    // Evicts and removals count down, groups stay, and the entry frees at zero
    for (int a = 4; a < 4 + NUM_PTRS; a++) begin
      if (a % 2) evict(line, a, 0, id);
      else issue(make_op(1'b1, DOP_REMOVE, REQ_EVICT, line, a, 5), 0, id);
    end
    drain();
    expect_coarse(line, 1, groups, "coarse count one");
    evict(line, 4 + NUM_PTRS, 0, id);
    drain();
    expect_entry(line, DIR_INV, 0, "coarse freed at zero");
    audit_set(set, "coarse freed at zero");
    lookup(REQ_READ_SHARED, line, 6, 0, id);
    drain();
    if (outcome[id].grant !== LST_E) fail("reader after the coarse free not granted E");

    // the count saturates at NUM_CA and every used group is set
    set = set + 1'b1;
    line = make_line(2005, set);
    make_coarse(line, 0, 0);
    for (int a = NUM_PTRS + 1; a < NUM_CA + 2; a++) lookup(REQ_READ_SHARED, line, a % NUM_CA, 0, id);
    drain();
    expect_coarse(line, NUM_CA, all_groups, "coarse saturated");
    issue(make_op(1'b1, DOP_CLEAR, REQ_EVICT, line, 0, 3), 0, id);
    drain();
    expect_entry(line, DIR_INV, 0, "coarse cleared");

    // a counted entry stays counted under mode 1
    set = set + 1'b1;
    line = make_line(2006, set);
    op_mode = 1'b0;
    for (int a = 0; a <= NUM_PTRS; a++) lookup(REQ_READ_SHARED, line, a, 0, id);
    drain();
    op_mode = 1'b1;
    lookup(REQ_READ_SHARED, line, top, 0, id);
    drain();
    expect_entry(line, DIR_CNT, NUM_PTRS + 2, "counted under mode 1");
    lookup(REQ_READ_UNIQUE, line, 0, 0, id);
    drain();
    expect_job(id, SNP_INV, SJOB_BCAST, '0, 1'b1, "ReadUnique on counted under mode 1");

    // a full set of coarse lines gives a coarse victim
    set = set + 1'b1;
    for (int t = 0; t < NUM_WAYS; t++) make_coarse(make_line(2100 + t, set), t, 0);
    audit_set(set, "coarse set");
    lookup(REQ_READ_SHARED, make_line(2100 + NUM_WAYS, set), 1, 0, id);
    drain();
    if (!outcome[id].vc || outcome[id].vc_state !== DIR_COARSE) fail("no coarse victim");
    audit_set(set, "coarse victim");

    // ECC: a single error in the group field is corrected on the way through
    set = set + 1'b1;
    line = make_line(2200, set);
    make_coarse(line, 0, 0);
    groups = groups_of_range(0, NUM_PTRS + 1);
    for (int w = 0; w < NUM_WAYS; w++)
      if (m_state[slot_index(set, w)] == DIR_COARSE) begin
        inject(set, w, ENT_SHR_LSB + SHR_GROUP_LSB + NUM_GROUPS - 1, -1);
        lookup(REQ_READ_UNIQUE, line, 0, 0, id);
        drain();
        if (!outcome[id].ecc || outcome[id].ecc_fatal) fail("single error in a coarse entry not reported");
        expect_job(id, SNP_INV, SJOB_COARSE, groups, 1'b1, "ReadUnique on a corrected coarse entry");
      end
    // a double error loses the entry, and a scrub reports it
    make_coarse(line, 0, 0);
    for (int w = 0; w < NUM_WAYS; w++)
      if (m_state[slot_index(set, w)] == DIR_COARSE) inject(set, w, ENT_SHR_LSB, ENT_SHR_LSB + 1);
    issue(make_op(1'b0, DOP_SCRUB, REQ_EVICT, make_line(0, set), 0, 0), 0, id);
    drain();
    if (!outcome[id].ecc || !outcome[id].ecc_fatal) fail("double error in a coarse entry not reported");
    expect_entry(line, DIR_INV, 0, "coarse lost to a double error");
    audit_set(set, "coarse lost");
    if (coarse_jobs == 0) fail("no coarse job seen");
  endtask

  // two finishes on coarse lines of one set in consecutive cycles, at each distance
  task automatic test_coarse_same_set();
    int id;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] line_a;
    logic [LINE_W-1:0] line_b;
    set = SET_W'(rnd(NUM_SETS));
    for (int gap = 0; gap < 6; gap++) begin
      set = set + 1'b1;
      line_a = make_line(2300 + gap * 2, set);
      line_b = make_line(2301 + gap * 2, set);
      // overflows of both lines, interleaved at this distance
      op_mode = 1'b1;
      for (int a = 0; a <= NUM_PTRS; a++) begin
        lookup(REQ_READ_SHARED, line_a, a, gap, id);
        lookup(REQ_READ_SHARED, line_b, NUM_CA - 1 - a, gap, id);
      end
      drain();
      expect_coarse(line_a, NUM_PTRS + 1, groups_of_range(0, NUM_PTRS + 1), "pair a");
      expect_coarse(line_b, NUM_PTRS + 1, groups_of_range(NUM_CA - 1 - NUM_PTRS, NUM_PTRS + 1),
                    "pair b");
      // adds and removes back to back on both lines
      lookup(REQ_READ_SHARED, line_a, NUM_CA - 1, 0, id);
      lookup(REQ_READ_SHARED, line_b, 0, gap, id);
      lookup(REQ_READ_SHARED, line_a, NUM_CA / 2, gap, id);
      lookup(REQ_READ_SHARED, line_b, NUM_CA / 2, gap, id);
      evict(line_a, 0, gap, id);
      evict(line_b, NUM_CA - 1, gap, id);
      drain();
      expect_coarse(line_a, NUM_PTRS + 2,
                    groups_of_range(0, NUM_PTRS + 1) | group_of(NUM_CA - 1) | group_of(NUM_CA / 2),
                    "pair a after");
      audit_set(set, "coarse pair");
      // an add and a remove on one line right behind each other, then an invalidation
      lookup(REQ_READ_SHARED, line_a, 1 + gap % (NUM_CA - 1), 0, id);
      evict(line_a, 1 + gap % (NUM_CA - 1), gap, id);
      lookup(REQ_READ_UNIQUE, line_b, 2, gap, id);
      lookup(REQ_READ_SHARED, line_b, 3, gap, id);
      drain();
      audit_set(set, "coarse window");
      // random ops on the set at this distance, each in a random mode
      mode_random = 1'b1;
      for (int n = 0; n < 16; n++) begin
        case (rnd(4))
          0, 1: lookup(REQ_READ_SHARED, make_line(2300 + gap * 2 + rnd(2), set), rnd(NUM_CA), gap, id);
          2: evict(make_line(2300 + gap * 2 + rnd(2), set), rnd(NUM_CA), gap, id);
          default: lookup(rnd(2) ? REQ_READ_UNIQUE : REQ_UPGRADE,
                          make_line(2300 + gap * 2 + rnd(2), set), rnd(NUM_CA), gap, id);
        endcase
      end
      drain();
      mode_random = 1'b0;
      audit_set(set, "coarse random pairs");
    end
  endtask

  // an allocate racing a free on a coarse line, at each distance
  task automatic test_coarse_alloc_free_race();
    int id;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] line;
    set = SET_W'(rnd(NUM_SETS));
    for (int gap = 0; gap < 6; gap++) begin
      line = make_line(2400 + gap, set + SET_W'(gap));
      // down to one holder, then its Evict frees the entry right before a new reader
      make_coarse(line, 0, gap);
      for (int a = 0; a < NUM_PTRS; a++) evict(line, a, gap, id);
      drain();
      expect_coarse(line, 1, groups_of_range(0, NUM_PTRS + 1), "count one");
      evict(line, NUM_PTRS, 0, id);
      lookup(REQ_READ_SHARED, line, 1, gap, id);
      drain();
      if (outcome[id].grant !== LST_E) fail("reader behind the coarse free not granted E");
      expect_slot0(line, DIR_OWN, 1, "allocated after coarse free");
      audit_set(line[LINE_SET_LSB+:SET_W], "coarse free race");
      // the reader ahead of the last Evict adds, so the Evict leaves one holder
      make_coarse(line, 2, gap);
      evict(line, 1, 0, id);
      drain();
      for (int a = 2; a < 2 + NUM_PTRS; a++) evict(line, a, 0, id);
      drain();
      lookup(REQ_READ_SHARED, line, 5 % NUM_CA, 0, id);
      evict(line, 2 + NUM_PTRS, gap, id);
      evict(line, 5 % NUM_CA, gap, id);
      lookup(REQ_READ_SHARED, line, 6 % NUM_CA, gap, id);
      drain();
      if (outcome[id].grant !== LST_E) fail("reader after the second coarse free not granted E");
      audit_set(line[LINE_SET_LSB+:SET_W], "coarse add before free");
      // a WritePartial frees a coarse entry right ahead of an allocating ReadUnique
      issue(make_op(1'b1, DOP_CLEAR, REQ_EVICT, line, 0, 3), 0, id);
      drain();
      make_coarse(line, 3, 0);
      lookup(REQ_WRITE_PARTIAL, line, NUM_CA, 0, id);
      lookup(REQ_READ_UNIQUE, line, 4, gap, id);
      expect_outcome_later(id, RPL_COMP_DATA);
      drain();
      check_pending();
      if (outcome[id].snoop) fail("ReadUnique behind the coarse free snooped");
      expect_slot0(line, DIR_OWN, 4, "owner after coarse free");
      audit_set(line[LINE_SET_LSB+:SET_W], "coarse clear race");
      issue(make_op(1'b1, DOP_CLEAR, REQ_EVICT, line, 0, 3), 0, id);
      drain();
    end
  endtask

  function automatic int valid_ways(input logic [SET_W-1:0] set);
    valid_ways = 0;
    for (int w = 0; w < NUM_WAYS; w++) if (m_state[slot_index(set, w)] != DIR_INV) valid_ways++;
  endfunction

  // flush walks over sets of coarse and owned lines, some ways held by trackers
  task automatic test_coarse_flush();
    int id;
    int tries;
    int held;
    logic [SET_W-1:0] set;
    set = SET_W'(rnd(NUM_SETS));
    for (int round = 0; round < 4; round++) begin
      set = set + 1'b1;
      for (int t = 0; t < NUM_WAYS; t++) begin
        if (t % 3 == 2) lookup(REQ_READ_UNIQUE, make_line(2500 + t, set), t % NUM_CA, 0, id);
        else make_coarse(make_line(2500 + t, set), t, 0);
      end
      drain();
      held = (round % 2) ? rnd(NUM_WAYS) : -1;
      if (held >= 0) begin
        hold_way(set, held);
        @(posedge clk);
        sync();
      end
      audit_set(set, "before flush");
      // A held way keeps the walk asking again, and it goes once the tracker lets go.
      for (int pass = 0; pass < ((held >= 0) ? 2 : 1); pass++) begin
        tries = 0;
        do begin
          issue(make_op(1'b1, DOP_FLUSH, REQ_EVICT, make_line(0, set), 0, 0), 0, id);
          drain();
          tries++;
        end while (outcome[id].rres_again && tries < 4 * NUM_WAYS &&
                   !(pass == 0 && held >= 0 && valid_ways(set) == 1));
        if (outcome[id].rres_again != (pass == 0 && held >= 0))
          fail($sformatf("flush of set %0d pass %0d ended with again %b", set, pass,
                         outcome[id].rres_again));
        for (int w = 0; w < NUM_WAYS; w++)
          if ((w != held || pass == 1) && m_state[slot_index(set, w)] != DIR_INV)
            fail($sformatf("flush left way %0d of set %0d", w, set));
        audit_set(set, "after flush");
        if (held >= 0 && pass == 0) begin
          if (m_state[slot_index(set, held)] == DIR_INV) fail("flush took a held way");
          drop_locks(set);
          @(posedge clk);
          sync();
        end
      end
      @(posedge clk);
    end
    if (coarse_flushes == 0 || coarse_victim_jobs == 0) fail("no coarse entry flushed");
  endtask

  // STASH TESTS
  task automatic stash(input logic [LINE_W-1:0] line, input int target, input int gap,
                       output int id);
    issue(make_op(1'b1, DOP_LOOKUP, REQ_WRITE_STASH, line, target, rnd(NUM_TRK - 2)), gap, id);
  endtask

  task automatic stash_pass(input logic [DOP_W-1:0] kind, input logic [LINE_W-1:0] line,
                            input int target, input int gap, output int id);
    issue(make_op(1'b1, kind, REQ_WRITE_STASH, line, target, rnd(NUM_TRK - 2)), gap, id);
  endtask

  // result of a stash lookup that was not bounced
  task automatic expect_stash(input int id, input logic [RPL_W-1:0] reply, input bit snoop,
                              input string what);
    expect_t e;
    if (!outcome.exists(id)) begin
      fail($sformatf("%s: stash %0d never finished", what, id));
      return;
    end
    e = outcome[id];
    if (e.bounce || e.reply !== reply || e.grant !== LST_I || e.snoop !== snoop || e.mem_rd ||
        e.mem_wr || !e.way_valid)
      fail($sformatf(
           "%s: stash %0d bounce %b reply %0d grant %0d snoop %b rd %b wr %b way %b",
           what,
           id,
           e.bounce,
           e.reply,
           e.grant,
           e.snoop,
           e.mem_rd,
           e.mem_wr,
           e.way_valid
           ));
  endtask

  // snoop job of a stash lookup: the opcode, broadcast or list, and who is in the list
  task automatic expect_stash_job(input int id, input logic [SNP_OP_W-1:0] job_op, input bit bcast,
                                  input int with_agent, input int without_agent, input string what);
    bit has;
    if (!seen_job_op.exists(id)) begin
      fail($sformatf("%s: stash %0d sent no snoop job", what, id));
      return;
    end
    if (seen_job_op[id] !== job_op || seen_job_bcast[id] !== bcast || seen_job_excl[id])
      fail($sformatf(
           "%s: stash %0d job op %0d bcast %b excl %b",
           what,
           id,
           seen_job_op[id],
           seen_job_bcast[id],
           seen_job_excl[id]
           ));
    if (!bcast) begin
      for (int a = 0; a < 2; a++) begin
        has = 1'b0;
        for (int k = 0; k < NUM_PTRS; k++)
        if (slot_used(
                seen_job_list[id], k
            ) && int'(slot_ptr(
                seen_job_list[id], k
            )) == (a == 0 ? with_agent : without_agent))
          has = 1'b1;
        if (a == 0 && with_agent >= 0 && !has)
          fail($sformatf("%s: stash %0d job leaves out agent %0d", what, id, with_agent));
        if (a == 1 && without_agent >= 0 && has)
          fail($sformatf("%s: stash %0d job names agent %0d", what, id, without_agent));
      end
    end
  endtask

  // an entry of the line in the given state with the agent in slot 0
  task automatic expect_slot0(input logic [LINE_W-1:0] line, input logic [STATE_W-1:0] state,
                              input int agent, input string what);
    logic [SET_W-1:0] set;
    int idx;
    expect_entry(line, state, 0, what);
    set = line[LINE_SET_LSB+:SET_W];
    for (int w = 0; w < NUM_WAYS; w++) begin
      idx = slot_index(set, w);
      if (m_state[idx] == state && m_tag[idx] == line[LINE_TAG_LSB+:TAG_W] &&
          m_shr[idx] !== {{(SHR_W - SLOT_W) {1'b0}}, 1'b1, PTR_W'(agent)})
        fail($sformatf(
             "%s: line %h sharers %h, wanted agent %0d alone", what, line, m_shr[idx], agent));
    end
  endtask

  task automatic expect_pass(input int id, input bit found, input string what);
    expect_t e;
    if (!outcome.exists(id)) fail($sformatf("%s: pass %0d never finished", what, id));
    else begin
      e = outcome[id];
      if (!e.res || e.bounce || e.reply !== RPL_NONE || e.snoop || e.mem_rd || e.mem_wr ||
          e.vc || e.way_valid !== found)
        fail($sformatf(
             "%s: pass %0d res %b bounce %b way %b", what, id, e.res, e.bounce, e.way_valid));
    end
  endtask

  // a stash lookup on every kind of entry, closed by a confirm or a free
  task automatic test_stash();
    int id;
    int sid;
    int pid;
    int target;
    int other;
    int third;
    bit confirm;
    logic [DOP_W-1:0] pass_kind;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] old_line;
    target = 1;
    other = 2;
    third = 3;
    set = SET_W'(rnd(NUM_SETS));
    for (int round = 0; round < 16; round++) begin
      set = set + 1'b1;
      line = make_line(1100 + round, set);
      confirm = round < 8;
      pass_kind = confirm ? DOP_STASH_CONFIRM : DOP_STASH_FREE;
      case (round % 8)
        0: ;  // no entry
        1: begin  // pointer mode without the target
          lookup(REQ_READ_SHARED, line, other, 0, id);
          lookup(REQ_READ_SHARED, line, third, 0, id);
        end
        2: begin  // pointer mode with the target
          lookup(REQ_READ_SHARED, line, target, 0, id);
          lookup(REQ_READ_SHARED, line, other, 0, id);
        end
        3: begin  // counted, the target among the readers
          for (int a = 0; a <= NUM_PTRS; a++) lookup(REQ_READ_SHARED, line, a + 1, 0, id);
        end
        4: lookup(REQ_READ_SHARED, line, other, 0, id);  // owner granted E on a miss
        5: lookup(REQ_READ_UNIQUE, line, other, 0, id);  // owner that may hold it dirty
        6: lookup(REQ_READ_UNIQUE, line, target, 0, id);  // the target owns it
        default: lookup(REQ_ATOMIC_ALU, line, NUM_CA, 0, id);  // home owned
      endcase
      drain();
      case (round % 8)
        1: expect_entry(line, NUM_PTRS >= 2 ? DIR_PTR : DIR_CNT, 2, "stash setup");
        2: expect_entry(line, NUM_PTRS >= 2 ? DIR_PTR : DIR_CNT, 2, "stash setup");
        3: expect_entry(line, DIR_CNT, NUM_PTRS + 1, "stash setup");
        4, 5: expect_slot0(line, DIR_OWN, other, "stash setup");
        6: expect_slot0(line, DIR_OWN, target, "stash setup");
        7: expect_entry(line, DIR_HOME, 0, "stash setup");
        default: expect_entry(line, DIR_INV, 0, "stash setup");
      endcase
      stash(line, target, 0, sid);
      drain();
      case (round % 8)
        0: expect_stash(sid, RPL_COMP, 1'b0, "stash on no entry");
        1: begin
          expect_stash(sid, RPL_COMP, 1'b1, "stash on pointers");
          expect_stash_job(sid, SNP_INV, NUM_PTRS < 2, other, target, "stash on pointers");
          expect_stash_job(sid, SNP_INV, NUM_PTRS < 2, third, -1, "stash on pointers");
        end
        2: begin
          expect_stash(sid, RPL_COMP, 1'b1, "stash on pointers with target");
          expect_stash_job(sid, SNP_INV, NUM_PTRS < 2, target, -1, "stash on pointers with target");
          expect_stash_job(sid, SNP_INV, NUM_PTRS < 2, other, -1, "stash on pointers with target");
        end
        3: begin
          expect_stash(sid, RPL_COMP, 1'b1, "stash on counted");
          expect_stash_job(sid, SNP_INV, 1'b1, -1, -1, "stash on counted");
        end
        4, 5: begin
          expect_stash(sid, RPL_COMP, 1'b1, "stash on owner");
          expect_stash_job(sid, SNP_INV_DATA, 1'b0, other, target, "stash on owner");
        end
        6: begin
          expect_stash(sid, RPL_COMP, 1'b1, "stash on target owner");
          expect_stash_job(sid, SNP_INV_DATA, 1'b0, target, -1, "stash on target owner");
        end
        default: expect_stash(sid, RPL_RECALL, 1'b0, "stash on home owned");
      endcase
      if (round % 8 == 7) begin
        expect_entry(line, DIR_HOME, 0, "home owned after stash");
        continue;
      end
      expect_slot0(line, DIR_STASH, target, "offered");
      stash_pass(pass_kind, line, target, 0, pid);
      drain();
      expect_pass(pid, 1'b1, "pass");
      if (confirm) expect_slot0(line, DIR_OWN, target, "confirmed");
      else expect_entry(line, DIR_INV, 0, "freed");
    end

    // a miss on a full set replaces a line
    set = set + 1'b1;
    fill_set(set, 1200, NUM_WAYS);
    line = make_line(1200 + NUM_WAYS, set);
    stash(line, target, 0, sid);
    drain();
    expect_stash(sid, RPL_COMP, 1'b0, "stash replacing");
    if (!outcome[sid].vc) fail("replacing stash made no victim");
    expect_slot0(line, DIR_STASH, target, "offered after replacement");
    // every other way held too, so the next miss finds no way
    for (int w = 0; w < NUM_WAYS; w++) if (w != int'(outcome[sid].way)) hold_way(set, w);
    @(posedge clk);
    sync();
    stash(make_line(1200 + NUM_WAYS + 1, set), other, 0, id);
    drain();
    expect_outcome(id, 1'b1, BNC_SET_BUSY, RPL_NONE, "stash on a busy set");
    drop_locks(set);
    @(posedge clk);
    stash_pass(DOP_STASH_FREE, line, target, 0, pid);
    drain();
    expect_pass(pid, 1'b1, "free after replacement");

    // no victim tracker
    set = set + 1'b1;
    fill_set(set, 1240, NUM_WAYS);
    set_victims('0, '0, '0, 0);
    stash(make_line(1240 + NUM_WAYS, set), target, 0, id);
    drain();
    expect_outcome(id, 1'b1, BNC_NO_VICTIM, RPL_NONE, "stash with no victim tracker");
    set_victims('0, '1, '0, 0);

    // the line of a live victim
    set = set + 1'b1;
    vic_auto = 1'b0;
    fill_set(set, 1280, NUM_WAYS);
    old_line = make_line(1280 + plru_pick(m_plru[set], '1), set);
    lookup(REQ_READ_SHARED, make_line(1280 + NUM_WAYS, set), other, 0, id);
    stash(old_line, target, 0, sid);
    drain();
    if (!outcome[id].vc) fail("replacing miss made no victim");
    expect_outcome(sid, 1'b1, BNC_VICTIM_MATCH, RPL_NONE, "stash on a victim's line");
    set_victims('0, '1, '0, 0);
    vic_auto = 1'b1;
    stash(old_line, target, 0, sid);
    drain();
    expect_stash(sid, RPL_COMP, 1'b0, "stash after the victim");
    stash_pass(DOP_STASH_CONFIRM, old_line, target, 0, pid);
    drain();
    expect_slot0(old_line, DIR_OWN, target, "confirmed after the victim");

    // an offer lost to an uncorrectable error: the pass finds nothing and writes nothing
    for (int round = 0; round < 2; round++) begin
      set  = set + 1'b1;
      line = make_line(1320, set);
      stash(line, target, 0, sid);
      drain();
      inject(set, int'(outcome[sid].way), round, round + 2);
      stash_pass(round ? DOP_STASH_FREE : DOP_STASH_CONFIRM, line, target, 0, pid);
      drain();
      expect_pass(pid, 1'b0, "pass on a lost offer");
      if (!outcome[pid].ecc || !outcome[pid].ecc_fatal) fail("lost offer reported no fatal error");
      expect_entry(line, DIR_INV, 0, "lost offer");
      for (int i = locks.size() - 1; i >= 0; i--)
      if (locks[i].set == set && locks[i].release_at == OFFER_HOLD) locks.delete(i);
      refresh_req.push_back(set);
      @(posedge clk);
    end
  endtask

  // Evicts and passes right behind a stash lookup on one set, at each distance
  task automatic test_stash_evict();
    int id;
    int sid;
    int eid;
    int pid;
    int target;
    int other;
    int distance;
    bit [7:0] distances;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] line;
    target = 1;
    other = 2;
    distances = '0;
    set = SET_W'(rnd(NUM_SETS));
    for (int gap = 0; gap < 6; gap++) begin
      // the target's stale Evict after the lookup changes nothing
      set  = set + 1'b1;
      line = make_line(1400 + gap, set);
      lookup(REQ_READ_SHARED, line, target, 0, id);
      lookup(REQ_READ_SHARED, line, other, 0, id);
      drain();
      stash(line, target, 0, sid);
      evict(line, target, gap, eid);
      evict(line, other, 0, id);
      drain();
      expect_stash(sid, RPL_COMP, 1'b1, "stash before Evict");
      expect_stash_job(sid, SNP_INV, NUM_PTRS < 2, target, -1, "stash before Evict");
      if (!outcome[eid].ecomp) fail("Evict on an offer got no Comp");
      distance = int'(outcome[eid].d4_cycle - outcome[sid].d4_cycle);
      if (distance < 8) distances[distance] = 1'b1;
      expect_slot0(line, DIR_STASH, target, "offer after Evict");
      stash_pass(DOP_STASH_CONFIRM, line, target, 0, pid);
      drain();
      expect_slot0(line, DIR_OWN, target, "confirmed after Evict");

      // an Evict just ahead of the lookup acts on the old entry
      line = make_line(1410 + gap, set);
      lookup(REQ_READ_SHARED, line, target, 0, id);
      lookup(REQ_READ_SHARED, line, other, 0, id);
      drain();
      evict(line, target, 0, eid);
      stash(line, target, gap, sid);
      drain();
      expect_stash(sid, RPL_COMP, 1'b1, "stash after Evict");
      if (NUM_PTRS >= 2) expect_stash_job(sid, SNP_INV, 1'b0, other, target, "stash after Evict");
      expect_slot0(line, DIR_STASH, target, "offer behind Evict");
      stash_pass(DOP_STASH_FREE, line, target, 0, pid);
      drain();
      expect_entry(line, DIR_INV, 0, "freed behind Evict");

      // a pass right behind its lookup sees the offer through the window
      line = make_line(1420 + gap, set);
      lookup(REQ_READ_UNIQUE, line, other, 0, id);
      drain();
      stash(line, target, 0, sid);
      stash_pass(gap % 2 ? DOP_STASH_FREE : DOP_STASH_CONFIRM, line, target, gap, pid);
      evict(line, other, 0, eid);
      drain();
      expect_pass(pid, 1'b1, "pass behind lookup");
      if (gap % 2) expect_entry(line, DIR_INV, 0, "freed behind lookup");
      else expect_slot0(line, DIR_OWN, target, "confirmed behind lookup");
    end
    for (int d = 1; d <= 4; d++)
      if (!distances[d]) fail($sformatf("no Evict reached D3 %0d cycles after its lookup", d));
    if (stash_evicts < 6) fail($sformatf("only %0d Evicts met an offer", stash_evicts));
  endtask

  function automatic bit line_in_use(input logic [LINE_W-1:0] line);
    line_in_use = 1'b0;
    foreach (top_q[i]) if (top_q[i].line == line) line_in_use = 1'b1;
    foreach (aop_q[i]) if (aop_q[i].line == line) line_in_use = 1'b1;
    foreach (flight[i]) if (flight[i].op.line == line) line_in_use = 1'b1;
  endfunction

  // a pass for every open offer, so that no way stays held
  task automatic close_offers();
    int id;
    logic [LINE_W-1:0] open_lines[$];
    foreach (offer_state[line]) if (offer_state[line] == OFFER_OPEN) open_lines.push_back(line);
    foreach (open_lines[i]) begin
      offer_state[open_lines[i]] = OFFER_PASS;
      issue(make_op(
            1'b1,
            rnd(
                2
            ) ? DOP_STASH_CONFIRM : DOP_STASH_FREE,
            REQ_WRITE_STASH,
            open_lines[i],
            offer_target[open_lines[i]],
            rnd(
                NUM_TRK - 2)
            ), -1, id);
    end
    drain();
    if (offer_state.size() != 0) fail($sformatf("%0d offers left open", offer_state.size()));
  endtask

  task automatic random_op(input bit top);
    int id;
    int pick;
    int new_pick;
    int agent;
    logic [LINE_W-1:0] line;
    logic [REQ_OP_W-1:0] opcode;
    logic [DOP_W-1:0] kind;
    line  = make_line(rnd(num_tags), hot_sets[rnd(num_hot_sets)]);
    agent = rnd(num_agents);
    if (rnd(8) == 0) agent = NUM_CA - 1 - rnd(2);
    pick = rnd(100);
    kind = DOP_LOOKUP;
    if (read_heavy && pick < 70) pick = 0;
    new_pick = rnd(100);
    if (new_pick < stash_rate) begin
      opcode = REQ_WRITE_STASH;
    end else if (new_pick < stash_rate + atomic_rate) begin
      opcode = rnd(2) ? REQ_ATOMIC_ALU : REQ_ATOMIC_CAS;
    end else if (pick < 30) opcode = REQ_READ_SHARED;
    else if (pick < 42) opcode = REQ_READ_UNIQUE;
    else if (pick < 50) opcode = REQ_UPGRADE;
    else if (pick < 58) opcode = REQ_WRITE_BACK;
    else if (pick < 64) opcode = REQ_READ_ONCE;
    else if (pick < 70) opcode = REQ_WRITE_PARTIAL;
    else if (pick < 90) begin
      kind   = DOP_EVICT;
      opcode = REQ_EVICT;
    end else if (pick < 96) begin
      kind   = DOP_REMOVE;
      opcode = REQ_EVICT;
    end else if (pick < 98) begin
      kind   = DOP_CLEAR;
      opcode = REQ_EVICT;
    end else begin
      kind   = rnd(2) ? DOP_SCRUB : DOP_FLUSH;
      opcode = REQ_EVICT;
    end
    if (kind == DOP_FLUSH) begin
      line = make_line(0, line[LINE_SET_LSB+:SET_W]);
      top  = 1'b1;
    end
    if (opcode == REQ_READ_ONCE || opcode == REQ_WRITE_PARTIAL) agent = NUM_CA + rnd(NUM_IO);
    if (opcode == REQ_ATOMIC_ALU || opcode == REQ_ATOMIC_CAS)
      agent = rnd(2) ? NUM_CA + rnd(NUM_IO) : rnd(num_agents);
    if (opcode == REQ_WRITE_STASH) agent = rnd((num_agents < NUM_CA) ? num_agents : NUM_CA);
    // the stash tracker's line lock
    if (offer_state.exists(line)) begin
      if (offer_state[line] == OFFER_OPEN && rnd(3) == 0) begin
        kind = rnd(2) ? DOP_STASH_CONFIRM : DOP_STASH_FREE;
        opcode = REQ_WRITE_STASH;
        agent = offer_target[line];
        top = 1'b1;
        offer_state[line] = OFFER_PASS;
      end else if (kind != DOP_SCRUB) begin
        kind   = DOP_EVICT;
        opcode = REQ_EVICT;
        if (rnd(2) == 0) agent = offer_target[line];
      end
    end else if (opcode == REQ_WRITE_STASH) begin
      // an op of the line still queued or in flight could reach the offer
      if (line_in_use(line)) opcode = REQ_READ_SHARED;
      else begin
        offer_state[line]  = OFFER_LOOKUP;
        offer_target[line] = AGENT_W'(agent);
      end
    end
    if (!top && (kind == DOP_REMOVE || kind == DOP_CLEAR)) top = 1'b1;
    issue(make_op(top, kind, opcode, line, agent, rnd(NUM_TRK - 2)), -1, id);
  endtask

  task automatic test_random();
    int issued;
    resv_random = 1'b1;
    mode_random = 1'b1;
    issued = 0;
    for (int phase = 0; phase < 4; phase++) begin
      num_hot_sets = 1 + rnd(3);
      for (int i = 0; i < num_hot_sets; i++) hot_sets[i] = SET_W'(rnd(NUM_SETS));
      num_tags   = NUM_WAYS + 2 + rnd(NUM_WAYS);
      num_agents = (NUM_CA < 12) ? NUM_CA : 6 + rnd(10);
      // one phase mostly reads few lines from many agents, so pointer lists overflow at
      // every size
      read_heavy = phase == 2;
      if (read_heavy) begin
        num_tags   = 2 + rnd(4);
        num_agents = (NUM_CA < 3 * NUM_PTRS + 8) ? NUM_CA : 3 * NUM_PTRS + rnd(8);
      end
      top_rate   = 20 + rnd(70);
      aop_rate   = 20 + rnd(70);
      lock_min   = 6;
      lock_span  = 10 + rnd(60);
      vic_span   = 5 + rnd(40);
      while (issued < (phase + 1) * ops_target / 4) begin
        @(posedge clk);
        if (top_q.size() < 2 && rnd(100) < top_rate) begin
          random_op(1'b1);
          issued++;
        end
        if (aop_q.size() < 2 && rnd(100) < aop_rate) begin
          random_op(1'b0);
          issued++;
        end
      end
      drain();
      close_offers();
    end
    if (stash_seen[0] == 0 || stash_seen[1] == 0 || stash_seen[2] == 0)
      fail($sformatf("stash ops seen %0d/%0d/%0d", stash_seen[0], stash_seen[1], stash_seen[2]));
    if (counted_seen == 0 || coarse_seen == 0 || coarse_jobs == 0)
      fail($sformatf("counted %0d, coarse %0d, coarse jobs %0d", counted_seen, coarse_seen,
                     coarse_jobs));
    foreach (hot_sets[i]) if (i < num_hot_sets) audit_set(hot_sets[i], "random");
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "dir_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops_target)) ops_target = 4000;
    rng_state = rng_state ^ (64'(seed) * 64'h2545f4914f6cdd1d);
    void'(rnd(1));
    for (int s = 0; s < NUM_SETS; s++) begin
      m_plru[s] = '0;
      lock_mask[s] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        m_state[slot_index(SET_W'(s), w)] = DIR_INV;
        m_tag[slot_index(SET_W'(s), w)]   = '0;
        m_shr[slot_index(SET_W'(s), w)]   = '0;
        m_err[slot_index(SET_W'(s), w)]   = 0;
      end
    end
    for (int v = 0; v < NUM_VIC; v++) begin
      vic_release_at[v]  = -1;
      resv_release_at[v] = -1;
    end
    d4_expect.valid = 1'b0;
    for (int v = 0; v < NUM_VIC; v++) vjob_owed[v].valid = 1'b0;

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (s_top_ready !== 1'b0 || s_aop_ready !== 1'b0) fail("ready during the init sweep");
    wait (init_done === 1'b1);
    if (cycle < longint'(NUM_SETS)) fail($sformatf("init_done after %0d cycles", cycle));
    @(posedge clk);
    last_issue = cycle;

    case (test_name)
      "dir_same_set_back_to_back": test_same_set_back_to_back();
      "dir_alloc_free_race": test_alloc_free_race();
      "dir_overflow_return": test_overflow_return();
      "dir_count_zero": test_count_zero();
      "dir_dr3_victim_pending": test_dr3_victim_pending();
      "dir_dr4_busy_way": test_dr4_busy_way();
      "dir_ecc": test_ecc();
      "dir_random": test_random();
      "dir_stash": test_stash();
      "dir_stash_evict": test_stash_evict();
      "dir_coarse_ops": test_coarse_ops();
      "dir_coarse_same_set": test_coarse_same_set();
      "dir_coarse_alloc_free_race": test_coarse_alloc_free_race();
      "dir_coarse_flush": test_coarse_flush();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    check_pending();
    repeat (4) @(posedge clk);
    for (int v = 0; v < NUM_VIC; v++)
      if (vjob_owed[v].valid) fail($sformatf("victim of op %0d never sent its job", vjob_owed[v].id));

    if (checked < 20) fail($sformatf("only %0d checks made", checked));
    $display(
        "%s seed %0d: %0d ops, %0d checks, %0d jobs, %0d reads, %0d victims, bounces %0d/%0d/%0d, %0d ECC events, %0d counted entries, %0d coarse entries, %0d coarse jobs, %0d set audits, %0d flushes (%0d coarse), %0d victim jobs (%0d coarse), stash %0d/%0d/%0d, %0d Evicts on offers",
        test_name, seed, next_id, checked, jobs, reads, victims, bounces[0], bounces[1], bounces[2],
        ecc_events, counted_seen, coarse_seen, coarse_jobs, audits, flushes, coarse_flushes,
        victim_jobs, coarse_victim_jobs,
        stash_seen[0], stash_seen[1],
        stash_seen[2], stash_evicts);
    if (errors != 0) begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("TEST %s PASSED", test_name);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(64'd10 * (64'(NUM_SETS) + 64'd400000));
    $display("TEST %s FAILED (watchdog)", test_name);
    $fatal(1, "%s: time-out", test_name);
  end

endmodule
