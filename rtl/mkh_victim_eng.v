// Victim trackers: back-invalidation, owner recall and write-back of replaced entries.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_victim_eng #(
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
    vc_valid,
    vc_sel,
    vc_line,
    vc_state,
    vc_shr,
    vc_link,
    alloc_link,
    probe_line,
    probe_match,
    snp_done,
    snp_sum_data,
    wr_done,
    dbuf_busy,
    amo_job_req,
    amo_job_done,
    m_tjob_valid,
    m_tjob_ready,
    m_tjob_trk,
    m_tjob_opcode,
    m_tjob_line,
    m_tjob_mode,
    m_tjob_list,
    m_tjob_excl_valid,
    m_tjob_excl,
    m_tjob_fwd_id,
    m_tjob_fwd_txn,
    mreq_req,
    mreq_grant,
    mreq_held,
    vic_free,
    vic_live,
    vic_line,
    vic_has_succ,
    vic_done
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam JOB_W = SNP_OP_W + SJOB_MODE_W + SHR_W + LINE_W;
  localparam [TRK_W-1:0] FIRST_VIC = NUM_REQ_TRK[TRK_W-1:0];

  input wire clk;
  input wire rst;

  // creation in D4
  input wire vc_valid;
  input wire [NUM_VIC-1:0] vc_sel;
  input wire [LINE_W-1:0] vc_line;
  input wire [STATE_W-1:0] vc_state;
  input wire [SHR_W-1:0] vc_shr;
  input wire vc_link;  // a waiting head is placed behind the new victim

  // chain and CAM
  input wire [NUM_VIC-1:0] alloc_link;
  input wire [LINE_W-1:0] probe_line;
  output wire [NUM_VIC-1:0] probe_match;

  // completions
  input wire [NUM_VIC-1:0] snp_done;
  input wire [NUM_VIC-1:0] snp_sum_data;
  input wire [NUM_VIC-1:0] wr_done;
  input wire [NUM_VIC-1:0] dbuf_busy;

  // home buffer copy of a home-owned victim
  output wire [NUM_VIC-1:0] amo_job_req;
  input wire [NUM_VIC-1:0] amo_job_done;

  // snoop jobs
  output wire m_tjob_valid;
  input wire m_tjob_ready;
  output wire [TRK_W-1:0] m_tjob_trk;
  output wire [SNP_OP_W-1:0] m_tjob_opcode;
  output wire [LINE_W-1:0] m_tjob_line;
  output wire [SJOB_MODE_W-1:0] m_tjob_mode;
  output wire [SHR_W-1:0] m_tjob_list;
  output wire m_tjob_excl_valid;
  output wire [AGENT_W-1:0] m_tjob_excl;
  output wire [AGENT_W-1:0] m_tjob_fwd_id;
  output wire [TXN_W-1:0] m_tjob_fwd_txn;

  // memory writes, through the tracker memory arbiter
  output wire [NUM_VIC-1:0] mreq_req;
  input wire [NUM_VIC-1:0] mreq_grant;
  input wire [NUM_VIC-1:0] mreq_held;

  // state
  output wire [NUM_VIC-1:0] vic_free;
  output wire [NUM_VIC-1:0] vic_live;
  output wire [NUM_VIC*LINE_W-1:0] vic_line;
  output wire [NUM_VIC-1:0] vic_has_succ;
  output wire [NUM_VIC-1:0] vic_done;

  // REGISTERS
  reg [NUM_VIC-1:0] busy_reg;
  reg [NUM_VIC-1:0] live_reg;
  reg [NUM_VIC-1:0] has_succ_reg;
  reg [NUM_VIC-1:0] job_need_reg;
  reg [NUM_VIC-1:0] job_sent_reg;
  reg [NUM_VIC-1:0] snp_seen_reg;
  reg [NUM_VIC-1:0] wr_sent_reg;
  reg [NUM_VIC-1:0] wr_seen_reg;
  reg [NUM_VIC-1:0] copy_reg;  // home buffer line copied into the data buffer
  reg [NUM_VIC*LINE_W-1:0] line_reg;
  reg [NUM_VIC*STATE_W-1:0] state_reg;
  reg [NUM_VIC*SHR_W-1:0] shr_reg;

  wire [NUM_VIC-1:0] job_grant;
  wire [NUM_VIC-1:0] job_held;
  wire [NUM_VIC-1:0] job_req;
  wire [NUM_VIC*JOB_W-1:0] job_payload;
  wire [NUM_VIC-1:0] release_lock;
  wire [NUM_VIC-1:0] free_ok;

  // WHAT A NEW VICTIM MUST SNOOP
  reg vc_any_slot;
  integer s;

  always @(*) begin
    vc_any_slot = 1'b0;
    for (s = 0; s < NUM_PTRS; s = s + 1) begin
      vc_any_slot = vc_any_slot | vc_shr[s*SLOT_W+SLOT_VALID_BIT];
    end
  end

  // A home-owned entry needs no snoop. Its line is copied from the home buffer instead.
  wire vc_job = ((vc_state == DIR_PTR) && vc_any_slot) || (vc_state == DIR_CNT)
      || (vc_state == DIR_COARSE) || (vc_state == DIR_OWN);

  // PER VICTIM FLOW
  genvar v;
  generate
    for (v = 0; v < NUM_VIC; v = v + 1) begin : g_vic
      wire [STATE_W-1:0] state = state_reg[v*STATE_W+:STATE_W];
      wire [SHR_W-1:0] shr = shr_reg[v*SHR_W+:SHR_W];
      wire [LINE_W-1:0] line = line_reg[v*LINE_W+:LINE_W];
      wire own = state == DIR_OWN;
      wire coarse = state == DIR_COARSE;
      wire [SJOB_MODE_W-1:0] job_mode = (state == DIR_CNT) ? SJOB_BCAST :
          coarse ? SJOB_COARSE : SJOB_LIST;
      wire sum_data = snp_sum_data[v];
      wire home = state == DIR_HOME;

      // an owner is recalled from slot 0
      wire [SHR_W-1:0] owner_list = {{(SHR_W - SLOT_W) {1'b0}}, 1'b1, shr[PTR_W-1:0]};
      // a coarse job carries the victim's groups, and like every victim job leaves nobody out
      wire [SHR_W-1:0] group_list = {{(SHR_W - NUM_GROUPS) {1'b0}}, shr[SHR_GROUP_LSB+:NUM_GROUPS]};
      wire [SNP_OP_W-1:0] job_opcode = own ? SNP_INV_DATA : SNP_INV;
      wire [SHR_W-1:0] job_list = own ? owner_list : coarse ? group_list : shr;

      wire create = vc_valid && vc_sel[v];
      wire snp_ok = !job_need_reg[v] || snp_seen_reg[v];
      wire wr_need = (snp_seen_reg[v] && sum_data) || (home && copy_reg[v]);
      wire wr_done_now = wr_sent_reg[v] && !mreq_held[v];

      assign job_req[v] = busy_reg[v] && job_need_reg[v] && !job_sent_reg[v];
      assign job_payload[v*JOB_W+:JOB_W] = {job_opcode, job_mode, job_list, line};
      assign mreq_req[v] = wr_need && !wr_sent_reg[v];

      assign amo_job_req[v] = busy_reg[v] && home && !copy_reg[v];
      assign release_lock[v] = live_reg[v] && snp_ok && (!home || copy_reg[v])
          && (!wr_need || wr_done_now);
      assign free_ok[v] = busy_reg[v] && !live_reg[v] && (!wr_sent_reg[v] || wr_seen_reg[v])
          && !dbuf_busy[v] && !mreq_held[v] && !job_held[v];

      assign probe_match[v] = live_reg[v] && (line == probe_line);

      always @(posedge clk) begin
        if (rst) begin
          busy_reg[v] <= 1'b0;
          live_reg[v] <= 1'b0;
          has_succ_reg[v] <= 1'b0;
          job_need_reg[v] <= 1'b0;
          job_sent_reg[v] <= 1'b0;
          snp_seen_reg[v] <= 1'b0;
          wr_sent_reg[v] <= 1'b0;
          wr_seen_reg[v] <= 1'b0;
          copy_reg[v] <= 1'b0;
        end else if (create) begin
          busy_reg[v] <= 1'b1;
          live_reg[v] <= 1'b1;
          has_succ_reg[v] <= vc_link || alloc_link[v];
          job_need_reg[v] <= vc_job;
          job_sent_reg[v] <= 1'b0;
          snp_seen_reg[v] <= 1'b0;
          wr_sent_reg[v] <= 1'b0;
          wr_seen_reg[v] <= 1'b0;
          copy_reg[v] <= 1'b0;
        end else begin
          if (free_ok[v]) begin
            busy_reg[v] <= 1'b0;
          end
          if (release_lock[v]) begin
            live_reg[v] <= 1'b0;
          end
          if (alloc_link[v]) begin
            has_succ_reg[v] <= 1'b1;
          end
          if (job_grant[v]) begin
            job_sent_reg[v] <= 1'b1;
          end
          if (snp_done[v]) begin
            snp_seen_reg[v] <= 1'b1;
          end
          if (mreq_grant[v]) begin
            wr_sent_reg[v] <= 1'b1;
          end
          if (wr_done[v]) begin
            wr_seen_reg[v] <= 1'b1;
          end
          if (amo_job_done[v]) begin
            copy_reg[v] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (create) begin
          line_reg[v*LINE_W+:LINE_W] <= vc_line;
          state_reg[v*STATE_W+:STATE_W] <= vc_state;
          shr_reg[v*SHR_W+:SHR_W] <= vc_shr;
        end
      end
    end
  endgenerate

  // SNOOP JOB OUTPUT
  wire job_idx;
  wire [JOB_W-1:0] job_data;
  wire job_hi;

  mkh_trk_oarb #(
      .N(NUM_VIC),
      .W(JOB_W),
      .TWO_CLASS(0)
  ) u_job (
      .clk    (clk),
      .rst    (rst),
      .req_hi ({NUM_VIC{1'b0}}),
      .req_lo (job_req),
      .payload(job_payload),
      .grant  (job_grant),
      .held   (job_held),
      .m_valid(m_tjob_valid),
      .m_ready(m_tjob_ready),
      .m_hi   (job_hi),
      .m_idx  (job_idx),
      .m_data (job_data)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Victim jobs use only the arbiter's single class.
  wire unused_hi = job_hi;
  // verilator lint_on UNUSEDSIGNAL

  assign m_tjob_trk = FIRST_VIC + {{(TRK_W - 1) {1'b0}}, job_idx};
  assign {m_tjob_opcode, m_tjob_mode, m_tjob_list, m_tjob_line} = job_data;
  assign m_tjob_excl_valid = 1'b0;
  assign m_tjob_excl = {AGENT_W{1'b0}};
  assign m_tjob_fwd_id = {AGENT_W{1'b0}};
  assign m_tjob_fwd_txn = {TXN_W{1'b0}};

  // STATE OUT
  assign vic_free = ~busy_reg;
  assign vic_live = live_reg;
  assign vic_line = line_reg;
  assign vic_has_succ = has_succ_reg;
  assign vic_done = release_lock;

endmodule
