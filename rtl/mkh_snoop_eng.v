// Snoop engine: snoop jobs, pointer, broadcast and coarse fan-out, ack counting.
// Every unit takes the full parameter set and shared include, and uses part of them.
// verilator lint_off UNUSEDPARAM
module mkh_snoop_eng #(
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
    s_djob_valid,
    s_djob_trk,
    s_djob_opcode,
    s_djob_line,
    s_djob_mode,
    s_djob_list,
    s_djob_excl_valid,
    s_djob_excl,
    s_djob_fwd_id,
    s_djob_fwd_txn,
    s_tjob_valid,
    s_tjob_ready,
    s_tjob_trk,
    s_tjob_opcode,
    s_tjob_line,
    s_tjob_mode,
    s_tjob_list,
    s_tjob_excl_valid,
    s_tjob_excl,
    s_tjob_fwd_id,
    s_tjob_fwd_txn,
    m_snpo_valid,
    m_snpo_ready,
    m_snpo_opcode,
    m_snpo_tgt,
    m_snpo_htxn,
    m_snpo_line,
    m_snpo_fwd_id,
    m_snpo_fwd_txn,
    s_rspi_valid,
    s_rspi_opcode,
    s_rspi_src,
    s_rspi_htxn,
    s_rspi_state,
    s_rspi_fwd,
    s_rspi_evicting,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_beat,
    s_dati_state,
    s_dati_fwd,
    s_dati_evicting,
    snp_done,
    snp_sum
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // jobs from D3, always accepted
  input wire s_djob_valid;
  input wire [TRK_W-1:0] s_djob_trk;
  input wire [SNP_OP_W-1:0] s_djob_opcode;
  input wire [LINE_W-1:0] s_djob_line;
  input wire [SJOB_MODE_W-1:0] s_djob_mode;
  input wire [SHR_W-1:0] s_djob_list;
  input wire s_djob_excl_valid;
  input wire [AGENT_W-1:0] s_djob_excl;
  input wire [AGENT_W-1:0] s_djob_fwd_id;
  input wire [TXN_W-1:0] s_djob_fwd_txn;

  // jobs from victim trackers, and single-target stash offers from request trackers
  input wire s_tjob_valid;
  output wire s_tjob_ready;
  input wire [TRK_W-1:0] s_tjob_trk;
  input wire [SNP_OP_W-1:0] s_tjob_opcode;
  input wire [LINE_W-1:0] s_tjob_line;
  input wire [SJOB_MODE_W-1:0] s_tjob_mode;
  input wire [SHR_W-1:0] s_tjob_list;
  input wire s_tjob_excl_valid;
  input wire [AGENT_W-1:0] s_tjob_excl;
  input wire [AGENT_W-1:0] s_tjob_fwd_id;
  input wire [TXN_W-1:0] s_tjob_fwd_txn;

  // snoops to the mesh port
  output wire m_snpo_valid;
  input wire m_snpo_ready;
  output wire [SNP_OP_W-1:0] m_snpo_opcode;
  output wire [AGENT_W-1:0] m_snpo_tgt;
  output wire [TRK_W-1:0] m_snpo_htxn;
  output wire [LINE_W-1:0] m_snpo_line;
  output wire [AGENT_W-1:0] m_snpo_fwd_id;
  output wire [TXN_W-1:0] m_snpo_fwd_txn;

  // snoop responses
  input wire s_rspi_valid;
  input wire [RSPI_OP_W-1:0] s_rspi_opcode;
  // The home transaction ID names the job, so the responder is not needed.
  // verilator lint_off UNUSEDSIGNAL
  input wire [AGENT_W-1:0] s_rspi_src;
  // verilator lint_on UNUSEDSIGNAL
  input wire [TRK_W-1:0] s_rspi_htxn;
  input wire [LST_W-1:0] s_rspi_state;
  input wire s_rspi_fwd;
  input wire s_rspi_evicting;
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [LST_W-1:0] s_dati_state;
  input wire s_dati_fwd;
  input wire s_dati_evicting;

  // completions to trackers
  output wire [NUM_TRK-1:0] snp_done;
  output wire [NUM_TRK*SUM_W-1:0] snp_sum;


  // LOCAL SIZES
  localparam SLOT_IDX_W = (NUM_PTRS > 1) ? $clog2(NUM_PTRS) : 1;
  localparam ACK_W = CNT_W;
  localparam JOB_LIST_LSB = 0;
  localparam JOB_FWD_TXN_LSB = JOB_LIST_LSB + SHR_W;
  localparam JOB_FWD_ID_LSB = JOB_FWD_TXN_LSB + TXN_W;
  localparam JOB_LINE_LSB = JOB_FWD_ID_LSB + AGENT_W;
  localparam JOB_OP_LSB = JOB_LINE_LSB + LINE_W;
  localparam JOB_W = JOB_OP_LSB + SNP_OP_W;
  localparam [AGENT_W:0] CA_LIMIT = NUM_CA[AGENT_W:0];
  localparam [ACK_W-1:0] BCAST_ACKS = NUM_CA[ACK_W-1:0];
  localparam integer LAST_CA_ID = NUM_CA - 1;
  localparam integer NEXT_LAST_CA_ID = NUM_CA - 2;
  localparam [PTR_W-1:0] LAST_CA = LAST_CA_ID[PTR_W-1:0];
  localparam [PTR_W-1:0] NEXT_LAST_CA = NEXT_LAST_CA_ID[PTR_W-1:0];
  localparam [TRK_W-1:0] LAST_TRK = NUM_TRK[TRK_W-1:0] - 1'b1;
  localparam [TRK_W-1:0] VIC_FIRST = NUM_REQ_TRK[TRK_W-1:0];
  localparam GROUP_LIST = 0;
  localparam GROUP_BCAST = 1;
  localparam [PTR_W-1:0] GROUP_LOW = GROUP_SIZE - 1;  // agent bits within a group
  localparam [NUM_GROUPS-1:0] GROUPS_LIVE = {NUM_GROUPS{1'b1}} >> (NUM_GROUPS - GROUPS_USED);
  localparam STEP_SERVE = 0;
  localparam STEP_DLOAD = 1;
  localparam STEP_TJOB = 2;

  // JOB DECODE, D3 SIDE
  // The single-target test feeds m_snpo_valid in the D3 cycle, so it stays a few gates deep.
  wire [NUM_PTRS-1:0] djob_targets;
  wire [NUM_PTRS-1:0] tjob_targets;
  wire [PTR_W-1:0] djob_single_tgt;

  genvar i;
  generate
    for (i = 0; i < NUM_PTRS; i = i + 1) begin : g_slot
      wire [PTR_W-1:0] djob_ptr = s_djob_list[i*SLOT_W+:PTR_W];
      wire [PTR_W-1:0] tjob_ptr = s_tjob_list[i*SLOT_W+:PTR_W];
      assign djob_targets[i] = s_djob_list[i*SLOT_W+SLOT_VALID_BIT] &&
          !(s_djob_excl_valid && (s_djob_excl == {{(AGENT_W - PTR_W) {1'b0}}, djob_ptr}));
      assign tjob_targets[i] = s_tjob_list[i*SLOT_W+SLOT_VALID_BIT] &&
          !(s_tjob_excl_valid && (s_tjob_excl == {{(AGENT_W - PTR_W) {1'b0}}, tjob_ptr}));
    end
  endgenerate

  reg [PTR_W-1:0] single_tgt;
  reg [ACK_W-1:0] djob_list_acks;
  reg [ACK_W-1:0] tjob_list_acks;
  integer si;

  always @(*) begin
    single_tgt = {PTR_W{1'b0}};
    djob_list_acks = {ACK_W{1'b0}};
    tjob_list_acks = {ACK_W{1'b0}};
    for (si = 0; si < NUM_PTRS; si = si + 1) begin
      single_tgt = single_tgt | ({PTR_W{djob_targets[si]}} & s_djob_list[si*SLOT_W+:PTR_W]);
      djob_list_acks = djob_list_acks + {{(ACK_W - 1) {1'b0}}, djob_targets[si]};
      tjob_list_acks = tjob_list_acks + {{(ACK_W - 1) {1'b0}}, tjob_targets[si]};
    end
  end

  assign djob_single_tgt = single_tgt;

  wire djob_single = (s_djob_mode == SJOB_LIST) && (djob_targets != {NUM_PTRS{1'b0}}) &&
      ((djob_targets & (djob_targets - 1'b1)) == {NUM_PTRS{1'b0}});
  wire djob_skip = s_djob_excl_valid && ({1'b0, s_djob_excl} < CA_LIMIT);
  wire tjob_skip = s_tjob_excl_valid && ({1'b0, s_tjob_excl} < CA_LIMIT);
  wire djob_coarse = s_djob_mode == SJOB_COARSE;
  wire tjob_coarse = s_tjob_mode == SJOB_COARSE;
  wire [ACK_W-1:0] djob_acks = (s_djob_mode == SJOB_BCAST) ?
      BCAST_ACKS - {{(ACK_W - 1) {1'b0}}, djob_skip} : djob_list_acks;
  wire [ACK_W-1:0] tjob_acks = (s_tjob_mode == SJOB_BCAST) ?
      BCAST_ACKS - {{(ACK_W - 1) {1'b0}}, tjob_skip} : tjob_list_acks;
  wire djob_fwd = (s_djob_opcode == SNP_FWD_SHARED) || (s_djob_opcode == SNP_FWD_UNIQUE) ||
      (s_djob_opcode == SNP_FWD_ONCE);
  wire tjob_fwd = (s_tjob_opcode == SNP_FWD_SHARED) || (s_tjob_opcode == SNP_FWD_UNIQUE) ||
      (s_tjob_opcode == SNP_FWD_ONCE);

  // STATE
  reg tjob_ready_reg;
  reg hold_valid_reg;  // a pass-through snoop the channel refused
  reg [SNP_OP_W-1:0] hold_opcode_reg;
  reg [AGENT_W-1:0] hold_tgt_reg;
  reg [TRK_W-1:0] hold_htxn_reg;
  reg [LINE_W-1:0] hold_line_reg;
  reg [AGENT_W-1:0] hold_fwd_id_reg;
  reg [TXN_W-1:0] hold_fwd_txn_reg;
  reg issue_valid_reg;  // snoop chosen last cycle, job payload now out of the RAM
  reg [TRK_W-1:0] issue_trk_reg;
  reg issue_list_reg;
  reg [SLOT_IDX_W-1:0] issue_slot_reg;
  reg [PTR_W-1:0] issue_agent_reg;
  reg [JOB_W-1:0] vic_job_reg[0:NUM_VIC-1];
  reg issue_req_tjob_reg;  // the issued job came from a request tracker's job input

  // PER-TRACKER VIEWS
  // Read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  wire [NUM_TRK-1:0] busy;
  wire [NUM_TRK-1:0] coarse_left;
  // verilator lint_on UNUSEDSIGNAL
  wire [NUM_TRK-1:0] list_pend;
  wire [NUM_TRK-1:0] bcast_pend;
  wire [NUM_TRK*NUM_PTRS-1:0] list_left;
  wire [NUM_TRK*PTR_W-1:0] cursor;
  wire [NUM_TRK-1:0] skip_valid;
  wire [NUM_TRK*PTR_W-1:0] skip_agent;
  wire [NUM_TRK-1:0] req_tjob;
  wire [NUM_TRK*NUM_GROUPS-1:0] groups;

  // PASS-THROUGH FROM D3
  wire engine_idle = !hold_valid_reg && !issue_valid_reg && !(|list_pend) && !(|bcast_pend);
  wire pass_offer = s_djob_valid && djob_single && engine_idle;
  wire pass_refused = pass_offer && !m_snpo_ready;

  // GROUP CANDIDATES
  wire [TRK_W-1:0] list_sel;
  wire list_sel_valid;
  wire [TRK_W-1:0] bcast_sel;
  wire bcast_sel_valid;
  wire list_cand = list_sel_valid && list_pend[list_sel];
  wire bcast_cand = bcast_sel_valid && bcast_pend[bcast_sel];

  // TURNS
  // List jobs and the broadcast group alternate while both wait. The group holds broadcast and
  // coarse jobs. With B of them active, each gets a snoop at least once every 2*B channel
  // cycles, so a job of the group finishes issuing within 2*B*NUM_CA cycles of snoop credit
  // after it starts, B being at most NUM_TRK. A coarse job has at most NUM_CA snoops too.
  wire stage_free = !(hold_valid_reg || issue_valid_reg) || m_snpo_ready;
  wire [1:0] turn_req = {bcast_cand, list_cand} & {2{stage_free}};
  wire [1:0] turn_grant;
  // The one-hot grant is enough with two requesters.
  // verilator lint_off UNUSEDSIGNAL
  wire turn_idx;
  // verilator lint_on UNUSEDSIGNAL
  wire issue = |turn_req;
  wire serve_list = issue && turn_grant[GROUP_LIST];
  wire serve_bcast = issue && turn_grant[GROUP_BCAST];

  mkh_rr_arb #(
      .N(2)
  ) u_turn (
      .clk      (clk),
      .rst      (rst),
      .req      (turn_req),
      .advance  (issue),
      .grant    (turn_grant),
      .grant_idx(turn_idx)
  );

  // LIST SERVE
  wire [NUM_PTRS-1:0] list_rem = list_left[list_sel*NUM_PTRS+:NUM_PTRS];
  reg [SLOT_IDX_W-1:0] list_slot;
  integer li;

  always @(*) begin
    list_slot = {SLOT_IDX_W{1'b0}};
    for (li = NUM_PTRS - 1; li >= 0; li = li - 1) begin
      if (list_rem[li]) begin
        list_slot = li[SLOT_IDX_W-1:0];
      end
    end
  end

  // BROADCAST SERVE
  // For a broadcast skip_agent holds the agent just below the excluded one, so the jump test
  // needs no adder. A coarse job keeps the excluded agent itself there.
  wire [PTR_W-1:0] bcast_agent = cursor[bcast_sel*PTR_W+:PTR_W];
  wire [PTR_W-1:0] bcast_skip = skip_agent[bcast_sel*PTR_W+:PTR_W];
  wire bcast_jump = skip_valid[bcast_sel] && (bcast_agent == bcast_skip);
  wire [PTR_W-1:0] bcast_step = bcast_jump ? {{(PTR_W - 2) {1'b0}}, 2'd2} :
      {{(PTR_W - 1) {1'b0}}, 1'b1};
  wire [PTR_W-1:0] bcast_next = bcast_agent + bcast_step;
  wire bcast_last = bcast_jump ? (bcast_agent >= NEXT_LAST_CA) : (bcast_agent >= LAST_CA);

  // COARSE STEPS
  // A step finds the agent of a coarse job after a given one: the next agent of the same group,
  // else the first agent of the next set group, and the one after that if it is the excluded
  // agent. One step serves the selected job, and two find the first agent of a starting job.
  // The serve step ends at the cursors only, off the path from the selection to the job RAM.
  wire [3*NUM_GROUPS-1:0] step_groups;
  wire [2:0] step_start;
  wire [3*PTR_W-1:0] step_agent;
  wire [2:0] step_skip_valid;
  wire [3*PTR_W-1:0] step_skip;
  wire [2:0] step_found;
  wire [3*PTR_W-1:0] step_next;

  genvar k;
  genvar f;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_step
      wire [NUM_GROUPS-1:0] live = step_groups[k*NUM_GROUPS+:NUM_GROUPS] & GROUPS_LIVE;
      wire [PTR_W-1:0] skip = step_skip[k*PTR_W+:PTR_W];
      wire [2*PTR_W-1:0] from = {skip, step_agent[k*PTR_W+:PTR_W]};
      wire [1:0] from_start = {1'b0, step_start[k]};
      wire [1:0] found;
      wire [2*PTR_W-1:0] next;

      // from the agent, and from the excluded agent
      for (f = 0; f < 2; f = f + 1) begin : g_from
        wire [PTR_W-1:0] agent = from[f*PTR_W+:PTR_W];
        wire [GROUP_LOG-1:0] group = agent[PTR_W-1:GROUP_SHIFT];
        wire in_group = !from_start[f] && ((agent & GROUP_LOW) != GROUP_LOW) && (agent != LAST_CA);
        wire [NUM_GROUPS-1:0] above = from_start[f] ? {NUM_GROUPS{1'b1}} :
            ({NUM_GROUPS{1'b1}} << group) << 1;
        wire jump_found;
        wire [GROUP_LOG-1:0] jump_group;
        reg [PTR_W-1:0] jump_agent;

        mkh_find_first_tree #(
            .LEVELS(GROUP_LOG)
        ) u_jump (
            .req  (live & above),
            .found(jump_found),
            .idx  (jump_group)
        );

        always @(*) begin
          jump_agent = {PTR_W{1'b0}};
          jump_agent[PTR_W-1:GROUP_SHIFT] = jump_group;
        end

        assign found[f] = in_group || jump_found;
        assign next[f*PTR_W+:PTR_W] = in_group ? agent + 1'b1 : jump_agent;
      end

      wire past_skip = step_skip_valid[k] && found[0] && (next[PTR_W-1:0] == skip);

      assign step_found[k] = past_skip ? found[1] : found[0];
      assign step_next[k*PTR_W+:PTR_W] = past_skip ? next[2*PTR_W-1:PTR_W] : next[PTR_W-1:0];
    end
  endgenerate

  // coarse serve
  assign step_groups[STEP_SERVE*NUM_GROUPS+:NUM_GROUPS] = groups[bcast_sel*NUM_GROUPS+:NUM_GROUPS];
  assign step_start[STEP_SERVE] = 1'b0;
  assign step_agent[STEP_SERVE*PTR_W+:PTR_W] = bcast_agent;
  assign step_skip_valid[STEP_SERVE] = skip_valid[bcast_sel];
  assign step_skip[STEP_SERVE*PTR_W+:PTR_W] = bcast_skip;

  wire coarse_more = step_found[STEP_SERVE];
  wire [PTR_W-1:0] coarse_next = step_next[STEP_SERVE*PTR_W+:PTR_W];

  // RAM OF REQUEST TRACKERS' JOBS
  wire [TRK_W-1:0] serve_trk = serve_list ? list_sel : bcast_sel;
  wire [JOB_W-1:0] djob_payload = {
    s_djob_opcode, s_djob_line, s_djob_fwd_id, s_djob_fwd_txn, s_djob_list
  };
  wire [JOB_W-1:0] tjob_payload = {
    s_tjob_opcode, s_tjob_line, s_tjob_fwd_id, s_tjob_fwd_txn, s_tjob_list
  };
  wire [JOB_W-1:0] ram_job;

  mkh_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(JOB_W)
  ) u_job_ram (
      .clk    (clk),
      .rd_en  (issue || (issue_valid_reg && !m_snpo_ready)),
      .rd_addr(issue ? serve_trk : issue_trk_reg),
      .rd_data(ram_job),
      .wr_en  (s_djob_valid),
      .wr_addr(s_djob_trk),
      .wr_data(djob_payload),
      .wr_mask({JOB_W{1'b1}})
  );

  // VICTIM TRACKERS' JOBS
  wire tjob_fire = s_tjob_valid && tjob_ready_reg;
  wire tjob_vic = s_tjob_trk >= VIC_FIRST;

  // REQUEST TRACKERS' JOBS
  // A request tracker sends a single-target job after its lookup's job has
  // finished. It is kept apart from the RAM of D3 jobs, whose write port
  // belongs to D3, and is read beside it.
  localparam RJOB_W = SNP_OP_W + LINE_W + PTR_W;
  wire [PTR_W-1:0] tjob_first_ptr = s_tjob_list[PTR_W-1:0];
  wire [RJOB_W-1:0] rjob_ram;

  mkh_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(RJOB_W)
  ) u_rjob_ram (
      .clk    (clk),
      .rd_en  (issue || (issue_valid_reg && !m_snpo_ready)),
      .rd_addr(issue ? serve_trk : issue_trk_reg),
      .rd_data(rjob_ram),
      .wr_en  (tjob_fire && !tjob_vic),
      .wr_addr(s_tjob_trk),
      .wr_data({s_tjob_opcode, s_tjob_line, tjob_first_ptr}),
      .wr_mask({RJOB_W{1'b1}})
  );

  wire [SNP_OP_W-1:0] rjob_opcode = rjob_ram[RJOB_W-1-:SNP_OP_W];
  wire [LINE_W-1:0] rjob_line = rjob_ram[PTR_W+:LINE_W];
  wire [PTR_W-1:0] rjob_ptr = rjob_ram[PTR_W-1:0];
  wire [SHR_W-1:0] rjob_list = {{(SHR_W - SLOT_W) {1'b0}}, 1'b1, rjob_ptr};
  wire [JOB_W-1:0] rjob = {rjob_opcode, rjob_line, {AGENT_W{1'b0}}, {TXN_W{1'b0}}, rjob_list};

  always @(posedge clk) begin
    if (rst) begin
      tjob_ready_reg <= 1'b0;
    end else begin
      tjob_ready_reg <= 1'b1;
    end
  end

  assign s_tjob_ready = tjob_ready_reg;

  genvar v;
  generate
    for (v = 0; v < NUM_VIC; v = v + 1) begin : g_vic
      always @(posedge clk) begin
        if (tjob_fire && (s_tjob_trk == VIC_FIRST + v[TRK_W-1:0])) begin
          vic_job_reg[v] <= tjob_payload;
        end
      end
    end
  endgenerate

  // ISSUE STAGE
  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
    end else if (stage_free) begin
      issue_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issue_trk_reg   <= serve_trk;
      issue_list_reg  <= serve_list;
      issue_slot_reg  <= list_slot;
      issue_agent_reg <= bcast_agent;
      issue_req_tjob_reg <= serve_list && req_tjob[list_sel];
    end
  end

  wire issue_vic = issue_trk_reg >= VIC_FIRST;
  wire [JOB_W-1:0] issue_job = issue_vic ? vic_job_reg[issue_trk_reg==LAST_TRK] :
      issue_req_tjob_reg ? rjob : ram_job;
  wire [PTR_W-1:0] issue_slot_ptr = issue_job[JOB_LIST_LSB+issue_slot_reg*SLOT_W+:PTR_W];
  wire [PTR_W-1:0] issue_tgt = issue_list_reg ? issue_slot_ptr : issue_agent_reg;

  // REFUSED PASS-THROUGH HOLD
  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else if (pass_refused) begin
      hold_valid_reg <= 1'b1;
    end else if (m_snpo_ready) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pass_refused) begin
      hold_opcode_reg  <= s_djob_opcode;
      hold_tgt_reg     <= {{(AGENT_W - PTR_W) {1'b0}}, djob_single_tgt};
      hold_htxn_reg    <= s_djob_trk;
      hold_line_reg    <= s_djob_line;
      hold_fwd_id_reg  <= s_djob_fwd_id;
      hold_fwd_txn_reg <= s_djob_fwd_txn;
    end
  end

  // SNOOP OUT
  assign m_snpo_valid = hold_valid_reg || issue_valid_reg || pass_offer;
  assign m_snpo_opcode = hold_valid_reg ? hold_opcode_reg :
      issue_valid_reg ? issue_job[JOB_OP_LSB+:SNP_OP_W] : s_djob_opcode;
  assign m_snpo_tgt = hold_valid_reg ? hold_tgt_reg :
      issue_valid_reg ? {{(AGENT_W - PTR_W) {1'b0}}, issue_tgt} :
      {{(AGENT_W - PTR_W) {1'b0}}, djob_single_tgt};
  assign m_snpo_htxn = hold_valid_reg ? hold_htxn_reg :
      issue_valid_reg ? issue_trk_reg : s_djob_trk;
  assign m_snpo_line = hold_valid_reg ? hold_line_reg :
      issue_valid_reg ? issue_job[JOB_LINE_LSB+:LINE_W] : s_djob_line;
  assign m_snpo_fwd_id = hold_valid_reg ? hold_fwd_id_reg :
      issue_valid_reg ? issue_job[JOB_FWD_ID_LSB+:AGENT_W] : s_djob_fwd_id;
  assign m_snpo_fwd_txn = hold_valid_reg ? hold_fwd_txn_reg :
      issue_valid_reg ? issue_job[JOB_FWD_TXN_LSB+:TXN_W] : s_djob_fwd_txn;

  // RESPONSES IN
  wire rsp_counts = s_rspi_valid && (s_rspi_opcode == RSPI_SNP_RESP);
  wire dat_counts = s_dati_valid && (s_dati_opcode == DATI_SNP_RESP) && s_dati_beat;
  wire [SUM_W-1:0] rsp_sum_base;
  wire [SUM_W-1:0] dat_sum_base;

  assign rsp_sum_base[SUM_DATA] = 1'b0;
  assign rsp_sum_base[SUM_NOT_FWD] = !s_rspi_fwd;
  assign rsp_sum_base[SUM_EVICTING] = s_rspi_evicting;
  assign rsp_sum_base[SUM_KEPT] = s_rspi_state != LST_I;
  assign dat_sum_base[SUM_DATA] = 1'b1;
  assign dat_sum_base[SUM_NOT_FWD] = !s_dati_fwd;
  assign dat_sum_base[SUM_EVICTING] = s_dati_evicting;
  assign dat_sum_base[SUM_KEPT] = s_dati_state != LST_I;

  // GROUP JOB START FROM A TRACKER
  // A broadcast starts past agent 0 if that one is excluded, and a coarse job at its first agent.
  wire [PTR_W-1:0] tjob_excl_ptr = s_tjob_excl[PTR_W-1:0];
  wire tjob_skip_first = tjob_skip && (tjob_excl_ptr == {PTR_W{1'b0}});

  assign step_groups[STEP_TJOB*NUM_GROUPS+:NUM_GROUPS] = s_tjob_list[NUM_GROUPS-1:0];
  assign step_start[STEP_TJOB] = 1'b1;
  assign step_agent[STEP_TJOB*PTR_W+:PTR_W] = {PTR_W{1'b0}};
  assign step_skip_valid[STEP_TJOB] = tjob_skip;
  assign step_skip[STEP_TJOB*PTR_W+:PTR_W] = tjob_excl_ptr;

  wire tjob_left = tjob_coarse && step_found[STEP_TJOB];
  wire [PTR_W-1:0] tjob_cursor = tjob_coarse ? step_next[STEP_TJOB*PTR_W+:PTR_W] :
      {{(PTR_W - 1) {1'b0}}, tjob_skip_first};
  wire tjob_skip_valid = tjob_skip && (tjob_coarse || !tjob_skip_first);
  wire [PTR_W-1:0] tjob_skip_agent = tjob_coarse ? tjob_excl_ptr : tjob_excl_ptr - 1'b1;

  // GROUP JOB START FROM D3
  // The cursor and skip flags of a D3 job are loaded one cycle after the job,
  // from registered copies, because the excluded agent comes late out of the
  // sharer encoder. A coarse job finds its first agent in that cycle too. The
  // group candidate is registered, so a job of the group is first served two
  // cycles after it starts and never reads the flags early.
  reg dload_valid_reg;
  reg [TRK_W-1:0] dload_trk_reg;
  reg dload_coarse_reg;
  reg [NUM_GROUPS-1:0] dload_groups_reg;
  reg dload_skip_reg;
  reg [PTR_W-1:0] dload_excl_reg;

  always @(posedge clk) begin
    if (rst) begin
      dload_valid_reg <= 1'b0;
    end else begin
      dload_valid_reg <= s_djob_valid;
    end
  end

  always @(posedge clk) begin
    dload_trk_reg    <= s_djob_trk;
    dload_coarse_reg <= djob_coarse;
    dload_groups_reg <= s_djob_list[NUM_GROUPS-1:0];
    dload_skip_reg   <= djob_skip;
    dload_excl_reg   <= s_djob_excl[PTR_W-1:0];
  end

  assign step_groups[STEP_DLOAD*NUM_GROUPS+:NUM_GROUPS] = dload_groups_reg;
  assign step_start[STEP_DLOAD] = 1'b1;
  assign step_agent[STEP_DLOAD*PTR_W+:PTR_W] = {PTR_W{1'b0}};
  assign step_skip_valid[STEP_DLOAD] = dload_skip_reg;
  assign step_skip[STEP_DLOAD*PTR_W+:PTR_W] = dload_excl_reg;

  wire dload_skip_first = dload_skip_reg && (dload_excl_reg == {PTR_W{1'b0}});
  wire dload_keep = !dload_coarse_reg || step_found[STEP_DLOAD];
  wire [PTR_W-1:0] dload_cursor = dload_coarse_reg ? step_next[STEP_DLOAD*PTR_W+:PTR_W] :
      {{(PTR_W - 1) {1'b0}}, dload_skip_first};
  wire dload_skip_valid = dload_skip_reg && (dload_coarse_reg || !dload_skip_first);
  wire [PTR_W-1:0] dload_skip_agent = dload_coarse_reg ? dload_excl_reg :
      dload_excl_reg - 1'b1;

  // PER-TRACKER JOB STATE
  genvar t;
  generate
    for (t = 0; t < NUM_TRK; t = t + 1) begin : g_trk
      reg busy_reg;
      reg [ACK_W-1:0] acks_reg;  // acks still expected
      reg [SUM_W-1:0] sum_reg;
      reg fwd_reg;
      reg done_reg;
      reg [NUM_PTRS-1:0] left_reg;  // list slots still to snoop
      reg bcast_reg;  // broadcast still issuing
      reg coarse_reg;  // the current job is coarse
      reg coarse_left_reg;  // coarse job still issuing
      reg [NUM_GROUPS-1:0] groups_reg;
      reg [PTR_W-1:0] cursor_reg;
      reg skip_valid_reg;
      reg [PTR_W-1:0] skip_agent_reg;
      reg tjob_reg;  // the current job came from the job input

      wire dstart = s_djob_valid && (s_djob_trk == t);
      wire dload = dload_valid_reg && (dload_trk_reg == t);
      wire tstart = tjob_fire && (s_tjob_trk == t);
      wire rsp_hit = rsp_counts && (s_rspi_htxn == t);
      wire dat_hit = dat_counts && (s_dati_htxn == t);
      wire [1:0] ack_dec = {1'b0, rsp_hit} + {1'b0, dat_hit};
      wire [ACK_W-1:0] start_acks = dstart ? djob_acks : tjob_acks;
      wire start_coarse = dstart ? djob_coarse : tjob_coarse;
      wire list_served = serve_list && (list_sel == t);
      wire bcast_served = serve_bcast && (bcast_sel == t);
      wire coarse_served = bcast_served && coarse_left_reg;
      wire [ACK_W-1:0] acks_next = acks_reg + {{(ACK_W - 1) {1'b0}}, coarse_served} -
          {{(ACK_W - 2) {1'b0}}, ack_dec};
      wire coarse_close = !coarse_left_reg && (acks_reg == {{(ACK_W - 2) {1'b0}}, ack_dec});
      wire [SUM_W-1:0] sum_in = ({SUM_W{rsp_hit}} & rsp_sum_base) |
          ({SUM_W{dat_hit}} & dat_sum_base);
      wire [SUM_W-1:0] sum_mask = fwd_reg ? {SUM_W{1'b1}} : ~(1 << SUM_NOT_FWD);

      // ack count and summary
      // A coarse job counts its snoops out and its answers in, and closes once the last one it
      // issued is answered, so no count of its agents is needed when it starts.
      always @(posedge clk) begin
        if (rst) begin
          busy_reg <= 1'b0;
          sum_reg  <= {SUM_W{1'b0}};
          fwd_reg  <= 1'b0;
          done_reg <= 1'b0;
          coarse_reg <= 1'b0;
        end else if (dstart || tstart) begin
          busy_reg <= start_coarse || (start_acks != {ACK_W{1'b0}});
          sum_reg  <= {SUM_W{1'b0}};
          fwd_reg  <= dstart ? djob_fwd : tjob_fwd;
          done_reg <= !start_coarse && (start_acks == {ACK_W{1'b0}});
          coarse_reg <= start_coarse;
        end else if (busy_reg && coarse_reg) begin
          busy_reg <= !coarse_close;
          sum_reg  <= sum_reg | (sum_in & sum_mask);
          done_reg <= coarse_close;
        end else if (busy_reg && (ack_dec != 2'd0)) begin
          busy_reg <= acks_reg != {{(ACK_W - 2) {1'b0}}, ack_dec};
          sum_reg  <= sum_reg | (sum_in & sum_mask);
          done_reg <= acks_reg == {{(ACK_W - 2) {1'b0}}, ack_dec};
        end else begin
          done_reg <= 1'b0;
        end
      end

      // The count takes every answer and coarse snoop outside a job start. An idle tracker gets
      // neither, and its count is not read, so the start stays out of the adder's operands.
      always @(posedge clk) begin
        if (rst) begin
          acks_reg <= {ACK_W{1'b0}};
        end else if (dstart || tstart) begin
          acks_reg <= start_coarse ? {ACK_W{1'b0}} : start_acks;
        end else begin
          acks_reg <= acks_next;
        end
      end

      // list slots
      always @(posedge clk) begin
        if (rst) begin
          left_reg <= {NUM_PTRS{1'b0}};
        end else if (dstart) begin
          left_reg <= (s_djob_mode == SJOB_LIST && !pass_offer) ? djob_targets : {NUM_PTRS{1'b0}};
        end else if (tstart) begin
          left_reg <= (s_tjob_mode == SJOB_LIST) ? tjob_targets : {NUM_PTRS{1'b0}};
        end else if (list_served) begin
          left_reg[list_slot] <= 1'b0;
        end
      end

      // broadcast and coarse cursor
      always @(posedge clk) begin
        if (rst) begin
          bcast_reg <= 1'b0;
          coarse_left_reg <= 1'b0;
          cursor_reg <= {PTR_W{1'b0}};
          skip_valid_reg <= 1'b0;
          skip_agent_reg <= {PTR_W{1'b0}};
        end else if (dstart) begin
          bcast_reg <= s_djob_mode == SJOB_BCAST;
          coarse_left_reg <= djob_coarse;
        end else if (dload) begin
          coarse_left_reg <= coarse_left_reg && dload_keep;
          cursor_reg <= dload_cursor;
          skip_valid_reg <= dload_skip_valid;
          skip_agent_reg <= dload_skip_agent;
        end else if (tstart) begin
          bcast_reg <= s_tjob_mode == SJOB_BCAST;
          coarse_left_reg <= tjob_left;
          cursor_reg <= tjob_cursor;
          skip_valid_reg <= tjob_skip_valid;
          skip_agent_reg <= tjob_skip_agent;
        end else if (coarse_served) begin
          coarse_left_reg <= coarse_more;
          cursor_reg <= coarse_next;
        end else if (bcast_served) begin
          bcast_reg  <= !bcast_last;
          cursor_reg <= bcast_next;
        end
      end

      // group vector, read by the serve step only
      // Coarse jobs come from D3 to request trackers and from the job input to victim trackers
      // only, so each list input drives the vectors of its own trackers. A D3 job's vector
      // comes from the load copy, because its list bits are late.
      if (t < NUM_REQ_TRK) begin : g_req
        always @(posedge clk) begin
          if (dload) begin
            groups_reg <= dload_groups_reg;
          end
        end
      end else begin : g_vic
        always @(posedge clk) begin
          if (tstart) begin
            groups_reg <= s_tjob_list[NUM_GROUPS-1:0];
          end
        end
      end

      assign busy[t] = busy_reg;
      assign list_pend[t] = |left_reg;
      assign bcast_pend[t] = bcast_reg || coarse_left_reg;
      assign list_left[t*NUM_PTRS+:NUM_PTRS] = left_reg;
      assign cursor[t*PTR_W+:PTR_W] = cursor_reg;
      assign skip_valid[t] = skip_valid_reg;
      assign skip_agent[t*PTR_W+:PTR_W] = skip_agent_reg;
      assign req_tjob[t] = tjob_reg;
      assign coarse_left[t] = coarse_left_reg;
      assign groups[t*NUM_GROUPS+:NUM_GROUPS] = groups_reg;

      always @(posedge clk) begin
        if (rst || dstart) begin
          tjob_reg <= 1'b0;
        end else if (tstart) begin
          tjob_reg <= 1'b1;
        end
      end

      assign snp_done[t] = done_reg;
      assign snp_sum[t*SUM_W+:SUM_W] = sum_reg;
    end
  endgenerate

  // ROUND ROBIN WITHIN EACH GROUP
  // The candidate is registered. After a serve the search starts past the served job, so the
  // job comes back only when it is alone; if it has just finished, that costs one idle turn.
  genvar gr;
  generate
    for (gr = 0; gr < 2; gr = gr + 1) begin : g_group
      reg sel_valid_reg;
      reg [TRK_W-1:0] sel_reg;
      wire served = (gr == GROUP_LIST) ? serve_list : serve_bcast;
      wire [NUM_TRK-1:0] pend = (gr == GROUP_LIST) ? list_pend : bcast_pend;
      wire [TRK_W-1:0] base = !served ? sel_reg : (sel_reg == LAST_TRK) ? {TRK_W{1'b0}} :
          sel_reg + 1'b1;
      wire found;
      wire [TRK_W-1:0] found_trk;

      mkh_find_first #(
          .N(NUM_TRK)
      ) u_pick (
          .req  (pend),
          .base (base),
          .found(found),
          .idx  (found_trk)
      );

      always @(posedge clk) begin
        if (rst) begin
          sel_valid_reg <= 1'b0;
          sel_reg <= {TRK_W{1'b0}};
        end else begin
          sel_valid_reg <= found;
          sel_reg <= found_trk;
        end
      end
    end
  endgenerate

  assign list_sel = g_group[GROUP_LIST].sel_reg;
  assign list_sel_valid = g_group[GROUP_LIST].sel_valid_reg;
  assign bcast_sel = g_group[GROUP_BCAST].sel_reg;
  assign bcast_sel_valid = g_group[GROUP_BCAST].sel_valid_reg;

endmodule
