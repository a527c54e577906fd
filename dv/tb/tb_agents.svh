// TRAFFIC KNOBS
int traffic_on;
int traffic_rate;  // per mille of cycles in which one more request is tried, may exceed 1000
int first_agent;
int last_agent;  // caching agents used by random traffic
int io_traffic;  // I/O agents take part
int max_outstanding;  // requests per agent
int weight_load;
int weight_store;
int weight_read_shared;
int weight_read_unique;
int weight_upgrade;
int weight_evict;
int weight_write_back;
int weight_atomic;
int amo_refused_rate;  // per mille of random atomics that are malformed
int io_write_rate;  // per mille of I/O requests that are WritePartial
int full_mask_rate;  // per mille of WritePartials with every byte enabled
int high_qos_rate;  // per mille of requests in the high class
int decline_rate;  // per mille of forward snoops an evicting agent does not forward
int answer_delay;  // extra cycles before any snoop answer
int data_delay_max;  // cycles between DBIDResp and WriteData
int data_delay_min;
int beat_gap_max;  // longest gap any request puts between its WriteData beats
int weight_stash;  // per mille of random I/O requests that are WriteStash
int stash_accept_rate;  // per mille of offers accepted where the target may accept
int stash_force_decline;  // every target declines
int stash_answer_delay;  // cycles before a target answers SnpStash
int agent_cache_lines;  // lines of the pool each caching agent can hold, 0 for no limit
longint pool[$];  // lines random traffic uses

longint watched_line = -1;  // +watch=LINE prints the life of one line
longint answer_held_line = -1;  // snoop answers for this line wait for hold_answer(..., 0)

function automatic void note(longint line, string text);
  /*verilator no_inline_task*/
  if (line == watched_line) $display("  watch cycle %0d line %h: %s", now - reset_end, line, text);
endfunction

// AGENT STATE
cline_t lines[bit [63:0]];
req_t reqs[int];
bit open_reqs[int];  // keys of reqs not yet done, so that periodic checks skip the done ones
int next_txn[NUM_AGENTS_TB];
int outstanding[NUM_AGENTS_TB];
int retried[NUM_AGENTS_TB*2][$];  // keys of retried requests per agent and class
bit resend_held[NUM_AGENTS_TB];  // the agent keeps its CreditGrants unused
int held_grants[$];  // keys whose grant arrived while their agent held resends
int data_wait[$];  // keys whose write data waits for its delay
longint data_due[$];
int requests_issued;
int requests_done;
int loads_checked;

// STASH STATE
int stash_writer[int];  // WriteStash key by htxn, from its DBIDResp on
int stash_fill[int];  // the target's fill record by htxn, from its accept until its CompAck leaves
int stash_offers;
int stash_accepts;
int stash_declines;
int stash_forced_declines;  // declines with a request of the line outstanding
bit stash_enabled = STASH_EN_RESET;  // FEATURE_CTRL.STASH_EN as last written
int stash_enable_writes;
longint htxn_dirty[NUM_TRK];  // cycle of the last SnpRespData beat 1 per tracker

// CAPACITY STATE
int capacity_evictions;  // Evicts and WriteBacks sent to make room
int capacity_write_backs;
int capacity_declines;  // SnpStash declined for want of room
int capacity_no_victim;  // reads given up because every held line was busy

localparam bit [31:0] ALL_BYTES = 32'hffff_ffff;

function automatic bit [63:0] line_key(int agent, longint line);
  return {agent[15:0], line[47:0]};
endfunction

function automatic int req_key(int agent, int txn);
  return agent * 256 + txn;
endfunction

function automatic longint make_line(longint tag, int set);
  longint line;
  line = tag << (SLICE_W + SET_W);
  line = line | (longint'(set) << SLICE_W) | longint'(slice_id);
  return line & ((64'd1 << LINE_W) - 1);
endfunction

function automatic bit in_slice(longint addr);
  return ((addr >> OFFSET_W) & ((64'd1 << SLICE_W) - 1)) == longint'(slice_id);
endfunction

function automatic int line_set(longint line);
  return int'((line >> SLICE_W) & (NUM_SETS - 1));
endfunction

function automatic bit [511:0] random_line();
  bit [511:0] v;
  for (int i = 0; i < 16; i++) v[32*i+:32] = $urandom();
  return v;
endfunction

function automatic bit [63:0] random_mask();
  bit [63:0] v;
  v = {$urandom(), $urandom()};
  case ($urandom_range(3, 0))
    0: v = v & {$urandom(), $urandom()};
    1: v = v | {$urandom(), $urandom()};
    2: v = 64'd1 << $urandom_range(63, 0);
    default: ;
  endcase
  return v;
endfunction

function automatic cline_t get_line(int agent, longint line);
  /*verilator no_inline_task*/
  cline_t c;
  bit [63:0] key;
  key = line_key(agent, line);
  if (lines.exists(key)) return lines[key];
  c = '{default: 0};
  c.busy_txn = -1;
  c.state = LST_I;
  return c;
endfunction

function automatic void put_line(int agent, longint line, cline_t c);
  /*verilator no_inline_task*/
  lines[line_key(agent, line)] = c;
endfunction

function automatic void set_state(int agent, longint line, int state);
  cline_t c;
  c = get_line(agent, line);
  c.state = state;
  put_line(agent, line, c);
  case (ref_holder(line, agent, state))
    0: ;
    2: fail($sformatf("model given a holder state for agent %0d on line %h, outside the caching agents", agent, line));
    default: fail($sformatf("single writer or multiple readers broken on line %h by agent %0d", line, agent));
  endcase
endfunction

// RESET
function automatic void agents_reset();
  lines.delete();
  reqs.delete();
  open_reqs.delete();
  data_wait.delete();
  data_due.delete();
  amo_reset();
  for (int a = 0; a < NUM_AGENTS_TB; a++) begin
    outstanding[a] = 0;
    retried[2*a].delete();
    retried[2*a+1].delete();
    resend_held[a] = 0;
  end
  held_grants.delete();
  stash_writer.delete();
  stash_fill.delete();
  stash_port_reset();
endfunction

function automatic void traffic_defaults();
  traffic_on = 0;
  traffic_rate = 300;
  first_agent = 0;
  last_agent = NUM_CA - 1;
  io_traffic = 1;
  max_outstanding = 4;
  weight_load = 10;
  weight_store = 20;
  weight_read_shared = 30;
  weight_read_unique = 20;
  weight_upgrade = 15;
  weight_evict = 15;
  weight_write_back = 15;
  weight_atomic = 0;
  amo_refused_rate = 125;
  io_write_rate = 500;
  full_mask_rate = 200;
  high_qos_rate = 300;
  decline_rate = 500;
  answer_delay = 0;
  weight_stash = 40;
  stash_accept_rate = 500;
  stash_force_decline = 0;
  stash_answer_delay = 0;
  // stash stress runs
  void'($value$plusargs("weight_stash=%d", weight_stash));
  void'($value$plusargs("stash_accept_rate=%d", stash_accept_rate));
  void'($value$plusargs("stash_answer_delay=%d", stash_answer_delay));
  agent_cache_lines = 0;
  void'($value$plusargs("agent_cache_lines=%d", agent_cache_lines));
  data_delay_max = 4;
  data_delay_min = 0;
  beat_gap_max = 0;
endfunction

// ISSUE
function automatic int issue(int agent, int op, longint line, int qos = -1, bit [63:0] wmask = '1,
                             bit [511:0] wdata = '0, int expect_error = 0);
  /*verilator no_inline_task*/
  req_t r;
  cline_t c;
  int txn;
  msg_t m;
  c = get_line(agent, line);
  if (c.busy_txn >= 0 || c.evict_out || c.wb_out)
    fail($sformatf("testbench issued a second request from agent %0d on line %h", agent, line));
  txn = next_txn[agent];
  for (int tries = 0; reqs.exists(req_key(agent, txn)) && reqs[req_key(agent, txn)].phase != RQ_DONE; tries++) begin
    if (tries == 256) begin
      fail($sformatf("testbench issued a request from agent %0d, which has 256 open", agent));
      end_test();
    end
    txn = (txn + 1) % 256;
  end
  next_txn[agent] = (txn + 1) % 256;

  r = '{default: 0};
  r.agent = agent;
  r.txn = txn;
  r.op = op;
  r.line = line;
  r.addr = (line << OFFSET_W) | longint'($urandom_range(63, 0));
  r.qos = qos >= 0 ? qos : ($urandom_range(999, 0) < high_qos_rate);
  r.phase = RQ_QUEUED;
  r.wmask = wmask;
  r.wdata = wdata;
  r.issue_cycle = now;
  r.expect_error = expect_error;
  r.stash_entry = -1;
  r.data_delay = data_delay_max > data_delay_min ? $urandom_range(data_delay_max, data_delay_min) : data_delay_min;

  // the agent's own side of the request
  if (!expect_error) begin
    if (op == REQ_EVICT) begin
      c.evict_out = 1;
      ref_evicting(line, agent);
    end
    if (op == REQ_WRITE_BACK) begin
      c.wb_out = 1;
      c.wb_snooped = 0;
      c.wb_data = c.data;
    end
    if (op == REQ_WRITE_PARTIAL || op == REQ_WRITE_STASH) ref_wp_request(line, agent, txn, wmask, wdata);
    if (op == REQ_READ_ONCE) r.once_start = ref_once_start(line);
  end
  c.busy_txn = txn;
  c.held = 0;
  put_line(agent, line, c);
  reqs[req_key(agent, txn)] = r;
  open_reqs[req_key(agent, txn)] = 1;
  outstanding[agent]++;
  requests_issued++;

  m = '{default: 0};
  m.op = op;
  m.src = agent;
  m.txn = txn;
  m.addr = r.addr;
  m.line = line;
  m.qos = r.qos;
  send_to_home(OUT_REQ, m);
  note(line, $sformatf("agent %0d issues %0d txn %0d mask %h data %h", agent, op, txn, wmask, wdata));
  return req_key(agent, txn);
endfunction

// WriteStash from I/O agent io to caching agent target, as issue() returns the key.
// reqs[key].stash_seen, stash_outcome and stash_acked show how the offer went, and
// wait_stash(key) waits until W has its Comp and any accepted fill has its CompAck.
function automatic int issue_stash(int io, longint line, int target, bit [63:0] mask = '1, bit [511:0] data = '0,
                                   int qos = -1);
  int key;
  if (io < NUM_CA || target < 0 || target >= NUM_CA)
    fail($sformatf("testbench sent a WriteStash from agent %0d to agent %0d through issue_stash, use issue_bad_stash",
                   io, target));
  key = issue(io, REQ_WRITE_STASH, line, qos, mask, data);
  set_stash_target(key, target);
  return key;
endfunction

// WriteStash that the home must refuse (a caching agent as source, or a target at or
// above NUM_CA), as issue() returns the key
function automatic int issue_bad_stash(int agent, longint line, int target, bit [63:0] mask = '1, int qos = -1);
  int key;
  key = issue(agent, REQ_WRITE_STASH, line, qos, mask, random_line(), 1);
  set_stash_target(key, target);
  return key;
endfunction

// issue() queued the flit without a target
function automatic void set_stash_target(int key, int target);
  reqs[key].stash_tgt = target;
  for (int i = 0; i < out_queue[reqs[key].agent*3+OUT_REQ].size(); i++)
    if (out_queue[reqs[key].agent*3+OUT_REQ][i].txn == reqs[key].txn)
      out_queue[reqs[key].agent*3+OUT_REQ][i].stash_tgt = target;
  note(reqs[key].line, $sformatf("agent %0d WriteStash txn %0d names target %0d", reqs[key].agent, reqs[key].txn,
                                 target));
endfunction

task automatic wait_stash(int key, int limit = 50000);
  longint start;
  start = now;
  while (!stash_over(key) && now - start < limit && !test_over) @(negedge clk);
  if (!stash_over(key))
    fail($sformatf("WriteStash of agent %0d line %h not over after %0d cycles: phase %0d offered %0d outcome %0d",
                   reqs[key].agent, reqs[key].line, limit, reqs[key].phase, reqs[key].stash_seen,
                   reqs[key].stash_outcome));
endtask

// An offer that is due may leave the port a little after the writer's Comp, so it is
// waited for over STASH_OFFER_SLACK cycles. The end of test reports one that never came.
localparam int STASH_OFFER_SLACK = 1000;

function automatic bit stash_over(int key);
  req_t r;
  r = reqs[key];
  if (r.phase != RQ_DONE) return 0;
  if (!r.stash_seen) return r.expect_error || r.stash_disabled || r.stash_read_error || r.stash_home ||
      now - r.done_cycle > STASH_OFFER_SLACK;
  if (r.stash_outcome == STASH_NONE) return 0;
  return r.stash_outcome != STASH_ACCEPTED || r.stash_acked;
endfunction

// snoops of the tracker that no agent has answered yet, held answers included
function automatic int answers_open(int htxn);
  int count;
  count = 0;
  for (int a = 0; a < NUM_CA; a++) begin
    foreach (in_pipe[a*4+IN_SNP][i])
      if (in_pipe[a*4+IN_SNP][i].htxn == htxn && in_pipe[a*4+IN_SNP][i].op != SNP_STASH) count++;
    foreach (out_queue[a*3+OUT_RSP][i])
      if (out_queue[a*3+OUT_RSP][i].htxn == htxn && out_queue[a*3+OUT_RSP][i].op == RSPI_SNP_RESP) count++;
    foreach (out_queue[a*3+OUT_DAT][i])
      if (out_queue[a*3+OUT_DAT][i].htxn == htxn && out_queue[a*3+OUT_DAT][i].op == DATI_SNP_RESP &&
          out_queue[a*3+OUT_DAT][i].beat == 1)
        count++;
  end
  foreach (lines[key])
    if (lines[key].held && lines[key].held_snoop.htxn == htxn && lines[key].held_snoop.op != SNP_STASH) count++;
  return count;
endfunction

function automatic void request_sent(msg_t m);
  int key;
  cline_t c;
  c = get_line(m.src, m.line);
  // no request of a line between the target's accept and its CompAck
  if (c.busy_txn >= 0 && c.busy_txn != m.txn && reqs.exists(req_key(m.src, c.busy_txn)) &&
      reqs[req_key(m.src, c.busy_txn)].op == OP_STASH_FILL && reqs[req_key(m.src, c.busy_txn)].phase != RQ_DONE)
    fail($sformatf("agent %0d sent %s txn %0d for line %h between its stash accept and its CompAck", m.src,
                   request_name(m.op), m.txn, m.line));
  key = req_key(m.src, m.txn);
  if (!reqs.exists(key)) return;
  reqs[key].send_cycle = m.stamp;
  if (reqs[key].first_send == 0) reqs[key].first_send = m.stamp;
  if (m.op == REQ_WRITE_PARTIAL || m.op == REQ_WRITE_STASH) ref_wp_taken(m.line, m.src, m.txn, m.stamp);
  reqs[key].phase = RQ_SENT;
  if (reqs[key].retries == 0) reqs[key].snoop_base = snoops_of(reqs[key].line);
  if (m.op == REQ_WRITE_STASH) begin
    reqs[key].stash_disabled = !stash_enabled;
    reqs[key].stash_epoch = stash_enable_writes;
    reqs[key].stash_home = ref_home_owned(m.line) || atomic_open(m.line);
  end
  dir_request_sent(m);
  last_req_stamp = m.stamp;
endfunction

// An atomic of the line that is still open may leave it home owned at the stash's lookup.
function automatic bit atomic_open(longint line);
  foreach (open_reqs[key])
    if (is_atomic(reqs[key].op) && reqs[key].line == line && reqs[key].phase != RQ_DONE && !reqs[key].expect_error)
      return 1;
  return 0;
endfunction

function automatic void response_sent(msg_t m);
  int key;
  if (m.op != RSPI_COMP_ACK || !stash_fill.exists(m.htxn)) return;
  key = stash_fill[m.htxn];
  if (reqs[key].agent != m.src || !reqs[key].got_data) return;
  stash_fill.delete(m.htxn);
  if (stash_writer.exists(m.htxn) && reqs.exists(stash_writer[m.htxn])) reqs[stash_writer[m.htxn]].stash_acked = 1;
  stash_writer.delete(m.htxn);
  finish_request(key);
endfunction

function automatic void data_sent(msg_t m);
  if (m.op == DATI_SNP_RESP && m.beat == 1) htxn_dirty[m.htxn] = now;
  dir_answer_sent(m);
endfunction

function automatic void finish_request(int key);
  cline_t c;
  req_t r;
  r = reqs[key];
  r.phase = RQ_DONE;
  r.done_cycle = now;
  r.snoops = snoops_of(r.line) - r.snoop_base;
  reqs[key] = r;
  open_reqs.delete(key);
  c = get_line(r.agent, r.line);
  if (c.busy_txn == r.txn) c.busy_txn = -1;
  put_line(r.agent, r.line, c);
  outstanding[r.agent]--;
  requests_done++;
  note(r.line, $sformatf("agent %0d request %0d txn %0d done, data %0d forwarded %0d state %0d status %0d wb %0d",
                         r.agent, r.op, r.txn, r.got_data, r.rforwarded, r.rstate, r.rstatus, r.wb_reply));
  sample_request(r);
  atomic_after_release(key);
endfunction

// MESSAGES TO THE HOME
function automatic void send_response(int agent, int op, int htxn, int state = 0, int fwd = 0, int evicting = 0);
  msg_t m;
  m = '{default: 0};
  m.op = op;
  m.src = agent;
  m.htxn = htxn;
  m.state = state;
  m.fwd = fwd;
  m.evicting = evicting;
  send_to_home(OUT_RSP, m);
endfunction

function automatic void send_data(int agent, int op, int htxn, bit [511:0] data, bit [63:0] mask, int state = 0,
                                  int fwd = 0, int evicting = 0, int beat_gap = 0);
  msg_t m;
  for (int beat = 0; beat < 2; beat++) begin
    m = '{default: 0};
    m.op = op;
    m.src = agent;
    m.htxn = htxn;
    m.beat = beat;
    m.state = state;
    m.fwd = fwd;
    m.evicting = evicting;
    m.be = mask[32*beat+:32];
    m.data = data[256*beat+:256];
    send_to_home(OUT_DAT, m, beat == 1 ? beat_gap : 0);
  end
endfunction

// snoop answers go out after answer_delay extra cycles
function automatic void answer_snoop(int agent, msg_t snoop, int state, int fwd, int evicting, int with_data,
                                     bit [511:0] data);
  int saved;
  saved = send_delay_max[OUT_RSP];
  if (answer_delay > 0) begin
    send_delay_max[OUT_RSP] = answer_delay;
    send_delay_max[OUT_DAT] = answer_delay;
  end
  if (with_data) send_data(agent, DATI_SNP_RESP, snoop.htxn, data, '1, state, fwd, evicting);
  else send_response(agent, RSPI_SNP_RESP, snoop.htxn, state, fwd, evicting);
  if (answer_delay > 0) begin
    send_delay_max[OUT_RSP] = saved;
    send_delay_max[OUT_DAT] = saved;
  end
  if (snoop.line == answer_held_line) hold_answer(agent, snoop.htxn, 1'b1);
endfunction

// The agent's snoop answer to the tracker stays queued until released. Its other
// responses and data queue behind it.
function automatic void hold_answer(int agent, int htxn, bit hold);
  int index;
  for (int channel = OUT_RSP; channel <= OUT_DAT; channel++) begin
    index = agent * 3 + channel;
    for (int i = 0; i < out_queue[index].size(); i++)
      if (out_queue[index][i].htxn == htxn &&
          out_queue[index][i].op == (channel == OUT_DAT ? DATI_SNP_RESP : RSPI_SNP_RESP))
        out_queue[index][i].due = hold ? 64'h7fff_ffff_ffff_ffff : now;
  end
endfunction

// Every snoop answer that the agent holds is sent.
function automatic void release_answers(int agent);
  for (int channel = OUT_RSP; channel <= OUT_DAT; channel++)
    foreach (out_queue[agent * 3 + channel][i])
      if (out_queue[agent * 3 + channel][i].due == 64'h7fff_ffff_ffff_ffff) out_queue[agent * 3 + channel][i].due = now;
endfunction

function automatic void forward_data(int owner, msg_t snoop, int state, bit [511:0] data);
  msg_t m;
  if (snoop.fwd_id >= NUM_AGENTS_TB || snoop.fwd_id == owner) begin
    fail($sformatf("forward snoop to agent %0d names requester %0d", owner, snoop.fwd_id));
    return;
  end
  for (int beat = 0; beat < 2; beat++) begin
    m = '{default: 0};
    m.tgt = snoop.fwd_id;
    m.src = owner;
    m.txn = snoop.fwd_txn;
    m.htxn = snoop.htxn;
    m.beat = beat;
    m.state = state;
    m.status = STS_OK;
    m.be = ALL_BYTES;
    m.data = data[256*beat+:256];
    m.forwarded = 1;
    deliver_later(IN_FWD, snoop.fwd_id, m);
  end
endfunction

// RECEIVE
function automatic void agent_receive(int kind, int agent, msg_t m);
  case (kind)
    IN_SNP: agent_snoop(agent, m);
    IN_RSP: agent_response(agent, m);
    default: agent_data(agent, m);
  endcase
endfunction

function automatic int snoop_view(cline_t c);
  if (c.wb_out) return VIEW_WB;
  if (c.evict_out) return VIEW_EVICT;
  if (c.busy_txn >= 0 && c.state == LST_S) return VIEW_UPGRADE;
  return c.state;
endfunction

function automatic void agent_snoop(int agent, msg_t m);
  cline_t c;
  int is_forward;
  int forward;
  int view;
  c = get_line(agent, m.line);
  view = snoop_view(c);
  note(m.line, $sformatf("agent %0d gets snoop %0d htxn %0d in view %0d, fwd to %0d", agent, m.op, m.htxn, view,
                         m.fwd_id));
  is_forward = m.op == SNP_FWD_SHARED || m.op == SNP_FWD_UNIQUE || m.op == SNP_FWD_ONCE;
  sample_snoop(m.op, view);
  if (m.op == SNP_STASH) begin
    agent_stash(agent, m);
    return;
  end
  if (m.op > SNP_FWD_ONCE) begin
    fail($sformatf("agent %0d got snoop type %0d for line %h", agent, m.op, m.line));
    return;
  end
  if (is_forward) begin
    if (m.op == SNP_FWD_ONCE && m.fwd_id < NUM_CA)
      fail($sformatf("SnpFwdOnce for line %h names caching agent %0d as requester", m.line, m.fwd_id));
    if (m.op != SNP_FWD_ONCE && m.fwd_id >= NUM_CA)
      fail($sformatf("snoop %0d for line %h names I/O agent %0d as requester", m.op, m.line, m.fwd_id));
  end

  // write-back buffer answers every snoop
  if (c.wb_out) begin
    c.wb_snooped = 1;
    c.wb_snoop_op = m.op;
    put_line(agent, m.line, c);
    if (c.state != LST_I) set_state(agent, m.line, LST_I);
    case (m.op)
      SNP_INV: answer_snoop(agent, m, LST_I, 0, 1, 0, '0);
      SNP_INV_DATA: answer_snoop(agent, m, LST_I, 0, 1, 1, c.wb_data);
      SNP_FWD_SHARED: begin
        forward_data(agent, m, LST_S, c.wb_data);
        answer_snoop(agent, m, LST_I, 1, 1, 1, c.wb_data);
      end
      SNP_FWD_UNIQUE: begin
        forward_data(agent, m, LST_M, c.wb_data);
        answer_snoop(agent, m, LST_I, 1, 1, 0, '0);
      end
      default: begin
        forward_data(agent, m, LST_I, c.wb_data);
        answer_snoop(agent, m, LST_I, 1, 1, 0, '0);
      end
    endcase
    return;
  end

  // an Evict outstanding holds the answer until its Comp
  if (c.evict_out) begin
    if (c.held) fail($sformatf("agent %0d got a second snoop for line %h while one waits for its Evict", agent,
                               m.line));
    forward = 0;
    if (is_forward) begin
      if (c.state == LST_E && $urandom_range(999, 0) >= decline_rate) forward = 1;
      if (c.state == LST_S) fail($sformatf("forward snoop %0d to agent %0d, which evicts a shared copy of %h",
                                           m.op, agent, m.line));
    end
    if (m.op == SNP_INV && c.state == LST_E)
      fail($sformatf("SnpInv to agent %0d, which owns line %h in E", agent, m.line));
    if (forward)
      forward_data(agent, m, m.op == SNP_FWD_SHARED ? LST_S : m.op == SNP_FWD_UNIQUE ? LST_E : LST_I, c.data);
    c.held = 1;
    c.held_snoop = m;
    c.held_fwd = forward;
    put_line(agent, m.line, c);
    if (c.state != LST_I) set_state(agent, m.line, LST_I);
    sample_evict_cross(1, forward);
    return;
  end

  case (c.state)
    LST_I: begin
      if (is_forward || m.op == SNP_INV_DATA) begin
        if (!c.comp_stamp) fail($sformatf("snoop %0d to agent %0d, which holds line %h in I and released nothing",
                                           m.op, agent, m.line));
        else if (is_forward) sample_evict_cross(0, 0);
      end
      answer_snoop(agent, m, LST_I, 0, 0, 0, '0);
    end
    LST_S: begin
      if (m.op != SNP_INV && m.op != SNP_INV_DATA)
        fail($sformatf("forward snoop %0d to agent %0d, which holds line %h in S", m.op, agent, m.line));
      set_state(agent, m.line, LST_I);
      answer_snoop(agent, m, LST_I, 0, 0, 0, '0);
    end
    default: begin
      case (m.op)
        SNP_INV: begin
          fail($sformatf("SnpInv to agent %0d, which owns line %h", agent, m.line));
          set_state(agent, m.line, LST_I);
          answer_snoop(agent, m, LST_I, 0, 0, c.state == LST_M, c.data);
        end
        SNP_INV_DATA: begin
          set_state(agent, m.line, LST_I);
          answer_snoop(agent, m, LST_I, 0, 0, c.state == LST_M, c.data);
        end
        SNP_FWD_SHARED: begin
          forward_data(agent, m, LST_S, c.data);
          set_state(agent, m.line, LST_S);
          answer_snoop(agent, m, LST_S, 1, 0, c.state == LST_M, c.data);
        end
        SNP_FWD_UNIQUE: begin
          forward_data(agent, m, c.state, c.data);
          set_state(agent, m.line, LST_I);
          answer_snoop(agent, m, LST_I, 1, 0, 0, '0);
        end
        default: begin
          forward_data(agent, m, LST_I, c.data);
          answer_snoop(agent, m, c.state, 1, 0, 0, '0);
        end
      endcase
    end
  endcase
endfunction

// STASH TARGET
// With an Evict outstanding the offer waits for its Comp, as every snoop does. The
// target then declines while it has any request of the line outstanding, and otherwise
// accepts at stash_accept_rate. An accept opens a fill record under a txn of its own,
// which holds the line until the CompAck has left.
function automatic void agent_stash(int agent, msg_t m);
  cline_t c;
  c = get_line(agent, m.line);
  stash_offers++;
  if (c.evict_out) begin
    if (c.held) fail($sformatf("agent %0d got SnpStash for line %h while a snoop waits for its Evict", agent, m.line));
    c.held = 1;
    c.held_snoop = m;
    c.held_fwd = 0;
    put_line(agent, m.line, c);
    if (c.state != LST_I) set_state(agent, m.line, LST_I);
    note(m.line, $sformatf("agent %0d holds the stash of htxn %0d behind its Evict", agent, m.htxn));
    return;
  end
  if (c.state != LST_I)
    fail($sformatf("SnpStash for line %h to agent %0d, which still holds it in state %0d", m.line, agent, c.state));
  stash_decide(agent, m);
endfunction

function automatic void stash_decide(int agent, msg_t m);
  cline_t c;
  req_t r;
  int busy;
  bit full;
  int txn;
  int accept;
  int writer;
  c = get_line(agent, m.line);
  writer = stash_writer.exists(m.htxn) ? stash_writer[m.htxn] : -1;
  busy = c.busy_txn >= 0 || c.evict_out || c.wb_out || c.held;
  full = !busy && !stash_force_decline && !has_room(agent);
  accept = !busy && !full && !stash_force_decline && $urandom_range(999, 0) < stash_accept_rate;

  // a free txn of the target's own
  txn = next_txn[agent];
  for (int tries = 0; accept && reqs.exists(req_key(agent, txn)) && reqs[req_key(agent, txn)].phase != RQ_DONE;
       tries++) begin
    if (tries == 256) accept = 0;
    txn = (txn + 1) % 256;
  end
  note(m.line, $sformatf("agent %0d %s the stash of htxn %0d%s", agent, accept ? "accepts" : "declines", m.htxn,
                         busy ? " with a request outstanding" : full ? " for want of room" : ""));

  if (accept) begin
    next_txn[agent] = (txn + 1) % 256;
    r = '{default: 0};
    r.agent = agent;
    r.txn = txn;
    r.op = OP_STASH_FILL;
    r.line = m.line;
    r.addr = m.line << OFFSET_W;
    r.phase = RQ_SENT;
    r.rhtxn = m.htxn;
    r.stash_htxn = m.htxn;
    r.issue_cycle = now;
    r.first_send = now;
    r.send_cycle = now;
    reqs[req_key(agent, txn)] = r;
    open_reqs[req_key(agent, txn)] = 1;
    c.busy_txn = txn;
    put_line(agent, m.line, c);
    outstanding[agent]++;
    requests_issued++;
    stash_fill[m.htxn] = req_key(agent, txn);
    stash_accepts++;
  end else begin
    stash_declines++;
    if (busy) stash_forced_declines++;
    if (full) capacity_declines++;
    if (ref_stash_decline(m.line, agent) != 0)
      fail($sformatf("agent %0d declined an offer of line %h that the model does not hold open", agent, m.line));
  end
  if (writer >= 0 && reqs.exists(writer)) begin
    reqs[writer].stash_outcome = accept ? STASH_ACCEPTED : STASH_DECLINED;
    sample_stash_offer(reqs[writer].stash_entry, accept ? 0 : busy ? 2 : full ? 3 : 1, reqs[writer].wmask == '1);
  end
  dir_stash_answer(m.line, agent, accept);
  send_stash_answer(agent, m, accept ? LST_M : LST_I, accept ? txn : 0);
endfunction

function automatic void send_stash_answer(int agent, msg_t snoop, int state, int txn);
  msg_t m;
  int saved;
  m = '{default: 0};
  m.op = RSPI_SNP_RESP;
  m.src = agent;
  m.htxn = snoop.htxn;
  m.state = state;
  m.txn = txn;
  saved = send_delay_max[OUT_RSP];
  if (answer_delay > 0) send_delay_max[OUT_RSP] = answer_delay;
  send_to_home(OUT_RSP, m, stash_answer_delay);
  send_delay_max[OUT_RSP] = saved;
  if (snoop.line == answer_held_line) hold_answer(agent, snoop.htxn, 1'b1);
endfunction

// CompData M of an accepted stash: both beats, then the line in M and CompAck
function automatic void stash_fill_data(int key, msg_t m);
  req_t r;
  cline_t c;
  int writer;
  r = reqs[key];
  if ((r.beats >> m.beat) & 1)
    fail($sformatf("stash CompData beat %0d twice to agent %0d txn %0d", m.beat, r.agent, m.txn));
  r.beats |= 1 << m.beat;
  r.rdata[256*m.beat+:256] = m.data;
  r.rstate = m.state;
  r.rstatus = m.status;
  reqs[key] = r;
  if (r.beats != 3) return;

  r.got_data = 1;
  reqs[key] = r;
  writer = stash_writer.exists(r.stash_htxn) ? stash_writer[r.stash_htxn] : -1;
  note(r.line, $sformatf("agent %0d gets stash CompData %h", r.agent, r.rdata));
  if (writer >= 0 && reqs.exists(writer)) begin
    if (ref_check_stash(r.line, r.agent, reqs[writer].agent, reqs[writer].txn, r.rdata) != 0)
      fail($sformatf("stash data to agent %0d line %h from the WriteStash of agent %0d", r.agent, r.line,
                     reqs[writer].agent));
  end else if (ref_check_read(r.line, r.agent, now, r.rdata) != 0) begin
    fail($sformatf("stash data to agent %0d line %h", r.agent, r.line));
  end
  c = get_line(r.agent, r.line);
  c.data = r.rdata;
  c.comp_stamp = 0;
  put_line(r.agent, r.line, c);
  set_state(r.agent, r.line, LST_M);
  send_response(r.agent, RSPI_COMP_ACK, r.stash_htxn);
endfunction

function automatic void agent_response(int agent, msg_t m);
  int key;
  req_t r;
  cline_t c;
  key = req_key(agent, m.txn);

  if (m.op == RSPO_GRANT) begin
    if (m.qos > 1 || retried[2*agent+m.qos].size() == 0) begin
      fail($sformatf("CreditGrant class %0d to agent %0d, which has no retried request of that class", m.qos,
                     agent));
      return;
    end
    key = retried[2*agent+m.qos].pop_front();
    if (resend_held[agent]) held_grants.push_back(key);
    else resend(key);
    return;
  end

  if (!reqs.exists(key) || reqs[key].phase != RQ_SENT) begin
    fail($sformatf("response %0d to agent %0d txn %0d, which has no request waiting", m.op, agent, m.txn));
    return;
  end
  r = reqs[key];
  c = get_line(agent, r.line);
  // RetryAck names the retried class; Comp, DBIDResp and CompDBIDResp carry zero
  if (m.op == RSPO_RETRY && m.qos != r.qos)
    fail($sformatf("RetryAck to agent %0d txn %0d has class %0d, the request %0d", agent, m.txn, m.qos, r.qos));
  else if (m.op != RSPO_RETRY && m.qos != 0)
    fail($sformatf("response %0d to agent %0d txn %0d has class %0d, expected 0", m.op, agent, m.txn, m.qos));

  case (m.op)
    RSPO_RETRY: begin
      if (r.granted && !flush_may_retry(r.send_cycle))
        fail($sformatf("granted request of agent %0d txn %0d got RetryAck outside a flush", agent, m.txn));
      if (r.op == REQ_EVICT) fail($sformatf("Evict of agent %0d txn %0d got RetryAck", agent, m.txn));
      r.phase = RQ_RETRIED;
      r.retries++;
      r.retry_cycle = now;
      retried[2*agent+r.qos].push_back(key);
      r.retry_rank = retried[2*agent+r.qos].size();
      reqs[key] = r;
      sample_retry(r.qos, 0);
    end

    RSPO_COMP: begin
      if (m.status == STS_REQ_ERR) begin
        if (!r.expect_error) fail($sformatf("request %0d of agent %0d txn %0d line %h got STS_REQ_ERR", r.op, agent,
                                            m.txn, r.line));
        // the model follows the port, so later checks do not repeat the error
        if (!r.expect_error && (r.op == REQ_WRITE_PARTIAL || r.op == REQ_WRITE_STASH))
          ref_wp_drop(r.line, agent, m.txn);
        r.rstatus = m.status;
        r.got_comp = 1;
        reqs[key] = r;
        finish_request(key);
        return;
      end
      if (r.expect_error) fail($sformatf("request %0d of agent %0d txn %0d line %h should get STS_REQ_ERR, got Comp",
                                         r.op, agent, m.txn, r.line));
      if (m.status != STS_OK) fail($sformatf("Comp with status %0d to agent %0d txn %0d", m.status, agent, m.txn));
      r.got_comp = 1;
      reqs[key] = r;
      case (r.op)
        REQ_UPGRADE: begin
          if (c.state != LST_S) fail($sformatf("Upgrade of agent %0d line %h answered Comp after its copy was lost",
                                               agent, r.line));
          if (m.state != LST_E) fail($sformatf("Comp of Upgrade to agent %0d grants state %0d", agent, m.state));
          set_state(agent, r.line, LST_E);
          send_response(agent, RSPI_COMP_ACK, m.htxn);
          finish_request(key);
        end
        REQ_EVICT: begin
          c.evict_out = 0;
          c.comp_stamp = m.stamp;
          put_line(agent, r.line, c);
          if (c.state != LST_I) set_state(agent, r.line, LST_I);
          if (c.held && c.held_snoop.op != SNP_STASH) begin
            answer_snoop(agent, c.held_snoop, LST_I, c.held_fwd, 0, 0, '0);
            c = get_line(agent, r.line);
            c.held = 0;
            put_line(agent, r.line, c);
          end
          finish_request(key);
          // a held offer is decided once the Evict is no longer outstanding
          c = get_line(agent, r.line);
          if (c.held && c.held_snoop.op == SNP_STASH) begin
            c.held = 0;
            put_line(agent, r.line, c);
            stash_decide(agent, c.held_snoop);
          end
        end
        REQ_WRITE_BACK: begin
          if (!c.wb_snooped || c.wb_snoop_op == SNP_FWD_ONCE)
            fail($sformatf("WriteBack of agent %0d line %h answered Comp while the entry names it owner", agent,
                           r.line));
          r.wb_reply = 1;
          reqs[key] = r;
          c.wb_out = 0;
          c.comp_stamp = m.stamp;
          put_line(agent, r.line, c);
          if (c.state != LST_I) set_state(agent, r.line, LST_I);
          finish_request(key);
        end
        REQ_WRITE_PARTIAL, REQ_WRITE_STASH: begin
          if (!r.got_dbid)
            fail($sformatf("%s of agent %0d txn %0d got Comp before DBIDResp", request_name(r.op), agent, m.txn));
          foreach (data_wait[i])
            if (data_wait[i] == key)
              fail($sformatf("%s of agent %0d txn %0d got Comp before its data was sent", request_name(r.op), agent,
                             m.txn));
          amo_partial_comp(key, m.stamp);
          finish_request(key);
        end
        default: fail($sformatf("request %0d of agent %0d txn %0d got Comp", r.op, agent, m.txn));
      endcase
    end

    RSPO_DBID: begin
      if (is_atomic(r.op)) amo_dbid(key, m);
      else if ((r.op != REQ_WRITE_PARTIAL && r.op != REQ_WRITE_STASH) || r.got_dbid || r.expect_error)
        fail($sformatf("DBIDResp to agent %0d txn %0d for request %0d", agent, m.txn, r.op));
      else begin
        r.got_dbid = 1;
        r.rhtxn = m.htxn;
        reqs[key] = r;
        data_wait.push_back(key);
        data_due.push_back(now + r.data_delay);
      end
    end

    RSPO_COMP_DBID: begin
      if (r.op != REQ_WRITE_BACK) begin
        fail($sformatf("CompDBIDResp to agent %0d txn %0d for request %0d", agent, m.txn, r.op));
        return;
      end
      if (c.wb_snooped && c.wb_snoop_op != SNP_FWD_ONCE)
        fail($sformatf("WriteBack of agent %0d line %h got CompDBIDResp after snoop %0d took the line", agent, r.line,
                       c.wb_snoop_op));
      send_data(agent, DATI_WRITE, m.htxn, c.wb_data, '1, 0, 0, 0, r.beat_gap);
      r.wb_reply = 2;
      reqs[key] = r;
      c.wb_out = 0;
      c.comp_stamp = m.stamp;
      put_line(agent, r.line, c);
      if (c.state != LST_I) set_state(agent, r.line, LST_I);
      finish_request(key);
    end

    default: fail($sformatf("response opcode %0d to agent %0d", m.op, agent));
  endcase
endfunction

function automatic void resend(int key);
  msg_t m;
  req_t r;
  r = reqs[key];
  r.granted = 1;
  r.phase = RQ_QUEUED;
  reqs[key] = r;
  m = '{default: 0};
  m.op = r.op;
  m.src = r.agent;
  m.txn = r.txn;
  m.addr = r.addr;
  m.line = r.line;
  m.qos = r.qos;
  m.granted = 1;
  m.amo_op = r.amo_op;
  m.amo_size = r.amo_size;
  m.stash_tgt = r.stash_tgt;
  send_to_home(OUT_REQ, m);
  sample_retry(r.qos, 1);
endfunction

function automatic void agent_data(int agent, msg_t m);
  int key;
  req_t r;
  cline_t c;
  int errors_flags;
  bit recalled;
  key = req_key(agent, m.txn);
  if (!reqs.exists(key) || reqs[key].phase != RQ_SENT) begin
    fail($sformatf("CompData to agent %0d txn %0d, which has no request waiting", agent, m.txn));
    return;
  end
  r = reqs[key];
  if (is_atomic(r.op)) begin
    amo_result(key, m);
    return;
  end
  if (r.op == OP_STASH_FILL) begin
    stash_fill_data(key, m);
    return;
  end
  if (r.op != REQ_READ_SHARED && r.op != REQ_READ_UNIQUE && r.op != REQ_UPGRADE && r.op != REQ_READ_ONCE) begin
    fail($sformatf("CompData to agent %0d txn %0d for request %0d", agent, m.txn, r.op));
    return;
  end
  if ((r.beats >> m.beat) & 1) fail($sformatf("CompData beat %0d twice to agent %0d txn %0d", m.beat, agent, m.txn));
  if (r.beats != 0 && (r.rhtxn != m.htxn || r.rstate != m.state || r.rstatus != m.status ||
                       r.rforwarded != m.forwarded))
    fail($sformatf("CompData beats to agent %0d txn %0d disagree", agent, m.txn));
  if (m.be != ALL_BYTES) fail($sformatf("CompData to agent %0d txn %0d has be %h", agent, m.txn, m.be));
  r.beats |= 1 << m.beat;
  r.rdata[256*m.beat+:256] = m.data;
  r.rhtxn = m.htxn;
  r.rstate = m.state;
  r.rstatus = m.status;
  r.rforwarded = m.forwarded;
  reqs[key] = r;
  if (r.beats != 3) return;

  r.got_data = 1;
  reqs[key] = r;
  note(r.line, $sformatf("agent %0d gets CompData %h", agent, r.rdata));
  recalled = amo_before_read(r, m);
  errors_flags = ref_error(r.line) & 3;
  c = get_line(agent, r.line);

  if (m.status == STS_DATA_ERR) begin
    if (m.forwarded) fail($sformatf("forwarded CompData to agent %0d carries STS_DATA_ERR", agent));
    if (!errors_flags) fail($sformatf("CompData to agent %0d line %h has STS_DATA_ERR, memory gave none", agent,
                                      r.line));
    if (c.state != LST_I) set_state(agent, r.line, LST_I);
  end else if (m.status != STS_OK) begin
    fail($sformatf("CompData to agent %0d txn %0d has status %0d", agent, m.txn, m.status));
  end else begin
    if (errors_flags && !m.forwarded)
      fail($sformatf("CompData to agent %0d line %h is OK, memory gave an error", agent, r.line));
    case (r.op)
      REQ_READ_SHARED:
      if (m.state != LST_S && m.state != LST_E)
        fail($sformatf("ReadShared of agent %0d line %h granted state %0d", agent, r.line, m.state));
      REQ_READ_ONCE:
      if (m.state != LST_I) fail($sformatf("ReadOnce of agent %0d line %h granted state %0d", agent, r.line, m.state));
      default:
      if (m.state != LST_E && !(m.state == LST_M && (m.forwarded || recalled)))
        fail($sformatf("request %0d of agent %0d line %h granted state %0d", r.op, agent, r.line, m.state));
    endcase
    if (r.op == REQ_READ_ONCE) begin
      if (ref_check_once(r.line, agent, r.once_start, r.rdata) != 0)
        fail($sformatf("ReadOnce data of agent %0d line %h", agent, r.line));
    end else begin
      if (ref_check_read(r.line, agent, r.issue_cycle, r.rdata) != 0) fail($sformatf("read data of agent %0d line %h", agent,
                                                                      r.line));
      c.data = r.rdata;
      c.comp_stamp = 0;
      put_line(agent, r.line, c);
      set_state(agent, r.line, m.state);
      // SnpFwdShared lists the old owner and the requester, also when the owner evicts or declines
      if (r.op == REQ_READ_SHARED && m.state == LST_S && (m.forwarded || snoops_of(r.line) > r.snoop_base))
        ref_dir_listed(r.line, 2);
    end
  end
  if (r.op != REQ_READ_ONCE) send_response(agent, RSPI_COMP_ACK, m.htxn);
  finish_request(key);
endfunction

// LOCAL OPERATIONS
function automatic void do_load(int agent, longint line);
  cline_t c;
  c = get_line(agent, line);
  loads_checked++;
  if (ref_check_copy(line, agent, c.data) != 0) fail($sformatf("copy of line %h at agent %0d", line, agent));
endfunction

function automatic void do_store(int agent, longint line);
  cline_t c;
  bit [63:0] mask;
  bit [511:0] value;
  c = get_line(agent, line);
  mask = random_mask();
  value = random_line();
  for (int b = 0; b < 64; b++)
    if (mask[b]) c.data[8*b+:8] = value[8*b+:8];
  put_line(agent, line, c);
  if (c.state == LST_E) set_state(agent, line, LST_M);
  if (ref_store(line, agent, mask, value) != 0) fail($sformatf("store by agent %0d to line %h", agent, line));
  note(line, $sformatf("agent %0d stores, copy now %h", agent, c.data));
endfunction

// RANDOM TRAFFIC
function automatic void agents_step();
  int tries;
  amo_cycle();

  for (int i = data_wait.size() - 1; i >= 0; i--)
    if (data_due[i] <= now) begin
      send_write_data(data_wait[i]);
      data_wait.delete(i);
      data_due.delete(i);
    end

  if (!traffic_on || pool.size() == 0) return;
  tries = traffic_rate / 1000;
  if ($urandom_range(999, 0) < traffic_rate % 1000) tries++;
  for (int i = 0; i < tries; i++) random_operation();
endfunction

function automatic void send_write_data(int key);
  req_t r;
  r = reqs[key];
  if (is_atomic(r.op)) send_operand(key);
  else send_data(r.agent, DATI_WRITE, r.rhtxn, r.wdata, r.wmask, 0, 0, 0, r.beat_gap);
endfunction

function automatic void random_operation();
  int agent;
  longint line;
  cline_t c;
  int total;
  int pick;
  int io_agents;
  io_agents = io_traffic ? NUM_IO : 0;
  pick = $urandom_range(last_agent - first_agent + io_agents, 0);
  agent = pick <= last_agent - first_agent ? first_agent + pick : NUM_CA + pick - (last_agent - first_agent) - 1;
  line = pool[$urandom_range(pool.size() - 1, 0)];
  c = get_line(agent, line);
  if (c.busy_txn >= 0 || c.evict_out || c.wb_out) return;

  if (agent >= NUM_CA) begin
    if (outstanding[agent] >= max_outstanding) return;
    if (weight_atomic > 0 && $urandom_range(99, 0) < weight_atomic) begin
      random_atomic(agent, line);
      return;
    end
    if ($urandom_range(999, 0) < weight_stash)
      void'(issue_stash(agent, line, first_agent + $urandom_range(last_agent - first_agent, 0),
                        $urandom_range(999, 0) < full_mask_rate ? '1 : random_mask(), random_line()));
    else if ($urandom_range(999, 0) < io_write_rate)
      void'(issue(agent, REQ_WRITE_PARTIAL, line, -1, $urandom_range(999, 0) < full_mask_rate ? '1 : random_mask(),
                  random_line()));
    else void'(issue(agent, REQ_READ_ONCE, line));
    return;
  end
  if (c.state != LST_I && weight_atomic > 0 && outstanding[agent] < max_outstanding &&
      $urandom_range(999, 0) < 20 * weight_atomic) begin
    release_for_atomic(agent, line, c.state);
    return;
  end

  case (c.state)
    LST_I: begin
      if (outstanding[agent] >= max_outstanding) return;
      total = weight_read_shared + weight_read_unique + weight_atomic;
      pick = $urandom_range(total - 1, 0);
      if (pick < weight_read_shared + weight_read_unique && !make_room(agent)) return;
      if (pick < weight_read_shared) void'(issue(agent, REQ_READ_SHARED, line));
      else if (pick < weight_read_shared + weight_read_unique) void'(issue(agent, REQ_READ_UNIQUE, line));
      else random_atomic(agent, line);
    end
    LST_S: begin
      total = weight_load + weight_upgrade + weight_evict;
      pick = $urandom_range(total - 1, 0);
      if (pick < weight_load) do_load(agent, line);
      else if (outstanding[agent] >= max_outstanding) return;
      else if (pick < weight_load + weight_upgrade) void'(issue(agent, REQ_UPGRADE, line));
      else void'(issue(agent, REQ_EVICT, line));
    end
    default: begin
      total = weight_load + weight_store + (c.state == LST_M ? weight_write_back : weight_evict);
      pick = $urandom_range(total - 1, 0);
      if (pick < weight_load) do_load(agent, line);
      else if (pick < weight_load + weight_store) do_store(agent, line);
      else if (outstanding[agent] >= max_outstanding) return;
      else void'(issue(agent, c.state == LST_M ? REQ_WRITE_BACK : REQ_EVICT, line));
    end
  endcase
endfunction

// CACHE CAPACITY
// A line takes room in its agent from the request or accepted stash that fills it
// until its Evict or WriteBack is sent. The copy then waits outside the cache for the
// reply. Only lines of the pool are counted, so directed tests that set a capacity
// must use pool lines.
function automatic bit takes_room(int agent, cline_t c);
  int op;
  if (c.evict_out || c.wb_out) return 0;
  if (c.state != LST_I) return 1;
  if (c.busy_txn < 0 || !reqs.exists(req_key(agent, c.busy_txn))) return 0;
  op = reqs[req_key(agent, c.busy_txn)].op;
  return op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_UPGRADE || op == OP_STASH_FILL;
endfunction

function automatic int lines_held(int agent);
  int count;
  count = 0;
  foreach (pool[i])
    if (takes_room(agent, get_line(agent, pool[i]))) count++;
  if (agent_cache_lines > 0 && count > agent_cache_lines)
    fail($sformatf("testbench let agent %0d hold %0d lines, over its capacity of %0d", agent, count,
                   agent_cache_lines));
  return count;
endfunction

function automatic bit has_room(int agent);
  return agent_cache_lines <= 0 || lines_held(agent) < agent_cache_lines;
endfunction

// A full agent sends the Evict or WriteBack of one idle line that it holds, and the
// new request may follow at once. Returns whether the agent has room and a free
// request slot for it.
function automatic bit make_room(int agent);
  longint victims[$];
  longint victim;
  cline_t c;
  if (has_room(agent)) return 1;

  foreach (pool[i]) begin
    c = get_line(agent, pool[i]);
    if (c.state != LST_I && c.busy_txn < 0 && !c.evict_out && !c.wb_out && !c.held) victims.push_back(pool[i]);
  end
  if (victims.size() == 0) begin
    capacity_no_victim++;
    return 0;
  end

  victim = victims[$urandom_range(victims.size() - 1, 0)];
  c = get_line(agent, victim);
  void'(issue(agent, c.state == LST_M ? REQ_WRITE_BACK : REQ_EVICT, victim));
  capacity_evictions++;
  if (c.state == LST_M) capacity_write_backs++;
  note(victim, $sformatf("agent %0d evicts the line to make room", agent));
  return outstanding[agent] < max_outstanding;
endfunction

function automatic void capacity_report();
  if (agent_cache_lines <= 0) return;
  $display("capacity %0d lines per agent: evictions %0d (WriteBack %0d, Evict %0d), stash declines %0d",
           agent_cache_lines, capacity_evictions, capacity_write_backs, capacity_evictions - capacity_write_backs,
           capacity_declines);
  $display("reads given up with every held line busy %0d", capacity_no_victim);
endfunction

// END OF TEST CHECKS
function automatic int copies_check();
  int bad;
  bad = 0;
  stash_end_check();
  dir_end_check();
  capacity_report();
  foreach (lines[key]) begin
    if (lines[key].state != LST_I && !lines[key].wb_out) begin
      if (ref_check_copy(longint'(key[47:0]), int'(key[63:48]), lines[key].data) != 0) bad++;
    end
  end
  return bad;
endfunction

// Every WriteStash has ended: an offer was answered, an accept put no write on memory
// and a decline wrote the full line, and a WriteStash without an offer had stashing
// disabled, a failed merge read or a home-owned line.
function automatic void stash_end_check();
  req_t r;
  string message;
  $display("stash offers %0d, accepted %0d, declined %0d, %0d of them with a request of the line outstanding",
           stash_offers, stash_accepts, stash_declines, stash_forced_declines);
  foreach (reqs[key]) begin
    r = reqs[key];
    if (r.op != REQ_WRITE_STASH || r.phase != RQ_DONE || r.expect_error || r.rstatus == STS_REQ_ERR) continue;
    message = $sformatf("WriteStash of agent %0d txn %0d line %h to agent %0d", r.agent, r.txn, r.line, r.stash_tgt);
    if (r.stash_seen) begin
      case (r.stash_outcome)
        STASH_ACCEPTED: begin
          if (!r.stash_acked) fail($sformatf("%s: accepted, but the target sent no CompAck", message));
          if (r.stash_writes != 0) fail($sformatf("%s: accepted, and the line was written to memory", message));
        end
        STASH_DECLINED: begin
          if (r.stash_writes != 1)
            fail($sformatf("%s: declined, and %0d memory writes of the line followed", message, r.stash_writes));
          else if (r.stash_wstrb != '1)
            fail($sformatf("%s: declined, and the memory write has WSTRB %h", message, r.stash_wstrb));
        end
        default: fail($sformatf("%s: offered, and the target never answered", message));
      endcase
    end else if (r.stash_disabled) begin
      sample_stash_fallback(STASH_FALLBACK_DISABLED, r.wmask == '1);
    end else if (r.stash_read_error) begin
      if (r.stash_writes != 1) fail($sformatf("%s: merge read failed, and %0d memory writes of the line followed",
                                              message, r.stash_writes));
      else if (r.stash_wstrb != r.wmask)
        fail($sformatf("%s: merge read failed, and the memory write has WSTRB %h, the writer's bytes %h", message,
                       r.stash_wstrb, r.wmask));
      sample_stash_fallback(STASH_FALLBACK_READ_ERROR, r.wmask == '1);
    end else if (r.stash_home) begin
      sample_stash_fallback(STASH_FALLBACK_HOME, r.wmask == '1);
    end else begin
      fail($sformatf("%s: no SnpStash, with stashing enabled and no memory error", message));
    end
  end
endfunction

function automatic int open_requests();
  int count;
  count = 0;
  foreach (open_reqs[key])
    if (reqs[key].phase != RQ_DONE) count++;
  return count;
endfunction
