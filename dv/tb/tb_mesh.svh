// CHANNEL NUMBERS
localparam int NUM_AGENTS_TB = NUM_CA + NUM_IO;
localparam int IN_SNP = 0;  // home to agent
localparam int IN_RSP = 1;
localparam int IN_DAT = 2;
localparam int IN_FWD = 3;  // owner to requester
localparam int OUT_REQ = 0;  // agent to home
localparam int OUT_RSP = 1;
localparam int OUT_DAT = 2;
localparam int MESH_MAX_CREDITS = 31;
localparam int DATA_IDLE_EVERY = 32;  // data input idles at least once in this many cycles

// KNOBS
int delay_max[4];  // delivery delay per incoming channel
int delay_min[4];
int send_delay_max[3];  // delay before an agent's flit may leave
int mesh_depth;  // credits the mesh gives for each output channel
int snoop_depth;  // snoop credits the mesh gives, mesh_depth when 0
int credit_delay[3];  // cycles from delivery of a flit to the return of its credit
int withhold_rate;  // per mille of cycles that start a credit hold
int withhold_max;
int withhold_mask;  // channels whose credits may be held, bit per channel
int send_gap_rate;  // per mille of cycles an input channel stays idle
int send_oldest;  // send in issue order across agents

// STATE
msg_t in_pipe[NUM_AGENTS_TB*4][$];
msg_t out_queue[NUM_AGENTS_TB*3][$];
int in_total;
int out_total[3];
longint in_last_due[NUM_AGENTS_TB*4];
longint out_last_due[NUM_AGENTS_TB*3];
longint msg_seq;

int tb_credits[3];  // credits the home gave to the mesh
longint tb_credit_pulses[3];
longint tb_flits_sent[3];
int owed[3];  // credits the mesh still has to return
longint credit_due[3][$];  // return cycles of credits held back by credit_delay
int home_credits[3];  // credits held by the home
int withhold_left[3];
int data_busy_run;
longint flits_seen[3];

// trace of snoops for directed checks
int trace_on;
msg_t snoop_trace[$];
msg_t rsp_trace[$];

// perf probes
longint last_req_stamp;
longint first_snp_stamp;

// PACKING
function automatic logic [REQ_FLIT_W-1:0] pack_req(msg_t m);
  logic [REQ_FLIT_W-1:0] f;
  f = '0;
  f[REQ_OP_LSB+:REQ_OP_W] = m.op[REQ_OP_W-1:0];
  f[REQ_SRC_LSB+:AGENT_W] = m.src[AGENT_W-1:0];
  f[REQ_TXN_LSB+:TXN_W] = m.txn[TXN_W-1:0];
  f[REQ_ADDR_LSB+:ADDR_W] = m.addr[ADDR_W-1:0];
  f[REQ_QOS_LSB] = m.qos[0];
  f[REQ_GRANTED_LSB] = m.granted[0];
  f[REQ_AMO_OP_LSB+:AMO_OP_W] = m.amo_op[AMO_OP_W-1:0];
  f[REQ_AMO_SIZE_LSB+:AMO_SIZE_W] = m.amo_size[AMO_SIZE_W-1:0];
  f[REQ_STASH_TGT_LSB+:AGENT_W] = m.stash_tgt[AGENT_W-1:0];
  return f;
endfunction

function automatic logic [RSPI_FLIT_W-1:0] pack_rspi(msg_t m);
  logic [RSPI_FLIT_W-1:0] f;
  f = '0;
  f[RSPI_OP_LSB+:RSPI_OP_W] = m.op[RSPI_OP_W-1:0];
  f[RSPI_SRC_LSB+:AGENT_W] = m.src[AGENT_W-1:0];
  f[RSPI_HTXN_LSB+:TRK_W] = m.htxn[TRK_W-1:0];
  f[RSPI_STATE_LSB+:LST_W] = m.state[LST_W-1:0];
  f[RSPI_FWD_LSB] = m.fwd[0];
  f[RSPI_EVICTING_LSB] = m.evicting[0];
  f[RSPI_TXN_LSB+:TXN_W] = m.txn[TXN_W-1:0];
  return f;
endfunction

function automatic logic [DATI_FLIT_W-1:0] pack_dati(msg_t m);
  logic [DATI_FLIT_W-1:0] f;
  f = '0;
  f[DATI_OP_LSB+:DATI_OP_W] = m.op[DATI_OP_W-1:0];
  f[DATI_SRC_LSB+:AGENT_W] = m.src[AGENT_W-1:0];
  f[DATI_HTXN_LSB+:TRK_W] = m.htxn[TRK_W-1:0];
  f[DATI_BEAT_LSB] = m.beat[0];
  f[DATI_STATE_LSB+:LST_W] = m.state[LST_W-1:0];
  f[DATI_FWD_LSB] = m.fwd[0];
  f[DATI_EVICTING_LSB] = m.evicting[0];
  f[DATI_BE_LSB+:BE_W] = m.be;
  f[DATI_DATA_LSB+:DATA_W] = m.data;
  return f;
endfunction

function automatic msg_t unpack_snp(logic [SNP_FLIT_W-1:0] f);
  msg_t m;
  m = '{default: 0};
  m.op = int'(f[SNP_OP_LSB+:SNP_OP_W]);
  m.tgt = int'(f[SNP_TGT_LSB+:AGENT_W]);
  m.htxn = int'(f[SNP_HTXN_LSB+:TRK_W]);
  m.line = longint'(f[SNP_LINE_LSB+:LINE_W]);
  m.fwd_id = int'(f[SNP_FWD_ID_LSB+:AGENT_W]);
  m.fwd_txn = int'(f[SNP_FWD_TXN_LSB+:TXN_W]);
  return m;
endfunction

function automatic msg_t unpack_rspo(logic [RSPO_FLIT_W-1:0] f);
  msg_t m;
  m = '{default: 0};
  m.op = int'(f[RSPO_OP_LSB+:RSPO_OP_W]);
  m.tgt = int'(f[RSPO_TGT_LSB+:AGENT_W]);
  m.txn = int'(f[RSPO_TXN_LSB+:TXN_W]);
  m.htxn = int'(f[RSPO_HTXN_LSB+:TRK_W]);
  m.state = int'(f[RSPO_STATE_LSB+:LST_W]);
  m.status = int'(f[RSPO_STATUS_LSB+:STS_W]);
  m.qos = int'(f[RSPO_QOS_LSB]);
  return m;
endfunction

function automatic msg_t unpack_dato(logic [DATO_FLIT_W-1:0] f);
  msg_t m;
  m = '{default: 0};
  m.tgt = int'(f[DATO_TGT_LSB+:AGENT_W]);
  m.txn = int'(f[DATO_TXN_LSB+:TXN_W]);
  m.htxn = int'(f[DATO_HTXN_LSB+:TRK_W]);
  m.beat = int'(f[DATO_BEAT_LSB]);
  m.state = int'(f[DATO_STATE_LSB+:LST_W]);
  m.status = int'(f[DATO_STATUS_LSB+:STS_W]);
  m.be = f[DATO_BE_LSB+:BE_W];
  m.data = f[DATO_DATA_LSB+:DATA_W];
  return m;
endfunction

// KNOB DEFAULTS
function automatic void mesh_defaults();
  for (int c = 0; c < 4; c++) begin
    delay_max[c] = 4;
    delay_min[c] = 0;
  end
  withhold_mask = 7;
  for (int c = 0; c < 3; c++) send_delay_max[c] = 3;
  mesh_depth = 8;
  snoop_depth = 0;
  for (int c = 0; c < 3; c++) credit_delay[c] = 0;
  withhold_rate = 5;
  withhold_max = 20;
  send_gap_rate = 100;
  send_oldest = 0;
endfunction

function automatic void mesh_quiet_knobs();
  for (int c = 0; c < 4; c++) begin
    delay_max[c] = 0;
    delay_min[c] = 0;
  end
  for (int c = 0; c < 3; c++) begin
    send_delay_max[c] = 0;
    credit_delay[c] = 0;
  end
  mesh_depth = 16;
  withhold_rate = 0;
  send_gap_rate = 0;
  send_oldest = 1;
endfunction

// credit return bound Tc under the current knobs
function automatic int mesh_tc();
  int held;
  held = 0;
  for (int c = 0; c < 3; c++) if (credit_delay[c] > held) held = credit_delay[c];
  return delay_max[IN_SNP] + delay_max[IN_RSP] + delay_max[IN_DAT] + held + withhold_max + MESH_MAX_CREDITS + 4;
endfunction

// RESET
function automatic void mesh_reset();
  for (int i = 0; i < NUM_AGENTS_TB * 4; i++) begin
    in_pipe[i].delete();
    in_last_due[i] = 0;
  end
  for (int i = 0; i < NUM_AGENTS_TB * 3; i++) begin
    out_queue[i].delete();
    out_last_due[i] = 0;
  end
  in_total = 0;
  for (int c = 0; c < 3; c++) begin
    out_total[c] = 0;
    tb_credits[c] = 0;
    tb_credit_pulses[c] = 0;
    tb_flits_sent[c] = 0;
    owed[c] = c == IN_SNP && snoop_depth > 0 ? snoop_depth : mesh_depth;
    credit_due[c].delete();
    home_credits[c] = 0;
    withhold_left[c] = 0;
    flits_seen[c] = 0;
  end
  s_req_valid <= 1'b0;
  s_rsp_valid <= 1'b0;
  s_dat_valid <= 1'b0;
  s_req_flit <= '0;
  s_rsp_flit <= '0;
  s_dat_flit <= '0;
  m_snp_credit <= 1'b0;
  m_rsp_credit <= 1'b0;
  m_dat_credit <= 1'b0;
endfunction

// QUEUES
function automatic void send_to_home(int channel, msg_t m, int hold = 0);
  /*verilator no_inline_task*/
  int index;
  longint due;
  index = m.src * 3 + channel;
  due = now + hold + (send_delay_max[channel] > 0 ? $urandom_range(send_delay_max[channel], 0) : 0);
  if (due < out_last_due[index]) due = out_last_due[index];
  out_last_due[index] = due;
  m.due = due;
  m.seq = msg_seq++;
  out_queue[index].push_back(m);
  out_total[channel]++;
endfunction

function automatic void deliver_later(int kind, int agent, msg_t m);
  int index;
  longint due;
  index = agent * 4 + kind;
  due = now + (delay_max[kind] > delay_min[kind] ? $urandom_range(delay_max[kind], delay_min[kind]) : delay_min[kind]);
  if (due < in_last_due[index]) due = in_last_due[index];
  in_last_due[index] = due;
  m.due = due;
  in_pipe[index].push_back(m);
  in_total++;
endfunction

// SAMPLE THE HOME'S OUTPUTS
function automatic void mesh_sample();
  msg_t m;
  if (s_req_credit) take_credit(OUT_REQ);
  if (s_rsp_credit) take_credit(OUT_RSP);
  if (s_dat_credit) take_credit(OUT_DAT);

  if (m_snp_valid) begin
    m = unpack_snp(m_snp_flit);
    m.stamp = now - 1;
    home_flit(IN_SNP);
    if (m.tgt >= NUM_CA) fail($sformatf("snoop %0d for line %h to agent %0d, which is not a caching agent",
                                        m.op, m.line, m.tgt));
    else begin
      monitor_snoop(m);
      deliver_later(IN_SNP, m.tgt, m);
    end
  end
  if (m_rsp_valid) begin
    m = unpack_rspo(m_rsp_flit);
    m.stamp = now - 1;
    home_flit(IN_RSP);
    if (m.tgt >= NUM_AGENTS_TB) fail($sformatf("response %0d to agent %0d, which does not exist", m.op, m.tgt));
    else begin
      monitor_response(m);
      deliver_later(IN_RSP, m.tgt, m);
    end
  end
  if (m_dat_valid) begin
    m = unpack_dato(m_dat_flit);
    m.stamp = now - 1;
    home_flit(IN_DAT);
    if (m.tgt >= NUM_AGENTS_TB) fail($sformatf("CompData to agent %0d, which does not exist", m.tgt));
    else begin
      monitor_data(m);
      deliver_later(IN_DAT, m.tgt, m);
    end
  end
endfunction

function automatic void take_credit(int channel);
  check_credit_timing(channel, now - 1);
  tb_credits[channel]++;
  tb_credit_pulses[channel]++;
  if (tb_credit_pulses[channel] > tb_flits_sent[channel] + 8)
    fail($sformatf("home returned more than 8 credits on input channel %0d", channel));
endfunction

function automatic void home_flit(int channel);
  flits_seen[channel]++;
  if (home_credits[channel] == 0) fail($sformatf("home sent on output channel %0d without a credit", channel));
  else home_credits[channel]--;
endfunction

// DELIVER TO AGENTS
function automatic void mesh_deliver();
  int first;
  int kind;
  msg_t m;
  if (in_total == 0) return;
  first = $urandom_range(3, 0);
  for (int a = 0; a < NUM_AGENTS_TB; a++) begin
    for (int k = 0; k < 4; k++) begin
      kind = (first + k) % 4;
      while (in_pipe[a*4+kind].size() > 0 && in_pipe[a*4+kind][0].due <= now) begin
        m = in_pipe[a*4+kind].pop_front();
        in_total--;
        if (kind != IN_FWD) credit_back(kind);
        agent_receive(kind, a, m);
      end
    end
  end
endfunction

function automatic void credit_back(int kind);
  if (credit_delay[kind] > 0) credit_due[kind].push_back(now + credit_delay[kind]);
  else owed[kind]++;
endfunction

// DRIVE THE HOME'S INPUTS
function automatic int pick_sender(int channel);
  int best;
  int start;
  int index;
  best = -1;
  if (out_total[channel] == 0) return -1;
  start = send_oldest ? 0 : $urandom_range(NUM_AGENTS_TB - 1, 0);
  for (int i = 0; i < NUM_AGENTS_TB; i++) begin
    index = ((start + i) % NUM_AGENTS_TB) * 3 + channel;
    if (out_queue[index].size() == 0 || out_queue[index][0].due > now) continue;
    if (!send_oldest) return index;
    if (best < 0 || out_queue[index][0].seq < out_queue[best][0].seq) best = index;
  end
  return best;
endfunction

function automatic void mesh_drive();
  int index;
  msg_t m;

  // credits back to the home
  for (int c = 0; c < 3; c++) begin
    while (credit_due[c].size() > 0 && credit_due[c][0] <= now) begin
      void'(credit_due[c].pop_front());
      owed[c]++;
    end
    if (withhold_left[c] > 0) withhold_left[c]--;
    else if (withhold_rate > 0 && ((withhold_mask >> c) & 1) && $urandom_range(999, 0) < withhold_rate)
      withhold_left[c] = $urandom_range(withhold_max, 1);
  end
  m_snp_credit <= give_credit(IN_SNP);
  m_rsp_credit <= give_credit(IN_RSP);
  m_dat_credit <= give_credit(IN_DAT);

  // request
  s_req_valid <= 1'b0;
  index = (tb_credits[OUT_REQ] > 0 && !gap()) ? pick_sender(OUT_REQ) : -1;
  if (index >= 0) begin
    m = out_queue[index].pop_front();
    out_total[OUT_REQ]--;
    tb_credits[OUT_REQ]--;
    tb_flits_sent[OUT_REQ]++;
    m.stamp = now;
    s_req_valid <= 1'b1;
    s_req_flit <= pack_req(m);
    request_sent(m);
  end

  // response
  s_rsp_valid <= 1'b0;
  index = (tb_credits[OUT_RSP] > 0 && !gap()) ? pick_sender(OUT_RSP) : -1;
  if (index >= 0) begin
    m = out_queue[index].pop_front();
    out_total[OUT_RSP]--;
    tb_credits[OUT_RSP]--;
    tb_flits_sent[OUT_RSP]++;
    m.stamp = now;
    s_rsp_valid <= 1'b1;
    s_rsp_flit <= pack_rspi(m);
    response_sent(m);
  end

  // data
  s_dat_valid <= 1'b0;
  index = (tb_credits[OUT_DAT] > 0 && !gap() && data_busy_run < DATA_IDLE_EVERY - 1) ? pick_sender(OUT_DAT) : -1;
  data_busy_run = index >= 0 ? data_busy_run + 1 : 0;
  if (index >= 0) begin
    m = out_queue[index].pop_front();
    out_total[OUT_DAT]--;
    tb_credits[OUT_DAT]--;
    tb_flits_sent[OUT_DAT]++;
    s_dat_valid <= 1'b1;
    s_dat_flit <= pack_dati(m);
    data_sent(m);
  end
endfunction

function automatic bit give_credit(int channel);
  if (owed[channel] == 0 || withhold_left[channel] > 0 || home_credits[channel] >= MESH_MAX_CREDITS) return 1'b0;
  owed[channel]--;
  home_credits[channel]++;
  return 1'b1;
endfunction

function automatic bit gap();
  return send_gap_rate > 0 && $urandom_range(999, 0) < send_gap_rate;
endfunction

function automatic int mesh_idle();
  return in_total == 0 && out_total[OUT_REQ] == 0 && out_total[OUT_RSP] == 0 && out_total[OUT_DAT] == 0;
endfunction
