// Admission: request checks, tracker allocation, protocol retry and credit grants.
// Every unit takes the full parameter set and shared include, and uses part of them.
// verilator lint_off UNUSEDPARAM
module mkh_admit #(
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
    cfg_low_weight,
    cfg_high_reserve,
    cfg_stash_en,
    hold,
    s_areq_valid,
    s_areq_ready,
    s_areq_opcode,
    s_areq_src,
    s_areq_txn,
    s_areq_addr,
    s_areq_qos,
    s_areq_granted,
    s_areq_amo_op,
    s_areq_amo_size,
    s_areq_stash_tgt,
    probe_line,
    probe_hit,
    probe_tail,
    probe_tail_amo,
    amo_probe_hit,
    trk_free,
    alloc_valid,
    alloc_trk,
    alloc_opcode,
    alloc_src,
    alloc_txn,
    alloc_addr,
    alloc_qos,
    alloc_res,
    alloc_amo_op,
    alloc_amo_size,
    alloc_stash_tgt,
    alloc_pred_valid,
    alloc_pred,
    m_aop_valid,
    m_aop_ready,
    m_aop_kind,
    m_aop_trk,
    m_aop_opcode,
    m_aop_line,
    m_aop_agent,
    m_aop_txn,
    ecomp_release,
    m_arsp_valid,
    m_arsp_ready,
    m_arsp_opcode,
    m_arsp_tgt,
    m_arsp_txn,
    m_arsp_status,
    m_arsp_qos,
    aerr_valid,
    aerr_code,
    aerr_src,
    aerr_txn,
    aerr_addr
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;
  input wire [SLICE_W-1:0] slice_id;
  input wire init_done;

  // configuration
  input wire [QOS_WEIGHT_W-1:0] cfg_low_weight;
  input wire [TRK_W-1:0] cfg_high_reserve;
  input wire cfg_stash_en;

  // flush: every request but an Evict is retried and no grant is sent
  input wire hold;

  // requests from the mesh port
  input wire s_areq_valid;
  output wire s_areq_ready;
  input wire [REQ_OP_W-1:0] s_areq_opcode;
  input wire [AGENT_W-1:0] s_areq_src;
  input wire [TXN_W-1:0] s_areq_txn;
  input wire [ADDR_W-1:0] s_areq_addr;
  input wire s_areq_qos;
  input wire s_areq_granted;
  input wire [AMO_OP_W-1:0] s_areq_amo_op;
  input wire [AMO_SIZE_W-1:0] s_areq_amo_size;
  input wire [AGENT_W-1:0] s_areq_stash_tgt;

  // tracker CAM probe
  output wire [LINE_W-1:0] probe_line;
  input wire probe_hit;
  input wire [TRK_W-1:0] probe_tail;
  input wire probe_tail_amo;
  input wire amo_probe_hit;  // the line is resident in the home buffer

  // tracker allocation
  // The victim trackers' bits belong to the directory's victim choice.
  // verilator lint_off UNUSEDSIGNAL
  input wire [NUM_TRK-1:0] trk_free;
  // verilator lint_on UNUSEDSIGNAL
  output wire alloc_valid;
  output wire [TRK_W-1:0] alloc_trk;
  output wire [REQ_OP_W-1:0] alloc_opcode;
  output wire [AGENT_W-1:0] alloc_src;
  output wire [TXN_W-1:0] alloc_txn;
  output wire [ADDR_W-1:0] alloc_addr;
  output wire alloc_qos;
  output wire alloc_res;
  output wire [AMO_OP_W-1:0] alloc_amo_op;
  output wire [AMO_SIZE_W-1:0] alloc_amo_size;
  output wire [AGENT_W-1:0] alloc_stash_tgt;  // zero unless the request goes on as a WriteStash
  output wire alloc_pred_valid;
  output wire [TRK_W-1:0] alloc_pred;

  // directory ops, new lookups and Evicts
  output wire m_aop_valid;
  input wire m_aop_ready;
  output wire [DOP_W-1:0] m_aop_kind;
  output wire [TRK_W-1:0] m_aop_trk;
  output wire [REQ_OP_W-1:0] m_aop_opcode;
  output wire [LINE_W-1:0] m_aop_line;
  output wire [AGENT_W-1:0] m_aop_agent;
  output wire [TXN_W-1:0] m_aop_txn;

  // Evict completion space
  input wire ecomp_release;

  // responses to the mesh port
  output wire m_arsp_valid;
  input wire m_arsp_ready;
  output wire [RSPO_OP_W-1:0] m_arsp_opcode;
  output wire [AGENT_W-1:0] m_arsp_tgt;
  output wire [TXN_W-1:0] m_arsp_txn;
  output wire [STS_W-1:0] m_arsp_status;
  output wire m_arsp_qos;

  // request error log
  output wire aerr_valid;
  output wire [AERR_W-1:0] aerr_code;
  output wire [AGENT_W-1:0] aerr_src;
  output wire [TXN_W-1:0] aerr_txn;
  output wire [ADDR_W-1:0] aerr_addr;


  // LOCAL SIZES
  // An agent holds at most 31 retried requests of one class waiting for a grant. A retry that
  // would pass that is a protocol violation, and the count saturates so the others stay intact.
  localparam RETRY_W = 5;
  localparam [RETRY_W-1:0] RETRY_MAX = {RETRY_W{1'b1}};
  localparam FREE_W = TRK_W + 1;
  localparam AVAIL_W = TRK_W + 3;
  localparam ECOMP_W = $clog2(ECOMP_DEPTH + 1);
  localparam [ECOMP_W-1:0] ECOMP_FULL = ECOMP_DEPTH;
  localparam ARSP_DEPTH = 4;
  localparam ARSP_W = RSPO_OP_W + AGENT_W + TXN_W + STS_W + 1;
  localparam GROUP = 16;
  localparam GROUPS = (NUM_REQ_TRK + GROUP - 1) / GROUP;
  localparam GROUP_CNT_W = 5;
  localparam NUM_CLASSES = 2;
  localparam [AGENT_W:0] CA_LIMIT = NUM_CA[AGENT_W:0];
  localparam [AGENT_W:0] AGENT_LIMIT = NUM_AGENTS[AGENT_W:0];
  localparam [AGENT_W-1:0] LAST_AGENT = AGENT_LIMIT[AGENT_W-1:0] - 1'b1;

  // DECODE
  wire [LINE_W-1:0] req_line = s_areq_addr[ADDR_W-1:OFFSET_W];
  wire src_caching = {1'b0, s_areq_src} < CA_LIMIT;
  wire src_known = {1'b0, s_areq_src} < AGENT_LIMIT;
  wire op_atomic = (s_areq_opcode == REQ_ATOMIC_ALU) || (s_areq_opcode == REQ_ATOMIC_CAS);
  wire op_evict = s_areq_opcode == REQ_EVICT;
  wire op_caching_only = (s_areq_opcode == REQ_READ_SHARED) ||
                         (s_areq_opcode == REQ_READ_UNIQUE) ||
                         (s_areq_opcode == REQ_UPGRADE) ||
                         (s_areq_opcode == REQ_WRITE_BACK) ||
                         op_evict;
  wire op_io_only = (s_areq_opcode == REQ_READ_ONCE) || (s_areq_opcode == REQ_WRITE_PARTIAL);
  wire op_stash = s_areq_opcode == REQ_WRITE_STASH;
  wire stash_tgt_caching = {1'b0, s_areq_stash_tgt} < CA_LIMIT;

  // ERROR CHECKS
  // Source and opcode first, then the WriteStash source and target, then the slice, then the
  // atomic operation, size and alignment.
  wire op_cas = s_areq_opcode == REQ_ATOMIC_CAS;
  wire amo_size_ok = op_cas ? (s_areq_amo_size != 2'd3) :
      ((s_areq_amo_size == AMO_SIZE_32) || (s_areq_amo_size == AMO_SIZE_64));
  wire amo_op_ok = op_cas || (s_areq_amo_op <= AMO_MAXU);
  wire [3:0] amo_low = s_areq_addr[3:0];
  wire amo_aligned = (s_areq_amo_size == AMO_SIZE_32) ? (amo_low[1:0] == 2'b00) :
      (s_areq_amo_size == AMO_SIZE_64) ? (amo_low[2:0] == 3'b000) : (amo_low == 4'b0000);
  wire amo_ok = amo_op_ok && amo_size_ok && amo_aligned;
  wire opcode_ok = src_known && (op_atomic || op_stash ||
      (src_caching ? op_caching_only : op_io_only));
  wire stash_ok = !op_stash || (!src_caching && stash_tgt_caching);
  wire slice_ok = req_line[LINE_SLICE_LSB+:SLICE_W] == slice_id;
  wire req_error = !opcode_ok || !stash_ok || !slice_ok || (op_atomic && !amo_ok);
  wire [AERR_W-1:0] error_code = !opcode_ok ? AERR_OPCODE : !stash_ok ? AERR_STASH :
      !slice_ok ? AERR_ADDR : AERR_ATOMIC;

  // STASH ENABLE
  // With stashing off, a WriteStash goes on as a WritePartial from admission onwards.
  wire stash_served = op_stash && cfg_stash_en;
  wire [REQ_OP_W-1:0] served_opcode = (op_stash && !cfg_stash_en) ? REQ_WRITE_PARTIAL :
      s_areq_opcode;
  wire [AGENT_W-1:0] served_stash_tgt = stash_served ? s_areq_stash_tgt : {AGENT_W{1'b0}};

  // STATE
  reg aop_valid_reg;
  reg [DOP_W-1:0] aop_kind_reg;
  reg [TRK_W-1:0] aop_trk_reg;
  reg [REQ_OP_W-1:0] aop_opcode_reg;
  reg [LINE_W-1:0] aop_line_reg;
  reg [AGENT_W-1:0] aop_agent_reg;
  reg [TXN_W-1:0] aop_txn_reg;
  reg [ECOMP_W-1:0] ecomp_used_reg;
  reg [FREE_W-1:0] free_reg;  // free trackers two cycles ago
  reg alloc_d1_reg;
  reg alloc_d2_reg;
  reg grant_valid_reg;
  reg [AGENT_W-1:0] grant_agent_reg;
  reg grant_qos_reg;
  reg [QOS_WEIGHT_W-1:0] streak_reg;  // consecutive high grants
  reg aerr_valid_reg;
  reg [AERR_W-1:0] aerr_code_reg;
  reg [AGENT_W-1:0] aerr_src_reg;
  reg [TXN_W-1:0] aerr_txn_reg;
  reg [ADDR_W-1:0] aerr_addr_reg;

  // PER-CLASS VIEWS
  wire [FREE_W-1:0] resv_high;  // reservations of granted requests
  wire [FREE_W-1:0] resv_low;
  wire cand_valid_high;
  wire cand_valid_low;
  wire [AGENT_W-1:0] cand_agent_high;
  wire [AGENT_W-1:0] cand_agent_low;

  // RESPONSE QUEUE
  wire arsp_push_ready;
  wire arsp_push_valid;
  wire [ARSP_W-1:0] arsp_push_data;
  wire [ARSP_W-1:0] arsp_head;
  // The queue's fill level is not needed, its ready says enough.
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(ARSP_DEPTH+1)-1:0] arsp_count;
  // verilator lint_on UNUSEDSIGNAL

  // UNRESERVED FREE TRACKERS
  // The free count is two cycles old, so the allocations of those two cycles are taken off.
  wire [AVAIL_W-1:0] avail = {2'b00, free_reg} - {{(AVAIL_W - 1) {1'b0}}, alloc_d1_reg} -
      {{(AVAIL_W - 1) {1'b0}}, alloc_d2_reg} - {2'b00, resv_low} -
      {2'b00, resv_high};
  wire avail_neg = avail[AVAIL_W-1];
  wire avail_any = !avail_neg && (avail != {AVAIL_W{1'b0}});
  wire avail_low = !avail_neg && (avail > {3'b000, cfg_high_reserve});

  // PENDING RETRIES
  wire [NUM_AGENTS-1:0] pend_nz_high;
  wire [NUM_AGENTS-1:0] pend_nz_low;
  wire pend_any_high = |pend_nz_high;
  wire pend_any_low = |pend_nz_low;

  // ADMISSION DECISION
  wire aop_free = !aop_valid_reg || m_aop_ready;
  wire ecomp_full = ecomp_used_reg == ECOMP_FULL;

  // Under a flush hold a request is taken only while the op register is empty, so
  // Evicts leave every other D0 cycle to the flush walk.
  assign s_areq_ready = init_done && arsp_push_ready && !grant_valid_reg && aop_free &&
      !(op_evict && ecomp_full) && !(hold && aop_valid_reg);

  wire req_fire = s_areq_valid && s_areq_ready;
  wire resv_held = (s_areq_qos == QOS_HIGH) ? (resv_high != {FREE_W{1'b0}}) :
      (resv_low != {FREE_W{1'b0}});
  wire use_resv = s_areq_granted && resv_held;
  // A granted request that meets a flush is retried and gives its reservation back.
  wire tracker_ok = !hold && (use_resv ||
      (!pend_any_high && !pend_any_low && (s_areq_qos == QOS_HIGH ? avail_any : avail_low)));

  wire take_error = req_fire && req_error;
  wire take_evict = req_fire && !req_error && op_evict;
  wire take_alloc = req_fire && !req_error && !op_evict && tracker_ok;
  wire take_retry = req_fire && !req_error && !op_evict && !tracker_ok;
  wire take_resv = req_fire && use_resv;
  // An atomic on a resident line whose tail, if any, is an atomic too joins the
  // engine's queue and needs no lookup.
  wire take_res = op_atomic && amo_probe_hit && (!probe_hit || probe_tail_amo);
  wire take_lookup = take_alloc && !probe_hit && !take_res;

  // FREE TRACKER CHOICE
  // The free count guarantees a free tracker on every allocation, and only the checker reads this.
  // verilator lint_off UNUSEDSIGNAL
  wire free_found;
  // verilator lint_on UNUSEDSIGNAL
  wire [$clog2(NUM_REQ_TRK)-1:0] free_idx;

  mkh_find_first #(
      .N(NUM_REQ_TRK)
  ) u_free_pick (
      .req  (trk_free[NUM_REQ_TRK-1:0]),
      .base ({$clog2(NUM_REQ_TRK) {1'b0}}),
      .found(free_found),
      .idx  (free_idx)
  );

  wire [TRK_W-1:0] new_trk = {{(TRK_W - $clog2(NUM_REQ_TRK)) {1'b0}}, free_idx};

  // ALLOCATION OUT
  assign probe_line = req_line;
  assign alloc_valid = take_alloc;
  assign alloc_trk = new_trk;
  assign alloc_opcode = served_opcode;
  assign alloc_src = s_areq_src;
  assign alloc_txn = s_areq_txn;
  assign alloc_addr = s_areq_addr;
  assign alloc_qos = s_areq_qos;
  assign alloc_res = take_res;
  assign alloc_amo_op = s_areq_amo_op;
  assign alloc_amo_size = s_areq_amo_size;
  assign alloc_stash_tgt = served_stash_tgt;
  assign alloc_pred_valid = take_alloc && probe_hit;
  assign alloc_pred = probe_tail;

  // DIRECTORY OP REGISTER
  always @(posedge clk) begin
    if (rst) begin
      aop_valid_reg <= 1'b0;
    end else if (take_evict || take_lookup) begin
      aop_valid_reg <= 1'b1;
    end else if (m_aop_ready) begin
      aop_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_evict || take_lookup) begin
      aop_kind_reg   <= take_evict ? DOP_EVICT : DOP_LOOKUP;
      aop_trk_reg    <= take_evict ? {TRK_W{1'b0}} : new_trk;
      aop_opcode_reg <= served_opcode;
      aop_line_reg   <= req_line;
      aop_agent_reg  <= stash_served ? s_areq_stash_tgt : s_areq_src;
      aop_txn_reg    <= s_areq_txn;
    end
  end

  assign m_aop_valid  = aop_valid_reg;
  assign m_aop_kind   = aop_kind_reg;
  assign m_aop_trk    = aop_trk_reg;
  assign m_aop_opcode = aop_opcode_reg;
  assign m_aop_line   = aop_line_reg;
  assign m_aop_agent  = aop_agent_reg;
  assign m_aop_txn    = aop_txn_reg;

  // EVICT COMPLETION PLACES
  always @(posedge clk) begin
    if (rst) begin
      ecomp_used_reg <= {ECOMP_W{1'b0}};
    end else if (take_evict && !ecomp_release) begin
      ecomp_used_reg <= ecomp_used_reg + 1'b1;
    end else if (!take_evict && ecomp_release) begin
      ecomp_used_reg <= ecomp_used_reg - 1'b1;
    end
  end

  // FREE COUNT PIPELINE
  // Sixteen-bit group counts are registered, then summed as a tree in the next cycle.
  localparam SUM_GROUPS = 8;
  wire [GROUPS*GROUP-1:0] free_padded = {
    {(GROUPS * GROUP - NUM_REQ_TRK) {1'b0}}, trk_free[NUM_REQ_TRK-1:0]
  };
  wire [SUM_GROUPS*GROUP_CNT_W-1:0] group_cnt;

  genvar g;
  genvar k;
  generate
    for (g = 0; g < SUM_GROUPS; g = g + 1) begin : g_group
      if (g < GROUPS) begin : g_used
        wire [GROUP-1:0] bits = free_padded[g*GROUP+:GROUP];
        wire [8*2-1:0] sum2;
        wire [4*3-1:0] sum4;
        wire [2*4-1:0] sum8;
        reg [GROUP_CNT_W-1:0] cnt_reg;

        for (k = 0; k < 8; k = k + 1) begin : g_sum2
          assign sum2[2*k+:2] = {1'b0, bits[2*k]} + {1'b0, bits[2*k+1]};
        end
        for (k = 0; k < 4; k = k + 1) begin : g_sum4
          assign sum4[3*k+:3] = {1'b0, sum2[4*k+:2]} + {1'b0, sum2[4*k+2+:2]};
        end
        for (k = 0; k < 2; k = k + 1) begin : g_sum8
          assign sum8[4*k+:4] = {1'b0, sum4[6*k+:3]} + {1'b0, sum4[6*k+3+:3]};
        end

        always @(posedge clk) begin
          if (rst) begin
            cnt_reg <= {GROUP_CNT_W{1'b0}};
          end else begin
            cnt_reg <= {1'b0, sum8[3:0]} + {1'b0, sum8[7:4]};
          end
        end

        assign group_cnt[g*GROUP_CNT_W+:GROUP_CNT_W] = cnt_reg;
      end else begin : g_unused
        assign group_cnt[g*GROUP_CNT_W+:GROUP_CNT_W] = {GROUP_CNT_W{1'b0}};
      end
    end
  endgenerate

  wire [FREE_W-1:0] sum_a = {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[0+:GROUP_CNT_W]} +
      {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[GROUP_CNT_W+:GROUP_CNT_W]};
  wire [FREE_W-1:0] sum_b = {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[2*GROUP_CNT_W+:GROUP_CNT_W]} +
      {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[3*GROUP_CNT_W+:GROUP_CNT_W]};
  wire [FREE_W-1:0] sum_c = {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[4*GROUP_CNT_W+:GROUP_CNT_W]} +
      {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[5*GROUP_CNT_W+:GROUP_CNT_W]};
  wire [FREE_W-1:0] sum_d = {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[6*GROUP_CNT_W+:GROUP_CNT_W]} +
      {{(FREE_W - GROUP_CNT_W) {1'b0}}, group_cnt[7*GROUP_CNT_W+:GROUP_CNT_W]};
  wire [FREE_W-1:0] free_sum = (sum_a + sum_b) + (sum_c + sum_d);

  always @(posedge clk) begin
    if (rst) begin
      free_reg <= {FREE_W{1'b0}};
      alloc_d1_reg <= 1'b0;
      alloc_d2_reg <= 1'b0;
    end else begin
      free_reg <= free_sum;
      alloc_d1_reg <= take_alloc;
      alloc_d2_reg <= alloc_d1_reg;
    end
  end

  // GRANT COMMIT
  // A class whose grant was committed last cycle has a stale candidate and waits one cycle.
  wire force_low = streak_reg >= cfg_low_weight;
  wire grant_slot_free = !grant_valid_reg || arsp_push_ready;
  wire commit_high = !hold && grant_slot_free && cand_valid_high && avail_any &&
      !(force_low && pend_any_low);
  wire commit_low = !hold && grant_slot_free && cand_valid_low && avail_low && (force_low || !pend_any_high);
  wire [NUM_CLASSES-1:0] commit = {commit_high, commit_low};

  always @(posedge clk) begin
    if (rst) begin
      grant_valid_reg <= 1'b0;
    end else if (commit_high || commit_low) begin
      grant_valid_reg <= 1'b1;
    end else if (arsp_push_ready) begin
      grant_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (commit_high) begin
      grant_agent_reg <= cand_agent_high;
      grant_qos_reg   <= QOS_HIGH;
    end else if (commit_low) begin
      grant_agent_reg <= cand_agent_low;
      grant_qos_reg   <= QOS_LOW;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      streak_reg <= {QOS_WEIGHT_W{1'b0}};
    end else if (commit_low) begin
      streak_reg <= {QOS_WEIGHT_W{1'b0}};
    end else if (commit_high && (streak_reg != {QOS_WEIGHT_W{1'b1}})) begin
      streak_reg <= streak_reg + 1'b1;
    end
  end

  // RESERVATIONS AND ROUND ROBIN PER CLASS
  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_class
      localparam [0:0] CLASS = c;
      reg [FREE_W-1:0] resv_reg;
      reg cand_valid_reg;
      reg [AGENT_W-1:0] cand_agent_reg;
      reg [AGENT_W-1:0] rr_base_reg;  // first agent of the next search
      wire consume = take_resv && (s_areq_qos == CLASS);
      wire [NUM_AGENTS-1:0] pend_nz = (CLASS == QOS_HIGH) ? pend_nz_high : pend_nz_low;
      wire search_found;
      wire [AGENT_W-1:0] search_agent;

      always @(posedge clk) begin
        if (rst) begin
          resv_reg <= {FREE_W{1'b0}};
        end else if (commit[c] && !consume) begin
          resv_reg <= resv_reg + 1'b1;
        end else if (!commit[c] && consume) begin
          resv_reg <= resv_reg - 1'b1;
        end
      end

      mkh_find_first #(
          .N(NUM_AGENTS)
      ) u_search (
          .req  (pend_nz),
          .base (rr_base_reg),
          .found(search_found),
          .idx  (search_agent)
      );

      always @(posedge clk) begin
        if (rst) begin
          cand_valid_reg <= 1'b0;
          cand_agent_reg <= {AGENT_W{1'b0}};
          rr_base_reg <= {AGENT_W{1'b0}};
        end else begin
          cand_valid_reg <= search_found && !commit[c];
          cand_agent_reg <= search_agent;
          if (commit[c]) begin
            rr_base_reg <= (cand_agent_reg == LAST_AGENT) ? {AGENT_W{1'b0}} : cand_agent_reg + 1'b1;
          end
        end
      end
    end
  endgenerate

  assign resv_high = g_class[QOS_HIGH].resv_reg;
  assign resv_low = g_class[QOS_LOW].resv_reg;
  assign cand_valid_high = g_class[QOS_HIGH].cand_valid_reg;
  assign cand_valid_low = g_class[QOS_LOW].cand_valid_reg;
  assign cand_agent_high = g_class[QOS_HIGH].cand_agent_reg;
  assign cand_agent_low = g_class[QOS_LOW].cand_agent_reg;

  // PER-AGENT RETRY COUNTS
  // Read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire retry_overflow;
  // verilator lint_on UNUSEDSIGNAL
  wire [NUM_AGENTS-1:0] agent_overflow;

  genvar a;
  generate
    for (a = 0; a < NUM_AGENTS; a = a + 1) begin : g_agent
      reg [RETRY_W-1:0] high_reg;
      reg [RETRY_W-1:0] low_reg;
      wire retry_here = take_retry && (s_areq_src == a);
      wire high_up = retry_here && (s_areq_qos == QOS_HIGH);
      wire low_up = retry_here && (s_areq_qos == QOS_LOW);
      wire high_down = commit_high && (cand_agent_high == a);
      wire low_down = commit_low && (cand_agent_low == a);

      always @(posedge clk) begin
        if (rst) begin
          high_reg <= {RETRY_W{1'b0}};
        end else if (high_up && !high_down && (high_reg != RETRY_MAX)) begin
          high_reg <= high_reg + 1'b1;
        end else if (!high_up && high_down) begin
          high_reg <= high_reg - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          low_reg <= {RETRY_W{1'b0}};
        end else if (low_up && !low_down && (low_reg != RETRY_MAX)) begin
          low_reg <= low_reg + 1'b1;
        end else if (!low_up && low_down) begin
          low_reg <= low_reg - 1'b1;
        end
      end

      assign pend_nz_high[a] = high_reg != {RETRY_W{1'b0}};
      assign pend_nz_low[a] = low_reg != {RETRY_W{1'b0}};
      assign agent_overflow[a] = (high_up && !high_down && (high_reg == RETRY_MAX)) ||
          (low_up && !low_down && (low_reg == RETRY_MAX));
    end
  endgenerate

  assign retry_overflow = |agent_overflow;

  // RESPONSES
  // A grant waiting in its register goes first and holds new requests off for that cycle.
  wire [ARSP_W-1:0] grant_flit = {
    RSPO_GRANT, grant_agent_reg, {TXN_W{1'b0}}, STS_OK, grant_qos_reg
  };
  wire [ARSP_W-1:0] req_flit = {
    take_error ? RSPO_COMP : RSPO_RETRY,
    s_areq_src,
    s_areq_txn,
    take_error ? STS_REQ_ERR : STS_OK,
    s_areq_qos & ~take_error
  };

  assign arsp_push_valid = grant_valid_reg || take_error || take_retry;
  assign arsp_push_data  = grant_valid_reg ? grant_flit : req_flit;

  mkh_fifo #(
      .WIDTH(ARSP_W),
      .DEPTH(ARSP_DEPTH)
  ) u_arsp_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(arsp_push_valid),
      .s_ready(arsp_push_ready),
      .s_data (arsp_push_data),
      .m_valid(m_arsp_valid),
      .m_ready(m_arsp_ready),
      .m_data (arsp_head),
      .count  (arsp_count)
  );

  assign {m_arsp_opcode, m_arsp_tgt, m_arsp_txn, m_arsp_status, m_arsp_qos} = arsp_head;

  // ERROR LOG
  always @(posedge clk) begin
    if (rst) begin
      aerr_valid_reg <= 1'b0;
    end else begin
      aerr_valid_reg <= take_error;
    end
  end

  always @(posedge clk) begin
    if (take_error) begin
      aerr_code_reg <= error_code;
      aerr_src_reg  <= s_areq_src;
      aerr_txn_reg  <= s_areq_txn;
      aerr_addr_reg <= s_areq_addr;
    end
  end

  assign aerr_valid = aerr_valid_reg;
  assign aerr_code  = aerr_code_reg;
  assign aerr_src   = aerr_src_reg;
  assign aerr_txn   = aerr_txn_reg;
  assign aerr_addr  = aerr_addr_reg;

endmodule
