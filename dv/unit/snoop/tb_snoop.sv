module tb_snoop;
  parameter NUM_CA = 64;
  parameter NUM_IO = 16;
  parameter NUM_PTRS = 4;
  parameter NUM_TRK = 64;
  parameter NUM_SETS = 4096;
  parameter NUM_WAYS = 16;
  parameter MAX_RD = 48;
  `include "mkh_defs.vh"

  localparam int CYCLE_LIMIT = 3000000;
  localparam int KIND_LIST = 0;
  localparam int KIND_BCAST = 1;
  localparam int KIND_COARSE = 2;
  localparam int ZERO_JOB_DONE = 3;  // cycles a job without snoops may take to report done

  // DUT PORTS
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg s_djob_valid = 1'b0;
  reg [TRK_W-1:0] s_djob_trk = '0;
  reg [SNP_OP_W-1:0] s_djob_opcode = '0;
  reg [LINE_W-1:0] s_djob_line = '0;
  reg [SJOB_MODE_W-1:0] s_djob_mode = '0;
  reg [SHR_W-1:0] s_djob_list = '0;
  reg s_djob_excl_valid = 1'b0;
  reg [AGENT_W-1:0] s_djob_excl = '0;
  reg [AGENT_W-1:0] s_djob_fwd_id = '0;
  reg [TXN_W-1:0] s_djob_fwd_txn = '0;
  reg s_tjob_valid = 1'b0;
  wire s_tjob_ready;
  reg [TRK_W-1:0] s_tjob_trk = '0;
  reg [SNP_OP_W-1:0] s_tjob_opcode = '0;
  reg [LINE_W-1:0] s_tjob_line = '0;
  reg [SJOB_MODE_W-1:0] s_tjob_mode = '0;
  reg [SHR_W-1:0] s_tjob_list = '0;
  reg s_tjob_excl_valid = 1'b0;
  reg [AGENT_W-1:0] s_tjob_excl = '0;
  reg [AGENT_W-1:0] s_tjob_fwd_id = '0;
  reg [TXN_W-1:0] s_tjob_fwd_txn = '0;
  wire m_snpo_valid;
  reg m_snpo_ready = 1'b0;
  wire [SNP_OP_W-1:0] m_snpo_opcode;
  wire [AGENT_W-1:0] m_snpo_tgt;
  wire [TRK_W-1:0] m_snpo_htxn;
  wire [LINE_W-1:0] m_snpo_line;
  wire [AGENT_W-1:0] m_snpo_fwd_id;
  wire [TXN_W-1:0] m_snpo_fwd_txn;
  reg s_rspi_valid = 1'b0;
  reg [RSPI_OP_W-1:0] s_rspi_opcode = '0;
  reg [AGENT_W-1:0] s_rspi_src = '0;
  reg [TRK_W-1:0] s_rspi_htxn = '0;
  reg [LST_W-1:0] s_rspi_state = '0;
  reg s_rspi_fwd = 1'b0;
  reg s_rspi_evicting = 1'b0;
  reg s_dati_valid = 1'b0;
  reg [DATI_OP_W-1:0] s_dati_opcode = '0;
  reg [TRK_W-1:0] s_dati_htxn = '0;
  reg s_dati_beat = 1'b0;
  reg [LST_W-1:0] s_dati_state = '0;
  reg s_dati_fwd = 1'b0;
  reg s_dati_evicting = 1'b0;
  wire [NUM_TRK-1:0] snp_done;
  wire [NUM_TRK*SUM_W-1:0] snp_sum;

  mkh_snoop_eng #(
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
      .s_djob_valid     (s_djob_valid),
      .s_djob_trk       (s_djob_trk),
      .s_djob_opcode    (s_djob_opcode),
      .s_djob_line      (s_djob_line),
      .s_djob_mode      (s_djob_mode),
      .s_djob_list      (s_djob_list),
      .s_djob_excl_valid(s_djob_excl_valid),
      .s_djob_excl      (s_djob_excl),
      .s_djob_fwd_id    (s_djob_fwd_id),
      .s_djob_fwd_txn   (s_djob_fwd_txn),
      .s_tjob_valid     (s_tjob_valid),
      .s_tjob_ready     (s_tjob_ready),
      .s_tjob_trk       (s_tjob_trk),
      .s_tjob_opcode    (s_tjob_opcode),
      .s_tjob_line      (s_tjob_line),
      .s_tjob_mode      (s_tjob_mode),
      .s_tjob_list      (s_tjob_list),
      .s_tjob_excl_valid(s_tjob_excl_valid),
      .s_tjob_excl      (s_tjob_excl),
      .s_tjob_fwd_id    (s_tjob_fwd_id),
      .s_tjob_fwd_txn   (s_tjob_fwd_txn),
      .m_snpo_valid     (m_snpo_valid),
      .m_snpo_ready     (m_snpo_ready),
      .m_snpo_opcode    (m_snpo_opcode),
      .m_snpo_tgt       (m_snpo_tgt),
      .m_snpo_htxn      (m_snpo_htxn),
      .m_snpo_line      (m_snpo_line),
      .m_snpo_fwd_id    (m_snpo_fwd_id),
      .m_snpo_fwd_txn   (m_snpo_fwd_txn),
      .s_rspi_valid     (s_rspi_valid),
      .s_rspi_opcode    (s_rspi_opcode),
      .s_rspi_src       (s_rspi_src),
      .s_rspi_htxn      (s_rspi_htxn),
      .s_rspi_state     (s_rspi_state),
      .s_rspi_fwd       (s_rspi_fwd),
      .s_rspi_evicting  (s_rspi_evicting),
      .s_dati_valid     (s_dati_valid),
      .s_dati_opcode    (s_dati_opcode),
      .s_dati_htxn      (s_dati_htxn),
      .s_dati_beat      (s_dati_beat),
      .s_dati_state     (s_dati_state),
      .s_dati_fwd       (s_dati_fwd),
      .s_dati_evicting  (s_dati_evicting),
      .snp_done         (snp_done),
      .snp_sum          (snp_sum)
  );

  always #5 clk = ~clk;

  // TEST STATE
  string test_name;
  int seed;
  int cycle;
  int errors;

  // knobs the tests set
  int jobs_left;
  int max_live;  // jobs in flight at most
  int d3_percent;  // chance of a D3 job in a cycle
  int tjob_percent;  // chance of a tracker job in a cycle
  int list_weight;
  int bcast_weight;
  int coarse_weight;
  int stash_percent;  // share of tracker jobs that are stash offers
  int ready_percent;
  int stall_percent;  // chance per cycle that the channel stalls for a while
  int stall_max;
  int answer_delay_max;
  int data_percent;
  int noise_percent;

  // JOB RECORDS
  // Written by the monitor from the job as it was sampled at the inputs.
  bit live[NUM_TRK];
  bit claimed[NUM_TRK];  // chosen by the driver, not yet started
  int kind[NUM_TRK];
  bit ordered[NUM_TRK];
  int expect_q[NUM_TRK][$];  // agents still to snoop, in issue order where ordered
  int targets[NUM_TRK];
  int outstanding[NUM_TRK];
  bit [SUM_W-1:0] expect_sum[NUM_TRK];
  bit fwd_job[NUM_TRK];
  bit [SNP_OP_W-1:0] job_opcode[NUM_TRK];
  bit [LINE_W-1:0] job_line[NUM_TRK];
  bit [AGENT_W-1:0] job_fwd_id[NUM_TRK];
  bit [TXN_W-1:0] job_fwd_txn[NUM_TRK];
  int done_due[NUM_TRK];  // cycle of the expected done, -1 while answers are owed
  int ready_cycles[NUM_TRK];
  int limit[NUM_TRK];
  int live_count;

  // coverage of the cases the tests must reach
  int n_jobs[3];
  int n_done;
  int n_snoops;
  int n_coarse_d3;
  int n_coarse_tjob;
  int n_coarse_excl_in;
  int n_coarse_excl_clear;
  int n_coarse_excl_io;
  int n_coarse_no_excl;
  int n_coarse_last_agent;  // coarse snoops of agent NUM_CA-1
  int n_coarse_jumps;  // coarse jobs with a clear group below a set one
  int n_bcast_excl;
  int n_list_excl;
  int n_stash;
  int n_turns;  // a coarse snoop next to a broadcast snoop
  int n_stalled_snoops;
  int n_both_group_kinds;  // cycles with a coarse and a broadcast job issuing
  int n_zero_jobs;
  int n_pass_after_coarse;  // single snoops passed through on a tracker whose last job was coarse
  int last_group_kind;
  int max_wait_ratio_num;
  int max_wait_ratio_den;

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // EXPECTED SNOOP SETS
  function automatic bit is_fwd(bit [SNP_OP_W-1:0] opcode);
    return opcode == SNP_FWD_SHARED || opcode == SNP_FWD_UNIQUE || opcode == SNP_FWD_ONCE;
  endfunction

  function automatic bit left_out(bit excl_valid, bit [AGENT_W-1:0] excl, int agent);
    return excl_valid && (int'(excl) == agent);
  endfunction

  // every valid slot but the excluded agent
  function automatic void list_targets(bit [SHR_W-1:0] list, bit excl_valid, bit [AGENT_W-1:0] excl,
                                       ref int q[$]);
    q = {};
    for (int s = 0; s < NUM_PTRS; s++) begin
      int agent;
      agent = int'(list[s*SLOT_W+:PTR_W]);
      if (list[s*SLOT_W+PTR_W] && !left_out(excl_valid, excl, agent)) q.push_back(agent);
    end
  endfunction

  // caching agents 0 to NUM_CA-1 but the excluded one, in ascending order
  function automatic void bcast_targets(bit excl_valid, bit [AGENT_W-1:0] excl, ref int q[$]);
    q = {};
    for (int a = 0; a < NUM_CA; a++) if (!left_out(excl_valid, excl, a)) q.push_back(a);
  endfunction

  // caching agents of the set groups but the excluded one, in ascending order
  function automatic void coarse_targets(bit [SHR_W-1:0] list, bit excl_valid, bit [AGENT_W-1:0] excl,
                                         ref int q[$]);
    q = {};
    for (int a = 0; a < NUM_CA; a++)
      if (list[a/GROUP_SIZE] && !left_out(excl_valid, excl, a)) q.push_back(a);
  endfunction

  // MONITOR
  task automatic start_job(int t, bit from_d3, bit [SNP_OP_W-1:0] opcode, bit [LINE_W-1:0] line,
                           bit [SJOB_MODE_W-1:0] mode, bit [SHR_W-1:0] list, bit excl_valid,
                           bit [AGENT_W-1:0] excl, bit [AGENT_W-1:0] fwd_id, bit [TXN_W-1:0] fwd_txn);
    int q[$];
    if (live[t]) error($sformatf("job on tracker %0d while its last job is live", t));
    claimed[t] = 1'b0;
    live[t] = 1'b1;
    live_count++;
    job_opcode[t] = opcode;
    job_line[t] = line;
    fwd_job[t] = is_fwd(opcode);
    if (opcode == SNP_STASH) begin
      job_fwd_id[t] = '0;
      job_fwd_txn[t] = '0;
      n_stash++;
    end else begin
      job_fwd_id[t] = fwd_id;
      job_fwd_txn[t] = fwd_txn;
    end
    case (mode)
      SJOB_BCAST: begin
        kind[t] = KIND_BCAST;
        bcast_targets(excl_valid, excl, q);
        if (excl_valid && excl < NUM_CA) n_bcast_excl++;
      end
      SJOB_COARSE: begin
        kind[t] = KIND_COARSE;
        coarse_targets(list, excl_valid, excl, q);
        if (from_d3) n_coarse_d3++;
        else n_coarse_tjob++;
        if (clear_below_set(list[NUM_GROUPS-1:0])) n_coarse_jumps++;
        if (!excl_valid) n_coarse_no_excl++;
        else if (excl >= NUM_CA) n_coarse_excl_io++;
        else if (list[excl/GROUP_SIZE]) n_coarse_excl_in++;
        else n_coarse_excl_clear++;
      end
      default: begin
        kind[t] = KIND_LIST;
        list_targets(list, excl_valid, excl, q);
        if (excl_valid && q.size() < $countones(list_valid_bits(list))) n_list_excl++;
      end
    endcase
    n_jobs[kind[t]]++;
    ordered[t] = kind[t] != KIND_LIST;
    expect_q[t] = q;
    targets[t] = q.size();
    outstanding[t] = 0;
    expect_sum[t] = '0;
    ready_cycles[t] = 0;
    // two channel cycles per snoop in each round of the broadcast group, and one round to start
    limit[t] = 2 * NUM_TRK * (((kind[t] == KIND_COARSE) ? targets[t] : NUM_CA) + 1) + 2;
    done_due[t] = (q.size() == 0) ? cycle + ZERO_JOB_DONE : -1;
    if (q.size() == 0) n_zero_jobs++;
  endtask

  // a clear group below the highest set group, which the job must jump over
  function automatic bit clear_below_set(bit [NUM_GROUPS-1:0] vector);
    bit seen_set;
    seen_set = 1'b0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (vector[g]) seen_set = 1'b1;
      else if (seen_set) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit [NUM_PTRS-1:0] list_valid_bits(bit [SHR_W-1:0] list);
    for (int s = 0; s < NUM_PTRS; s++) list_valid_bits[s] = list[s*SLOT_W+PTR_W];
  endfunction

  // answers owed, in the order the agents give them
  typedef struct {
    int trk;
    int agent;
    int due;
    bit data;
    bit [LST_W-1:0] state;
    bit fwd;
    bit evicting;
  } answer_t;
  answer_t answers[$];

  task automatic take_snoop();
    int h;
    int agent;
    int idx[$];
    answer_t ans;
    h = int'(m_snpo_htxn);
    agent = int'(m_snpo_tgt);
    n_snoops++;
    if (!live[h]) begin
      error($sformatf("snoop to agent %0d for tracker %0d, which has no job", agent, h));
      return;
    end
    if (m_snpo_opcode !== job_opcode[h] || m_snpo_line !== job_line[h] ||
        m_snpo_fwd_id !== job_fwd_id[h] || m_snpo_fwd_txn !== job_fwd_txn[h])
      error($sformatf("tracker %0d snoop fields op %0d line %h fwd %0d/%0d, job op %0d line %h fwd %0d/%0d",
                      h, m_snpo_opcode, m_snpo_line, m_snpo_fwd_id, m_snpo_fwd_txn, job_opcode[h],
                      job_line[h], job_fwd_id[h], job_fwd_txn[h]));
    if (ordered[h]) begin
      if (expect_q[h].size() == 0) begin
        error($sformatf("tracker %0d snoops agent %0d after its last agent", h, agent));
        return;
      end
      if (expect_q[h][0] != agent) begin
        error($sformatf("tracker %0d %s job snoops agent %0d, expected agent %0d", h,
                        kind[h] == KIND_COARSE ? "coarse" : "broadcast", agent, expect_q[h][0]));
        idx = expect_q[h].find_first_index(x) with (x == agent);
        if (idx.size() == 0) return;
        expect_q[h].delete(idx[0]);
      end else begin
        if (kind[h] == KIND_COARSE && agent == NUM_CA - 1) n_coarse_last_agent++;
        expect_q[h].pop_front();
      end
      if (last_group_kind >= 0 && last_group_kind != kind[h]) n_turns++;
      last_group_kind = kind[h];
      if (expect_q[h].size() == 0 && ready_cycles[h] > limit[h])
        error($sformatf("tracker %0d job of %0d snoops took %0d channel cycles, bound %0d", h,
                        targets[h], ready_cycles[h], limit[h]));
      if (expect_q[h].size() == 0 && ready_cycles[h] * max_wait_ratio_den >
          max_wait_ratio_num * limit[h]) begin
        max_wait_ratio_num = ready_cycles[h];
        max_wait_ratio_den = limit[h];
      end
    end else begin
      idx = expect_q[h].find_first_index(x) with (x == agent);
      if (idx.size() == 0) begin
        error($sformatf("tracker %0d list job snoops agent %0d, not one of its targets", h, agent));
        return;
      end
      expect_q[h].delete(idx[0]);
    end
    outstanding[h]++;
    ans.trk = h;
    ans.agent = agent;
    ans.due = cycle + 1 + $urandom_range(answer_delay_max, 0);
    ans.data = $urandom_range(99, 0) < data_percent;
    ans.state = $urandom_range(3, 0);
    ans.fwd = $urandom_range(1, 0);
    ans.evicting = $urandom_range(3, 0) == 0;
    answers.push_back(ans);
  endtask

  task automatic take_answer(int h, bit data, bit [LST_W-1:0] state, bit fwd, bit evicting);
    if (!live[h] || outstanding[h] == 0) begin
      error($sformatf("answer for tracker %0d, which owes none", h));
      return;
    end
    outstanding[h]--;
    expect_sum[h][SUM_DATA] |= data;
    expect_sum[h][SUM_NOT_FWD] |= fwd_job[h] && !fwd;
    expect_sum[h][SUM_EVICTING] |= evicting;
    expect_sum[h][SUM_KEPT] |= state != LST_I;
    if (outstanding[h] == 0 && expect_q[h].size() == 0) done_due[h] = cycle + 1;
  endtask

  task automatic check_done();
    for (int t = 0; t < NUM_TRK; t++) begin
      if (snp_done[t]) begin
        if (!live[t]) begin
          error($sformatf("done for tracker %0d, which has no job", t));
        end else if (done_due[t] < 0 || (targets[t] > 0 && done_due[t] != cycle) || done_due[t] < cycle) begin
          error($sformatf("done for tracker %0d with %0d snoops left, %0d answers owed, due %0d", t,
                          expect_q[t].size(), outstanding[t], done_due[t]));
          live[t] = 1'b0;
          live_count--;
        end else begin
          if (snp_sum[t*SUM_W+:SUM_W] !== expect_sum[t])
            error($sformatf("tracker %0d summary %b, expected %b", t, snp_sum[t*SUM_W+:SUM_W],
                            expect_sum[t]));
          live[t] = 1'b0;
          live_count--;
          n_done++;
        end
      end else if (live[t] && done_due[t] >= 0 && done_due[t] <= cycle) begin
        if (targets[t] > 0 || done_due[t] < cycle) begin
          error($sformatf("no done for tracker %0d, due at cycle %0d", t, done_due[t]));
          live[t] = 1'b0;
          live_count--;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst) begin
      bit coarse_issuing;
      bit bcast_issuing;
      bit after_coarse;
      cycle <= cycle + 1;
      check_done();
      after_coarse = s_djob_valid && kind[s_djob_trk] == KIND_COARSE;
      if (s_djob_valid)
        start_job(int'(s_djob_trk), 1'b1, s_djob_opcode, s_djob_line, s_djob_mode, s_djob_list,
                  s_djob_excl_valid, s_djob_excl, s_djob_fwd_id, s_djob_fwd_txn);
      if (s_tjob_valid && s_tjob_ready)
        start_job(int'(s_tjob_trk), 1'b0, s_tjob_opcode, s_tjob_line, s_tjob_mode, s_tjob_list,
                  s_tjob_excl_valid, s_tjob_excl, s_tjob_fwd_id, s_tjob_fwd_txn);
      coarse_issuing = 1'b0;
      bcast_issuing = 1'b0;
      for (int t = 0; t < NUM_TRK; t++) begin
        if (live[t] && ordered[t] && expect_q[t].size() > 0) begin
          if (m_snpo_ready) ready_cycles[t]++;
          if (kind[t] == KIND_COARSE) coarse_issuing = 1'b1;
          else bcast_issuing = 1'b1;
        end
      end
      if (coarse_issuing && bcast_issuing) n_both_group_kinds++;
      if (m_snpo_valid && !m_snpo_ready) n_stalled_snoops++;
      if (m_snpo_valid && m_snpo_ready) take_snoop();
      if (after_coarse && m_snpo_valid && m_snpo_ready && m_snpo_htxn == s_djob_trk)
        n_pass_after_coarse++;
      if (s_tjob_valid && s_tjob_ready) tjob_taken = 1'b1;
      if (s_rspi_valid && s_rspi_opcode == RSPI_SNP_RESP)
        take_answer(int'(s_rspi_htxn), 1'b0, s_rspi_state, s_rspi_fwd, s_rspi_evicting);
      if (s_dati_valid && s_dati_opcode == DATI_SNP_RESP && s_dati_beat)
        take_answer(int'(s_dati_htxn), 1'b1, s_dati_state, s_dati_fwd, s_dati_evicting);
    end
  end

  // JOB MAKING
  function automatic int random_ca();
    return $urandom_range(NUM_CA - 1, 0);
  endfunction

  function automatic int random_io();
    return NUM_CA + $urandom_range(NUM_IO - 1, 0);
  endfunction

  function automatic bit [LINE_W-1:0] random_line();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit [SHR_W-1:0] random_bits();
    bit [SHR_W-1:0] bits;
    for (int b = 0; b < SHR_W; b++) bits[b] = $urandom_range(1, 0);
    return bits;
  endfunction

  typedef struct {
    bit [SNP_OP_W-1:0] opcode;
    bit [LINE_W-1:0] line;
    bit [SJOB_MODE_W-1:0] mode;
    bit [SHR_W-1:0] list;
    bit excl_valid;
    bit [AGENT_W-1:0] excl;
    bit [AGENT_W-1:0] fwd_id;
    bit [TXN_W-1:0] fwd_txn;
  } job_t;

  function automatic job_t make_list(bit from_d3);
    job_t job;
    int n;
    int agents[$];
    int slots[$];
    job.mode = SJOB_LIST;
    job.list = '0;
    n = $urandom_range(NUM_PTRS, 1);
    while (agents.size() < n) begin
      int a;
      a = random_ca();
      if (!(a inside {agents})) agents.push_back(a);
    end
    for (int s = 0; s < NUM_PTRS; s++) slots.push_back(s);
    slots.shuffle();
    for (int i = 0; i < n; i++) job.list[slots[i]*SLOT_W+:SLOT_W] = {1'b1, agents[i][PTR_W-1:0]};
    // an invalid slot may hold a stale pointer
    for (int i = n; i < NUM_PTRS; i++) job.list[slots[i]*SLOT_W+:PTR_W] = random_ca();
    case ($urandom_range(9, 0))
      0, 1, 2: job.excl_valid = 1'b0;
      3, 4, 5: begin
        job.excl_valid = 1'b1;
        job.excl = agents[$urandom_range(n - 1, 0)];
      end
      6, 7: begin
        job.excl_valid = 1'b1;
        job.excl = random_ca();
      end
      default: begin
        job.excl_valid = 1'b1;
        job.excl = random_io();
      end
    endcase
    if (from_d3 && n == 1) job.opcode = $urandom_range(SNP_FWD_ONCE, SNP_INV);
    else job.opcode = $urandom_range(SNP_INV_DATA, SNP_INV);
    return job;
  endfunction

  function automatic job_t make_bcast();
    job_t job;
    job.mode = SJOB_BCAST;
    job.list = random_bits();
    job.opcode = $urandom_range(SNP_INV_DATA, SNP_INV);
    case ($urandom_range(5, 0))
      0, 1: job.excl_valid = 1'b0;
      2: begin
        job.excl_valid = 1'b1;
        job.excl = $urandom_range(1, 0) ? 0 : NUM_CA - 1;
      end
      3, 4: begin
        job.excl_valid = 1'b1;
        job.excl = random_ca();
      end
      default: begin
        job.excl_valid = 1'b1;
        job.excl = random_io();
      end
    endcase
    return job;
  endfunction

  // A group vector with bits only below GROUPS_USED, never empty, and the exclusion inside or
  // outside the set groups. Bits above the vector in the list field are noise.
  function automatic job_t make_coarse();
    job_t job;
    bit [NUM_GROUPS-1:0] vector;
    int set_groups[$];
    int clear_groups[$];
    int g;
    job.mode = SJOB_COARSE;
    job.list = random_bits();
    job.opcode = $urandom_range(SNP_INV_DATA, SNP_INV);
    vector = '0;
    case ($urandom_range(7, 0))
      0: vector[$urandom_range(GROUPS_USED - 1, 0)] = 1'b1;
      1: vector[GROUPS_USED-1] = 1'b1;
      2: for (int i = 0; i < GROUPS_USED; i++) vector[i] = 1'b1;
      3: begin
        vector[0] = 1'b1;
        vector[GROUPS_USED-1] = 1'b1;
      end
      4, 5: for (int i = 0; i < GROUPS_USED; i++) vector[i] = $urandom_range(3, 0) == 0;
      default: for (int i = 0; i < GROUPS_USED; i++) vector[i] = $urandom_range(1, 0);
    endcase
    if (vector == 0) vector[$urandom_range(GROUPS_USED - 1, 0)] = 1'b1;
    job.list[NUM_GROUPS-1:0] = vector;
    for (int i = 0; i < GROUPS_USED; i++) begin
      if (vector[i]) set_groups.push_back(i);
      else clear_groups.push_back(i);
    end
    case ($urandom_range(9, 0))
      0, 1: job.excl_valid = 1'b0;
      2, 3, 4, 5: begin
        // an agent of a set group, often its first or last
        g = set_groups[$urandom_range(set_groups.size() - 1, 0)];
        job.excl_valid = 1'b1;
        case ($urandom_range(2, 0))
          0: job.excl = g * GROUP_SIZE;
          1: job.excl = (g + 1) * GROUP_SIZE - 1;
          default: job.excl = g * GROUP_SIZE + $urandom_range(GROUP_SIZE - 1, 0);
        endcase
        if (job.excl >= NUM_CA) job.excl = NUM_CA - 1;
      end
      6, 7: begin
        job.excl_valid = 1'b1;
        if (clear_groups.size() > 0) begin
          g = clear_groups[$urandom_range(clear_groups.size() - 1, 0)];
          job.excl = g * GROUP_SIZE + $urandom_range(GROUP_SIZE - 1, 0);
          if (job.excl >= NUM_CA) job.excl = g * GROUP_SIZE;
        end else begin
          job.excl = random_ca();
        end
      end
      default: begin
        job.excl_valid = 1'b1;
        job.excl = random_io();
      end
    endcase
    return job;
  endfunction

  function automatic job_t make_job(bit from_d3);
    job_t job;
    int pick;
    pick = $urandom_range(list_weight + bcast_weight + coarse_weight - 1, 0);
    if (pick < list_weight) job = make_list(from_d3);
    else if (pick < list_weight + bcast_weight) job = make_bcast();
    else job = make_coarse();
    if (!job.excl_valid) job.excl = $urandom_range((1 << AGENT_W) - 1, 0);
    job.line = random_line();
    job.fwd_id = $urandom_range((1 << AGENT_W) - 1, 0);
    job.fwd_txn = $urandom_range((1 << TXN_W) - 1, 0);
    return job;
  endfunction

  // a free tracker in [first, last], or -1
  function automatic int free_tracker(int first, int last);
    int free[$];
    for (int t = first; t <= last; t++) if (!live[t] && !claimed[t]) free.push_back(t);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1, 0)];
  endfunction

  task automatic drive_djob(int t, job_t job);
    claimed[t] = 1'b1;
    s_djob_valid = 1'b1;
    s_djob_trk = t;
    s_djob_opcode = job.opcode;
    s_djob_line = job.line;
    s_djob_mode = job.mode;
    s_djob_list = job.list;
    s_djob_excl_valid = job.excl_valid;
    s_djob_excl = job.excl;
    s_djob_fwd_id = job.fwd_id;
    s_djob_fwd_txn = job.fwd_txn;
  endtask

  task automatic drive_tjob(int t, job_t job);
    claimed[t] = 1'b1;
    s_tjob_valid = 1'b1;
    s_tjob_trk = t;
    s_tjob_opcode = job.opcode;
    s_tjob_line = job.line;
    s_tjob_mode = job.mode;
    s_tjob_list = job.list;
    s_tjob_excl_valid = job.excl_valid;
    s_tjob_excl = job.excl;
    s_tjob_fwd_id = job.fwd_id;
    s_tjob_fwd_txn = job.fwd_txn;
  endtask

  function automatic job_t make_stash();
    job_t job;
    job.opcode = SNP_STASH;
    job.mode = SJOB_LIST;
    job.list = '0;
    job.list[PTR_W-1:0] = random_ca();
    job.list[PTR_W] = 1'b1;
    job.excl_valid = 1'b0;
    job.excl = '0;
    job.line = random_line();
    job.fwd_id = '0;
    job.fwd_txn = '0;
    return job;
  endfunction

  // DRIVER
  // Everything changes on the falling edge, and the monitor samples on the rising edge.
  int stall_left;
  bit tjob_taken;
  bit directed_pending;  // a job of a directed test, for the next falling edge
  bit directed_d3;
  int directed_trk;  // tracker of the directed job, or -1 for any free one
  job_t directed_job;
  int last_directed_trk;
  bit dat_second_beat;
  answer_t dat_answer;
  int dat_gap;

  task automatic drive_jobs();
    int t;
    s_djob_valid = 1'b0;
    if (tjob_taken) begin
      s_tjob_valid = 1'b0;
      tjob_taken = 1'b0;
    end
    if (directed_pending && !s_tjob_valid) begin
      directed_pending = 1'b0;
      if (directed_trk >= 0) t = directed_trk;
      else if (directed_d3) t = free_tracker(0, NUM_REQ_TRK - 1);
      else t = free_tracker(NUM_REQ_TRK, NUM_TRK - 1);
      last_directed_trk = t;
      if (directed_d3) drive_djob(t, directed_job);
      else drive_tjob(t, directed_job);
      return;
    end
    if (jobs_left > 0 && live_count < max_live && $urandom_range(99, 0) < d3_percent) begin
      t = free_tracker(0, NUM_REQ_TRK - 1);
      if (t >= 0) begin
        drive_djob(t, make_job(1'b1));
        jobs_left--;
      end
    end
    if (!s_tjob_valid && jobs_left > 0 && live_count < max_live &&
        $urandom_range(99, 0) < tjob_percent) begin
      if ($urandom_range(99, 0) < stash_percent) begin
        t = free_tracker(0, NUM_REQ_TRK - 1);
        if (t >= 0) drive_tjob(t, make_stash());
      end else begin
        t = free_tracker(NUM_REQ_TRK, NUM_TRK - 1);
        if (t >= 0) drive_tjob(t, make_job(1'b0));
      end
      if (t >= 0) jobs_left--;
    end
  endtask

  task automatic drive_channel();
    if (stall_left > 0) begin
      stall_left--;
      m_snpo_ready = 1'b0;
    end else if ($urandom_range(999, 0) < stall_percent) begin
      stall_left = $urandom_range(stall_max, 1);
      m_snpo_ready = 1'b0;
    end else begin
      m_snpo_ready = $urandom_range(99, 0) < ready_percent;
    end
  endtask

  task automatic drive_answers();
    int idx[$];
    s_rspi_valid = 1'b0;
    s_dati_valid = 1'b0;

    // snoop responses, else now and then a CompAck, which the engine must not count
    idx = answers.find_first_index(a) with (!a.data && a.due <= cycle);
    if (idx.size() > 0 && $urandom_range(3, 0) != 0) begin
      answer_t a;
      a = answers[idx[0]];
      answers.delete(idx[0]);
      s_rspi_valid = 1'b1;
      s_rspi_opcode = RSPI_SNP_RESP;
      s_rspi_src = a.agent;
      s_rspi_htxn = a.trk;
      s_rspi_state = a.state;
      s_rspi_fwd = a.fwd;
      s_rspi_evicting = a.evicting;
    end else if ($urandom_range(99, 0) < noise_percent) begin
      s_rspi_valid = 1'b1;
      s_rspi_opcode = RSPI_COMP_ACK;
      s_rspi_htxn = $urandom_range(NUM_TRK - 1, 0);
      s_rspi_state = $urandom_range(3, 0);
    end

    // data responses count on beat 1, and write data never
    if (dat_second_beat) begin
      if (dat_gap > 0) begin
        dat_gap--;
      end else begin
        dat_second_beat = 1'b0;
        s_dati_valid = 1'b1;
        s_dati_opcode = DATI_SNP_RESP;
        s_dati_htxn = dat_answer.trk;
        s_dati_beat = 1'b1;
        s_dati_state = dat_answer.state;
        s_dati_fwd = dat_answer.fwd;
        s_dati_evicting = dat_answer.evicting;
      end
    end else begin
      idx = answers.find_first_index(a) with (a.data && a.due <= cycle);
      if (idx.size() > 0 && $urandom_range(3, 0) != 0) begin
        dat_answer = answers[idx[0]];
        answers.delete(idx[0]);
        dat_second_beat = 1'b1;
        dat_gap = $urandom_range(3, 0) == 0 ? $urandom_range(4, 1) : 0;
        s_dati_valid = 1'b1;
        s_dati_opcode = DATI_SNP_RESP;
        s_dati_htxn = dat_answer.trk;
        s_dati_beat = 1'b0;
        s_dati_state = dat_answer.state;
        s_dati_fwd = dat_answer.fwd;
        s_dati_evicting = dat_answer.evicting;
      end else if ($urandom_range(99, 0) < noise_percent) begin
        s_dati_valid = 1'b1;
        s_dati_opcode = DATI_WRITE;
        s_dati_htxn = $urandom_range(NUM_TRK - 1, 0);
        s_dati_beat = $urandom_range(1, 0);
        s_dati_state = $urandom_range(3, 0);
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst) begin
      drive_jobs();
      drive_channel();
      drive_answers();
    end
  end

  // TESTS
  task automatic default_knobs();
    jobs_left = 0;
    max_live = NUM_TRK;
    d3_percent = 20;
    tjob_percent = 10;
    list_weight = 1;
    bcast_weight = 1;
    coarse_weight = 1;
    stash_percent = 30;
    ready_percent = 80;
    stall_percent = 0;
    stall_max = 1;
    answer_delay_max = 12;
    data_percent = 30;
    noise_percent = 10;
  endtask

  task automatic run_jobs(int count);
    jobs_left = count;
    while ((jobs_left > 0 || live_count > 0 || s_tjob_valid || s_djob_valid) && cycle < CYCLE_LIMIT)
      @(posedge clk);
    repeat (50) @(posedge clk);
    if (live_count != 0) error($sformatf("%0d jobs never finished", live_count));
    if (answers.size() != 0) error($sformatf("%0d answers left", answers.size()));
  endtask

  // jobs scaled so that each set issues some tens of thousands of snoops
  function automatic int job_count(int snoops_per_job);
    int count;
    count = 60000 / snoops_per_job;
    return count < 100 ? 100 : count > 1500 ? 1500 : count;
  endfunction

  task automatic test_list();
    list_weight = 1;
    bcast_weight = 0;
    coarse_weight = 0;
    d3_percent = 40;
    tjob_percent = 20;
    run_jobs(2000);
  endtask

  task automatic test_broadcast();
    list_weight = 1;
    bcast_weight = 4;
    coarse_weight = 0;
    run_jobs(job_count(NUM_CA));
  endtask

  task automatic test_coarse();
    list_weight = 1;
    bcast_weight = 0;
    coarse_weight = 4;
    d3_percent = 30;
    tjob_percent = 20;
    run_jobs(job_count(NUM_CA / 3));
  endtask

  // one coarse job at a time: every single set group with every exclusion in and around it,
  // then the first and last groups together, all groups, and an empty vector
  task automatic test_coarse_edges();
    job_t job;
    bit from_d3;
    max_live = 0;
    for (int g = 0; g < GROUPS_USED; g++) begin
      for (int e = -1; e <= GROUP_SIZE; e++) begin
        job.opcode = SNP_INV;
        job.mode = SJOB_COARSE;
        job.list = random_bits();
        job.list[NUM_GROUPS-1:0] = '0;
        job.list[g] = 1'b1;
        if (e == GROUP_SIZE && g + 1 < GROUPS_USED) job.list[g+1] = 1'b1;
        job.excl_valid = e >= 0;
        job.excl = (e >= 0) ? g * GROUP_SIZE + e : random_io();
        if (job.excl_valid && job.excl >= NUM_CA + NUM_IO) job.excl = NUM_CA - 1;
        job.line = random_line();
        job.fwd_id = '0;
        job.fwd_txn = '0;
        from_d3 = (g + e) % 2 == 0;
        single_job(job, from_d3);
        // a single snoop passed through on the same tracker, right after its coarse job
        if (from_d3) single_job(single_target(), 1'b1, last_directed_trk);
      end
    end
    for (int v = 0; v < 3; v++) begin
      job.list = random_bits();
      job.list[NUM_GROUPS-1:0] = '0;
      if (v == 0) begin
        job.list[0] = 1'b1;
        job.list[GROUPS_USED-1] = 1'b1;
      end else if (v == 1) begin
        for (int i = 0; i < GROUPS_USED; i++) job.list[i] = 1'b1;
      end
      job.excl_valid = v == 1;
      job.excl = NUM_CA - 1;
      single_job(job, 1'b1);
      single_job(job, 1'b0);
    end
    max_live = NUM_TRK;
    coarse_weight = 1;
    bcast_weight = 0;
    list_weight = 0;
    run_jobs(200);
  endtask

  function automatic job_t single_target();
    job_t job;
    job.opcode = $urandom_range(SNP_FWD_ONCE, SNP_INV);
    job.mode = SJOB_LIST;
    job.list = '0;
    job.list[PTR_W-1:0] = random_ca();
    job.list[PTR_W] = 1'b1;
    job.excl_valid = 1'b0;
    job.excl = '0;
    job.line = random_line();
    job.fwd_id = $urandom_range((1 << AGENT_W) - 1, 0);
    job.fwd_txn = $urandom_range((1 << TXN_W) - 1, 0);
    return job;
  endfunction

  task automatic single_job(job_t job, bit from_d3, int trk = -1);
    directed_job = job;
    directed_d3 = from_d3;
    directed_trk = trk;
    directed_pending = 1'b1;
    @(posedge clk);
    while (directed_pending || live_count > 0 || s_tjob_valid || s_djob_valid) @(posedge clk);
  endtask

  task automatic test_mixed();
    d3_percent = 30;
    tjob_percent = 20;
    noise_percent = 20;
    run_jobs(job_count(NUM_CA / 2));
  endtask

  task automatic test_backpressure();
    ready_percent = 50;
    stall_percent = 20;
    stall_max = 4 * NUM_CA;
    answer_delay_max = 60;
    d3_percent = 30;
    tjob_percent = 20;
    run_jobs(job_count(NUM_CA));
  endtask

  // a stream of broadcasts with coarse jobs among them, and list jobs beside, so that every
  // job of the broadcast group waits its longest
  task automatic test_group_turns();
    list_weight = 2;
    bcast_weight = 2;
    coarse_weight = 2;
    d3_percent = 60;
    tjob_percent = 40;
    ready_percent = 90;
    run_jobs(job_count(NUM_CA / 3));
  endtask

  task automatic require(int count, string what);
    if (count == 0) error($sformatf("the test reached no %s", what));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "snoop_mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    live_count = 0;
    last_group_kind = -1;
    max_wait_ratio_num = 0;
    max_wait_ratio_den = 1;
    default_knobs();
    repeat (4) @(negedge clk);
    rst = 1'b0;
    case (test_name)
      "snoop_list": test_list();
      "snoop_broadcast": test_broadcast();
      "snoop_coarse": test_coarse();
      "snoop_coarse_edges": test_coarse_edges();
      "snoop_mixed": test_mixed();
      "snoop_backpressure": test_backpressure();
      "snoop_group_turns": test_group_turns();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d cycles, %0d jobs done (%0d list, %0d broadcast, %0d coarse), %0d snoops, %0d stalled",
             cycle, n_done, n_jobs[KIND_LIST], n_jobs[KIND_BCAST], n_jobs[KIND_COARSE], n_snoops,
             n_stalled_snoops);
    $display("coarse: %0d from D3, %0d from trackers, exclusion in a set group %0d, in a clear group %0d, I/O %0d, none %0d",
             n_coarse_d3, n_coarse_tjob, n_coarse_excl_in, n_coarse_excl_clear, n_coarse_excl_io,
             n_coarse_no_excl);
    $display("coarse snoops of agent %0d: %0d, jobs with a clear group to jump: %0d, coarse and broadcast turns: %0d, cycles with both issuing: %0d",
             NUM_CA - 1, n_coarse_last_agent, n_coarse_jumps, n_turns, n_both_group_kinds);
    $display("longest wait of a group job: %0d of its bound %0d channel cycles", max_wait_ratio_num,
             max_wait_ratio_den);
    require(n_done, "finished job");
    case (test_name)
      "snoop_list": begin
        require(n_list_excl, "list job with a listed agent left out");
        require(n_stash, "stash offer");
      end
      "snoop_broadcast": begin
        require(n_jobs[KIND_BCAST], "broadcast job");
        require(n_bcast_excl, "broadcast with an exclusion");
      end
      "snoop_coarse", "snoop_coarse_edges": begin
        require(n_coarse_d3, "coarse job from D3");
        require(n_coarse_tjob, "coarse job from a tracker");
        require(n_coarse_excl_in, "coarse exclusion in a set group");
        require(n_coarse_excl_clear, "coarse exclusion in a clear group");
        require(n_coarse_excl_io, "coarse exclusion of an I/O agent");
        require(n_coarse_no_excl, "coarse job without exclusion");
        require(n_coarse_last_agent, "coarse snoop of the last caching agent");
        require(n_coarse_jumps, "coarse jump over a clear group");
      end
      default: begin
        require(n_jobs[KIND_COARSE], "coarse job");
        require(n_jobs[KIND_BCAST], "broadcast job");
        require(n_turns, "coarse snoop next to a broadcast snoop");
        require(n_both_group_kinds, "cycle with coarse and broadcast jobs issuing");
        require(n_stalled_snoops, "stalled snoop");
      end
    endcase
    if (test_name == "snoop_coarse_edges") begin
      require(n_zero_jobs, "coarse job without snoops");
      require(n_pass_after_coarse, "single snoop passed through after a coarse job");
    end
    if (errors != 0) begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("TEST %s PASSED", test_name);
    $finish;
  end

  initial begin
    #(10 * CYCLE_LIMIT + 1000);
    $display("TEST %s FAILED (watchdog)", test_name);
    $fatal(1, "%s: time-out", test_name);
  end

endmodule
