// ATOMIC REQUEST STATE
typedef struct {
  int key;
  longint line;
  longint stamp;  // cycle the accepted request flit was on the port
  int applied;  // performed on the model ahead of its own result
  bit [127:0] expected;
} amo_slot_t;

bit [127:0] amo_operand[int];
bit [127:0] amo_compare[int];
amo_slot_t amo_queue[$];  // accepted atomics in line order, result not yet checked
amo_slot_t partial_queue[$];  // accepted WritePartials still pending, in line order
longint release_line[int];  // Evicts and WriteBacks that an atomic waits for, by request key
longint counted_line = -1;  // line whose memory writes are counted
int counted_writes;
longint amo_results;  // atomic results checked

function automatic void amo_reset();
  amo_queue.delete();
  partial_queue.delete();
  release_line.delete();
endfunction

function automatic void amo_cycle();
  if (m_axi_awvalid && m_axi_awready && longint'(m_axi_awaddr[ADDR_W-1:OFFSET_W]) == counted_line) counted_writes++;
endfunction

function automatic bit is_atomic(int op);
  return op == REQ_ATOMIC_ALU || op == REQ_ATOMIC_CAS;
endfunction

function automatic int amo_bytes(int size);
  return size == AMO_SIZE_32 ? 4 : size == AMO_SIZE_64 ? 8 : size == AMO_SIZE_128 ? 16 : 0;
endfunction

function automatic bit amo_malformed(int cas, longint addr, int amo_op, int amo_size);
  int n;
  n = amo_bytes(amo_size);
  if (n == 0 || (!cas && (amo_op > AMO_MAXU || n == 16))) return 1;
  return addr % n != 0;
endfunction

function automatic bit [127:0] lane_of(bit [511:0] line_value, int offset, int n);
  bit [127:0] v;
  v = '0;
  for (int b = 0; b < n; b++) v[8*b+:8] = line_value[8*(offset+b)+:8];
  return v;
endfunction

// COVER POINTS
covergroup cg_atomic with function sample (int op, int size, int io, int status);
  cp_op: coverpoint op {
    bins swap = {AMO_SWAP};
    bins add = {AMO_ADD};
    bins logic_ops = {AMO_AND, AMO_OR, AMO_XOR};
    bins signed_ops = {AMO_MIN, AMO_MAX};
    bins unsigned_ops = {AMO_MINU, AMO_MAXU};
    bins cas = {16};
  }
  cp_size: coverpoint size {bins s32 = {AMO_SIZE_32}; bins s64 = {AMO_SIZE_64}; bins s128 = {AMO_SIZE_128};}
  cp_io: coverpoint io {bins caching = {0}; bins io = {1};}
  cp_status: coverpoint status {bins ok = {STS_OK}; bins data_err = {STS_DATA_ERR};}
  x_op_size: cross cp_op, cp_size;
  x_op_io: cross cp_op, cp_io;
endgroup

cg_atomic cover_atomic = new;

// ISSUE
// A caching agent gives up its own copy before it sends an atomic, and the testbench
// treats a breach of that rule as its own fault.
function automatic int issue_atomic(int agent, int cas, longint addr, int amo_op, int amo_size, int qos = -1,
                                    bit [127:0] operand = '0, bit [127:0] compare = '0);
  int key;
  int refused;
  cline_t c;
  refused = amo_malformed(cas, addr, amo_op, amo_size) || !in_slice(addr);
  c = get_line(agent, addr >> OFFSET_W);
  if (agent < NUM_CA && c.state != LST_I)
    fail($sformatf("testbench sent an atomic from agent %0d, which holds line %h in state %0d", agent,
                   addr >> OFFSET_W, c.state));
  key = issue(agent, cas ? REQ_ATOMIC_CAS : REQ_ATOMIC_ALU, addr >> OFFSET_W, qos, '1, '0, refused);
  reqs[key].addr = addr;
  reqs[key].amo_op = amo_op;
  reqs[key].amo_size = amo_size;
  amo_operand[key] = operand;
  amo_compare[key] = compare;
  note(addr >> OFFSET_W, $sformatf("agent %0d atomic txn %0d at %h op %0d size %0d operand %h compare %h", agent,
                                   reqs[key].txn, addr, amo_op, amo_size, operand, compare));
  // issue() queued the flit with a random offset and no atomic fields
  for (int i = 0; i < out_queue[agent*3+OUT_REQ].size(); i++)
    if (out_queue[agent*3+OUT_REQ][i].txn == reqs[key].txn) begin
      out_queue[agent*3+OUT_REQ][i].addr = addr;
      out_queue[agent*3+OUT_REQ][i].amo_op = amo_op;
      out_queue[agent*3+OUT_REQ][i].amo_size = amo_size;
    end
  return key;
endfunction

function automatic bit [127:0] random_operand();
  bit [127:0] v;
  v = {$urandom(), $urandom(), $urandom(), $urandom()};
  case ($urandom_range(5, 0))
    0: v = '0;
    1: v = '1;
    2: v = 128'd1;
    3: v = {4{32'h8000_0000}};
    default: ;
  endcase
  return v;
endfunction

function automatic void random_atomic(int agent, longint line);
  int size;
  int cas;
  int n;
  int op;
  longint addr;
  bit [127:0] compare;
  bit [511:0] now_value;
  if (ref_error(line) & 3) return;
  cas = $urandom_range(1, 0);
  size = cas ? $urandom_range(2, 0) : $urandom_range(1, 0);
  n = amo_bytes(size);
  op = cas ? 0 : $urandom_range(AMO_MAXU, 0);
  addr = (line << OFFSET_W) | longint'(n * $urandom_range(64 / n - 1, 0));
  if ($urandom_range(999, 0) < amo_refused_rate) begin
    case ($urandom_range(2, 0))
      0: if (!cas) op = $urandom_range(15, AMO_MAXU + 1);
      1: size = cas ? 3 : $urandom_range(3, 2);
      default: addr = addr | longint'($urandom_range(n - 1, 1));
    endcase
    if (!amo_malformed(cas, addr, op, size)) addr = addr | 64'd1;
  end

  // half of the CAS compare values equal the newest value known here
  ref_latest(line, now_value);
  compare = $urandom_range(1, 0) ? lane_of(now_value, int'(addr % 64), n) : random_operand();
  void'(issue_atomic(agent, cas, addr, op, size, -1, random_operand(), compare));
endfunction

// A caching agent that holds the line first completes its own Evict or WriteBack, and the
// atomic follows from I.
function automatic void release_for_atomic(int agent, longint line, int state);
  int key;
  key = issue(agent, state == LST_M ? REQ_WRITE_BACK : REQ_EVICT, line);
  release_line[key] = line;
endfunction

function automatic void atomic_after_release(int key);
  req_t r;
  if (!release_line.exists(key)) return;
  r = reqs[key];
  if (release_line[key] == r.line && traffic_on && get_line(r.agent, r.line).state == LST_I)
    random_atomic(r.agent, r.line);
  release_line.delete(key);
endfunction

// OPERAND BEAT
function automatic void send_operand(int key);
  req_t r;
  msg_t m;
  int n;
  int offset;
  r = reqs[key];
  n = amo_bytes(r.amo_size);
  offset = int'(r.addr % 32);
  m = '{default: 0};
  m.op = DATI_WRITE;
  m.src = r.agent;
  m.htxn = r.rhtxn;
  m.beat = int'((r.addr >> 5) & 1);
  m.be = '0;
  // bytes outside the operand carry noise, because the home takes the operand by position
  for (int w = 0; w < 8; w++) m.data[32*w+:32] = $urandom();
  for (int b = 0; b < n; b++) begin
    m.data[8*(offset+b)+:8] = amo_operand[key][8*b+:8];
    m.be[offset+b] = 1'b1;
    if (r.op == REQ_ATOMIC_CAS) begin
      m.data[8*((offset^n)+b)+:8] = amo_compare[key][8*b+:8];
      m.be[(offset^n)+b] = 1'b1;
    end
  end
  send_to_home(OUT_DAT, m);
endfunction

// ORDER AT THE HOME
// An atomic is in its line's order from the DBIDResp that accepts it. Every atomic ahead of
// another one on the line has its DBIDResp on the port before the other's result.
// DBIDResps to different agents may leave in any order, so atomics and WritePartials are
// both queued by the cycle their request flit was on the port, which is the line's order.
function automatic void amo_port_response(msg_t m);
  int key;
  amo_slot_t slot;
  int at;
  if (m.op != RSPO_DBID) return;
  key = req_key(m.tgt, m.txn);
  if (!reqs.exists(key) || reqs[key].phase != RQ_SENT) return;
  slot = '{default: 0};
  slot.key = key;
  slot.line = reqs[key].line;
  slot.stamp = reqs[key].send_cycle;
  if ((reqs[key].op == REQ_WRITE_PARTIAL || reqs[key].op == REQ_WRITE_STASH) && ref_pending_writes(slot.line) > 0) begin
    at = partial_queue.size();
    while (at > 0 && partial_queue[at-1].stamp > slot.stamp) at--;
    partial_queue.insert(at, slot);
  end
  if (!is_atomic(reqs[key].op)) return;
  foreach (amo_queue[i])
    if (amo_queue[i].key == key) return;
  at = amo_queue.size();
  while (at > 0 && amo_queue[at-1].stamp > slot.stamp) at--;
  amo_queue.insert(at, slot);
  note(slot.line, $sformatf("DBIDResp to agent %0d txn %0d, accepted in cycle %0d", m.tgt, m.txn,
                            slot.stamp - reset_end));
endfunction

// WritePartials accepted on the line before the given cycle are serialized ahead, so the
// model commits them in that order. Their own Comp may still be on its way.
function automatic void commit_partials_before(longint line, longint stamp_limit);
  for (int i = 0; i < partial_queue.size(); i++) begin
    if (partial_queue[i].line != line || partial_queue[i].stamp >= stamp_limit) continue;
    void'(ref_wp_commit(line, partial_queue[i].key / 256, partial_queue[i].key % 256));
    partial_queue.delete(i);
    i--;
  end
endfunction

// performs every atomic accepted on the line before the given cycle whose result is still to come
function automatic void amo_settle(longint line, longint stamp_limit);
  bit [127:0] old;
  req_t r;
  foreach (amo_queue[i]) begin
    if (amo_queue[i].line != line || amo_queue[i].stamp >= stamp_limit || amo_queue[i].applied) continue;
    commit_partials_before(line, amo_queue[i].stamp);
    r = reqs[amo_queue[i].key];
    void'(ref_atomic(line, int'(r.addr % 64), r.amo_op, r.amo_size, r.op == REQ_ATOMIC_CAS,
                     amo_operand[amo_queue[i].key], amo_compare[amo_queue[i].key], old));
    amo_queue[i].applied = 1;
    amo_queue[i].expected = old;
  end
endfunction

// The Comp of a WritePartial comes after every atomic ahead of it on the line. Comps of
// writes to one line leave the port in serialization order but can reach different agents
// in another order, so the write is dated by its cycle on the port.
function automatic void amo_partial_comp(int key, longint stamp);
  req_t r;
  r = reqs[key];
  amo_settle(r.line, r.send_cycle);
  if (ref_wp_comp(r.line, r.agent, r.txn, stamp))
    foreach (partial_queue[i])
      if (partial_queue[i].key == key && partial_queue[i].line == r.line) begin
        partial_queue.delete(i);
        break;
      end
endfunction

// RESPONSES
function automatic void amo_dbid(int key, msg_t m);
  req_t r;
  r = reqs[key];
  if (r.got_dbid || r.expect_error) begin
    fail($sformatf("DBIDResp to agent %0d txn %0d for an atomic that %s", r.agent, r.txn,
                   r.got_dbid ? "already had one" : "is malformed"));
    return;
  end
  if (m.status != STS_OK) fail($sformatf("DBIDResp to agent %0d txn %0d has status %0d", r.agent, r.txn, m.status));
  r.got_dbid = 1;
  r.rhtxn = m.htxn;
  reqs[key] = r;
  data_wait.push_back(key);
  data_due.push_back(now + r.data_delay);
endfunction

function automatic void amo_result(int key, msg_t m);
  req_t r;
  int n;
  int offset;
  int index;
  bit [31:0] lane_be;
  bit [127:0] seen;
  bit [127:0] old;
  r = reqs[key];
  n = amo_bytes(r.amo_size);
  offset = int'(r.addr % 32);
  lane_be = '0;
  for (int b = 0; b < n; b++) lane_be[offset+b] = 1'b1;

  // result beat layout
  // a failed fill may end the atomic before its DBIDResp
  if (!r.got_dbid && m.status != STS_DATA_ERR)
    fail($sformatf("atomic of agent %0d txn %0d got CompData before DBIDResp", r.agent, r.txn));
  if (r.expect_error) fail($sformatf("malformed atomic of agent %0d txn %0d got CompData", r.agent, r.txn));
  foreach (data_wait[i])
    if (data_wait[i] == key) fail($sformatf("atomic of agent %0d txn %0d got CompData before its operand was sent",
                                            r.agent, r.txn));
  if (m.forwarded) fail($sformatf("atomic of agent %0d txn %0d got CompData from an agent", r.agent, r.txn));
  if (m.beat != int'((r.addr >> 5) & 1))
    fail($sformatf("atomic result of agent %0d txn %0d on beat %0d, address %h", r.agent, r.txn, m.beat, r.addr));
  if (m.htxn != r.rhtxn)
    fail($sformatf("atomic result of agent %0d txn %0d has htxn %0d, DBIDResp gave %0d", r.agent, r.txn, m.htxn,
                   r.rhtxn));
  if (m.state != LST_I) fail($sformatf("atomic result of agent %0d txn %0d grants state %0d", r.agent, r.txn, m.state));
  if (m.status == STS_OK) begin
    if (m.be != lane_be)
      fail($sformatf("atomic result of agent %0d txn %0d has be %h, expected %h", r.agent, r.txn, m.be, lane_be));
    for (int b = 0; b < 32; b++)
      if (!lane_be[b] && m.data[8*b+:8] != 8'd0)
        fail($sformatf("atomic result of agent %0d txn %0d has byte %0d set outside the old value", r.agent, r.txn, b));
  end
  seen = '0;
  for (int b = 0; b < n; b++) seen[8*b+:8] = m.data[8*(offset+b)+:8];
  note(r.line, $sformatf("agent %0d atomic txn %0d result %h status %0d", r.agent, r.txn, seen, m.status));

  index = -1;
  foreach (amo_queue[i]) if (amo_queue[i].key == key) index = i;
  if (index < 0 && r.got_dbid)
    fail($sformatf("atomic of agent %0d txn %0d has a result but no DBIDResp was seen at the port", r.agent, r.txn));

  // old value against the serialized order
  if (m.status == STS_DATA_ERR) begin
    if (!(ref_error(r.line) & 3))
      fail($sformatf("atomic of agent %0d line %h got STS_DATA_ERR, memory gave none", r.agent, r.line));
    if (index >= 0 && amo_queue[index].applied)
      fail($sformatf("atomic of agent %0d line %h failed after a later request showed it performed", r.agent,
                     r.line));
  end else if (m.status != STS_OK) begin
    fail($sformatf("atomic result of agent %0d txn %0d has status %0d", r.agent, r.txn, m.status));
  end else begin
    amo_settle(r.line, r.send_cycle);
    commit_partials_before(r.line, r.send_cycle);
    if (index >= 0 && amo_queue[index].applied) begin
      old = amo_queue[index].expected;
      if (lane_of(old, 0, n) != seen && !ref_lost(r.line))
        fail($sformatf("atomic %0d size %0d of agent %0d at %h returned %h, the model's order gives %h", r.amo_op, n * 8,
                       r.agent, r.addr, seen, lane_of(old, 0, n)));
    end else if (ref_atomic_check(r.line, int'(r.addr % 64), r.amo_op, r.amo_size, r.op == REQ_ATOMIC_CAS,
                                  amo_operand[key], amo_compare[key], seen, r.issue_cycle) != 0) begin
      fail($sformatf("atomic %0d size %0d of agent %0d at %h returned %h", r.amo_op, n * 8, r.agent, r.addr, seen));
    end
  end
  if (index >= 0) amo_queue.delete(index);
  amo_results++;
  cover_atomic.sample(r.op == REQ_ATOMIC_CAS ? 16 : r.amo_op, r.amo_size, r.agent >= NUM_CA, m.status);

  r.beats = 1 << m.beat;
  r.got_data = 1;
  r.rdata = '0;
  r.rdata[127:0] = seen;
  r.rstate = m.state;
  r.rstatus = m.status;
  reqs[key] = r;
  finish_request(key);
endfunction

// A line data reply first performs the atomics ahead of it. The home grants M when it
// recalls a home-owned line for ReadUnique or Upgrade, so M from the home is allowed then.
function automatic bit amo_before_read(req_t r, msg_t m);
  bit home;
  amo_settle(r.line, r.send_cycle);
  home = ref_home_owned(r.line) != 0;
  if (m.forwarded || (m.status == STS_OK && r.op != REQ_READ_ONCE)) ref_set_home_owned(r.line, 0);
  return home && !m.forwarded;
endfunction
