// ERROR REPLY WATCH
// CompData flits by request key and the memory reads and writes by line, each stamped
// with the cycle in which the flit or handshake is on the port.
bit slot_watch;
msg_t slot_reply[int];  // first CompData flit
int slot_flits[int];
longint slot_reads[longint][$];  // AR handshakes
int slot_writes[longint];  // AW handshakes
longint slot_switch_line = -1;  // the AR of this line sets the latency of the reads after it
int slot_switch_latency;
bit slot_switch_due;

always @(negedge clk)
  if (!rst && slot_watch) slot_port_sample();

function automatic void slot_port_sample();
  msg_t m;
  longint line;
  int key;
  // The handshake seen here is taken at the next rising edge, so the latency changes
  // one sample later.
  if (slot_switch_due) begin
    memory.read_latency = slot_switch_latency;
    slot_switch_due = 1'b0;
  end
  if (m_dat_valid === 1'b1) begin
    m = unpack_dato(m_dat_flit);
    m.stamp = now;
    key = req_key(m.tgt, m.txn);
    if (!slot_flits.exists(key)) begin
      slot_flits[key] = 0;
      slot_reply[key] = m;
    end
    slot_flits[key]++;
  end
  if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
    line = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
    slot_reads[line].push_back(now);
    if (line == slot_switch_line) begin
      slot_switch_due = 1'b1;
      slot_switch_line = -1;
    end
  end
  if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
    line = longint'(m_axi_awaddr[ADDR_W-1:OFFSET_W]);
    slot_writes[line] = slot_writes.exists(line) ? slot_writes[line] + 1 : 1;
  end
endfunction

function automatic void slot_watch_start();
  slot_reply.delete();
  slot_flits.delete();
  slot_reads.delete();
  slot_writes.delete();
  slot_switch_line = -1;
  slot_switch_due = 1'b0;
  slot_watch = 1'b1;
endfunction

// ATOMICS OF A ROUND
typedef struct {
  int key;
  longint line;
  bit [127:0] expected;  // old value, for an atomic that succeeds
  bit alone;  // no other atomic of the line is open, so expected holds
  bit [511:0] memory_before;  // memory of the line, for one that fails
} slot_atomic_t;

function automatic slot_atomic_t slot_send(int agent, longint line, bit fails);
  slot_atomic_t a;
  int cas, size, op;
  longint addr;
  bit [127:0] compare;
  cas = $urandom_range(1, 0);
  size = cas ? $urandom_range(AMO_SIZE_128, AMO_SIZE_32) : $urandom_range(AMO_SIZE_64, AMO_SIZE_32);
  op = cas ? 0 : $urandom_range(AMO_MAXU, AMO_SWAP);
  addr = amo_addr(line, size);
  a.line = line;
  a.alone = 1'b1;
  a.expected = amo_now(addr, size);
  a.memory_before = memory.read_line(line);
  compare = $urandom_range(1, 0) ? a.expected : random_operand();
  if (fails) ref_set_error(line, $urandom_range(1, 0) ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
  a.key = issue_atomic(agent, cas, addr, op, size, -1, random_operand(), compare);
  return a;
endfunction

// Trackers free a few cycles after their last flit, and requests sent one at a time
// after this take the lowest tracker.
localparam int SLOT_SETTLE = 10;

task automatic slot_settle();
  wait_quiet();
  wait_cycles(SLOT_SETTLE);
endtask

// Waits for the atomics, and ends the test if one of them is left open, because the
// engine has then stopped and every later round would only time out.
task automatic slot_wait(string label, slot_atomic_t atomics[$]);
  foreach (atomics[i]) wait_done(atomics[i].key, 5000);
  foreach (atomics[i])
    if (reqs[atomics[i].key].phase != RQ_DONE) begin
      fail($sformatf("%s: the engine stopped with an atomic open", label));
      end_test();
    end
endtask

function automatic bit [31:0] slot_lane_be(int key);
  bit [31:0] be;
  be = '0;
  for (int b = 0; b < amo_bytes(reqs[key].amo_size); b++) be[reqs[key].addr % 32 + b] = 1'b1;
  return be;
endfunction

function automatic bit slot_one_reply(string label, int key);
  if (!reqs[key].got_dbid) fail($sformatf("%s: no DBIDResp", label));
  if (!slot_flits.exists(key)) begin
    fail($sformatf("%s: no CompData on the port", label));
    return 0;
  end
  if (slot_flits[key] != 1) fail($sformatf("%s: %0d CompData beats, expected one", label, slot_flits[key]));
  return 1;
endfunction

function automatic void slot_check_result(string label, slot_atomic_t a);
  req_t r;
  int n;
  r = reqs[a.key];
  n = amo_bytes(r.amo_size);
  if (!slot_one_reply(label, a.key)) return;
  if (slot_reply[a.key].status != STS_OK || r.rstatus != STS_OK)
    fail($sformatf("%s: status %0d, expected STS_OK", label, slot_reply[a.key].status));
  else if (a.alone && lane_of(r.rdata, 0, n) != lane_of({384'd0, a.expected}, 0, n))
    fail($sformatf("%s: returned %h, the old value is %h", label, lane_of(r.rdata, 0, n),
                   lane_of({384'd0, a.expected}, 0, n)));
endfunction

// The error reply is one beat on beat addr[5], in state I, with be on the operand
// bytes and zero data, and the line is read once and never written.
function automatic void slot_check_error(string label, slot_atomic_t a);
  req_t r;
  msg_t m;
  r = reqs[a.key];
  if (slot_one_reply(label, a.key)) begin
    m = slot_reply[a.key];
    if (m.status != STS_DATA_ERR) fail($sformatf("%s: status %0d, expected STS_DATA_ERR", label, m.status));
    if (m.state != LST_I) fail($sformatf("%s: error reply grants state %0d", label, m.state));
    if (m.beat != int'((r.addr >> 5) & 1)) fail($sformatf("%s: error reply on beat %0d, address %h", label, m.beat,
                                                           r.addr));
    if (m.htxn != r.rhtxn) fail($sformatf("%s: error reply has htxn %0d, DBIDResp gave %0d", label, m.htxn,
                                          r.rhtxn));
    if (m.be != slot_lane_be(a.key)) fail($sformatf("%s: error reply has be %h, expected %h", label, m.be,
                                                    slot_lane_be(a.key)));
    if (m.data != '0) fail($sformatf("%s: error reply carries data %h", label, m.data));
  end
  if (!slot_reads.exists(a.line) || slot_reads[a.line].size() != 1)
    fail($sformatf("%s: the line was read %0d times, expected once", label,
                   slot_reads.exists(a.line) ? slot_reads[a.line].size() : 0));
  if (slot_writes.exists(a.line)) fail($sformatf("%s: %0d memory writes of the line", label, slot_writes[a.line]));
  if (memory.read_line(a.line) != a.memory_before) fail($sformatf("%s: memory of the line changed", label));
  if (ref_check_memory(a.line, memory.read_line(a.line)) != 0)
    fail($sformatf("%s: memory of the line differs from the model", label));
endfunction

// the failed line is back to normal for later requests
function automatic void slot_clear_error(longint line);
  ref_set_error(line, 0);
  ref_set_home_owned(line, 0);
endfunction

// A ReadShared takes a home-owned line back and writes it to memory.
task automatic slot_recall(string label, longint line);
  int key;
  key = issue(amo_free_agent(line, 0), REQ_READ_SHARED, line);
  wait_done(key, 5000);
  if (!reqs[key].got_data || reqs[key].rforwarded || reqs[key].rstate != LST_E || reqs[key].rstatus != STS_OK)
    fail($sformatf("%s: recall got state %0d, status %0d, forwarded %0d, expected E from the home", label,
                   reqs[key].rstate, reqs[key].rstatus, reqs[key].rforwarded));
endtask

// A ReadUnique of caching agent 1 takes a home-owned line back in M.
task automatic slot_recall_unique(string label, longint line);
  int key;
  key = issue(1, REQ_READ_UNIQUE, line);
  wait_done(key, 5000);
  if (!reqs[key].got_data || reqs[key].rforwarded || reqs[key].rstate != LST_M || reqs[key].rstatus != STS_OK)
    fail($sformatf("%s: got state %0d, status %0d, forwarded %0d, expected M from the home", label,
                   reqs[key].rstate, reqs[key].rstatus, reqs[key].rforwarded));
endtask

// KNOBS
// Plentiful credits, no mesh delay, ARREADY always high and the operand sent in the
// cycle its DBIDResp arrives.
task automatic slot_knobs();
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  memory.read_latency = 2;
  data_delay_min = 0;
  data_delay_max = 0;
endtask

// PHASE 1, A TRACKER THAT HAS NEVER BOUND A LINE
// From reset on, one tracker serves only atomics whose fill read fails, so it never
// binds a home buffer line, and in four-state simulation its line number stays
// unknown. The trackers are taken lowest first, so the pair of a round is the only
// time two requests are open, and every other request of the phase takes the
// lowest tracker. The fill of another line runs ahead of the failing atomic, which
// follows it by 1 to 12 cycles, so the error reply also meets the fill's write.
localparam int SLOT_FIRST_REACH = 12;

bit slot_tracking;
bit slot_failing[int];  // keys of the failing atomics
bit slot_served[int];  // trackers seen on the port serving any other request

always @(negedge clk)
  if (!rst && slot_tracking) slot_tracker_sample();

function automatic void slot_tracker_sample();
  msg_t m;
  if (m_rsp_valid === 1'b1) begin
    m = unpack_rspo(m_rsp_flit);
    if (m.op != RSPO_RETRY && m.op != RSPO_GRANT && !slot_failing.exists(req_key(m.tgt, m.txn)))
      slot_served[m.htxn] = 1'b1;
  end
  if (m_dat_valid === 1'b1) begin
    m = unpack_dato(m_dat_flit);
    if (!slot_failing.exists(req_key(m.tgt, m.txn))) slot_served[m.htxn] = 1'b1;
  end
  if (m_snp_valid === 1'b1) slot_served[unpack_snp(m_snp_flit).htxn] = 1'b1;
endfunction

int slot_first_rounds;
int slot_first_unbound;  // rounds whose failing atomic had a tracker that served nothing else
int slot_first_distance[int];  // those rounds by error reply cycle less the fill's result cycle

task automatic slot_first_round(int offset);
  slot_atomic_t filling, failing;
  slot_atomic_t pair[$];
  slot_atomic_t later[$];
  longint filling_line, failing_line;
  int distance;
  bit unbound;
  string label;

  filling_line = fresh_line();
  failing_line = fresh_line();
  label = $sformatf("phase 1 offset %0d", offset);
  slot_watch_start();
  filling = slot_send(other_agent(-1), filling_line, 1'b0);
  wait_cycles(offset);
  failing = slot_send(NUM_CA + offset % NUM_IO, failing_line, 1'b1);
  slot_failing[failing.key] = 1'b1;
  pair.push_back(filling);
  pair.push_back(failing);
  slot_wait(label, pair);
  slot_check_result({label, ", filling atomic"}, filling);
  slot_check_error({label, ", failing atomic"}, failing);
  slot_clear_error(failing_line);
  unbound = !slot_served.exists(reqs[failing.key].rhtxn);
  slot_failing.delete(failing.key);

  // later atomics, one at a time: a hit on the filled line, a fill of the failed one
  slot_settle();
  later.push_back(slot_send(NUM_CA + (offset + 1) % NUM_IO, filling_line, 1'b0));
  slot_wait({label, ", hit after the pair"}, later);
  slot_settle();
  later.push_back(slot_send(other_agent(-1), failing_line, 1'b0));
  slot_wait({label, ", fill of the failed line"}, later);
  slot_check_result({label, ", hit after the pair"}, later[0]);
  slot_check_result({label, ", fill of the failed line"}, later[1]);
  slot_settle();
  slot_recall(label, filling_line);
  slot_settle();
  slot_recall(label, failing_line);
  slot_settle();
  slot_watch = 1'b0;

  slot_first_rounds++;
  distance = int'(slot_reply.exists(failing.key) && slot_reply.exists(filling.key) ?
                  slot_reply[failing.key].stamp - slot_reply[filling.key].stamp : 9999);
  if (unbound) begin
    slot_first_unbound++;
    slot_first_distance[distance] = slot_first_distance.exists(distance) ? slot_first_distance[distance] + 1 : 1;
  end
  $display("  %s: requests in cycle %0d and %0d later, trackers %0d (fill) and %0d (read error%s), error reply %0d cycles after the result",
           label, reqs[filling.key].first_send - reset_end, reqs[failing.key].first_send - reqs[filling.key].first_send, reqs[filling.key].rhtxn,
           reqs[failing.key].rhtxn, unbound ? ", served nothing else" : "", distance);
endtask

// PHASE 2, A FAILED FILL BESIDE THE FILL OF A BOUND LINE
// The ports do not show which home buffer line a fill takes, so each round keeps at
// most one line resident at a time, and the fills of all rounds take the same home
// buffer line. The trackers that ran atomics on L1 are then bound to the line that
// L3 fills. An atomic fills L1 and two more, from an I/O and a caching agent, run on
// it. A ReadUnique recalls L1, which empties the home buffer. An atomic on L3 then
// fills, and one on L2, whose read fails, follows it. A hit on L3 and a ReadUnique
// that recalls L3 end the round. The spacing and the read latencies are swept so
// that in some rounds the error reply of L2 stands in the issue stage while the fill
// of L3 writes the home buffer.
localparam int SLOT_MAX_GAP = 16;

localparam int SLOT_LATENCIES = 4;
localparam int SLOT_FILL_LATENCY[SLOT_LATENCIES] = '{2, 9, 12, 4};  // read latency of L3
localparam int SLOT_ERROR_LATENCY[SLOT_LATENCIES] = '{2, 9, 4, 10};  // of L2

int slot_rounds;
int slot_bound_rounds;  // rounds whose failing atomic had a tracker bound to the filled line
int slot_distance[int];  // rounds by error reply cycle less the L3 result cycle

task automatic slot_second_round(int gap, int fill_latency, int error_latency, inout longint failed_lines[$]);
  slot_atomic_t step[$];
  slot_atomic_t pair[$];
  slot_atomic_t hit[$];
  slot_atomic_t filling, failing;
  longint line1, line2, line3;
  int bound[$];
  int io, agent, distance;
  bit met;
  string label;
  string bound_text;

  line1 = fresh_line();
  line2 = fresh_line();
  line3 = fresh_line();
  io = NUM_CA + gap % NUM_IO;
  label = $sformatf("phase 2 gap %0d latency %0d/%0d", gap, fill_latency, error_latency);
  memory.read_latency = 2;
  slot_watch_start();

  // trackers bound to the line
  step.push_back(slot_send(io, line1, 1'b0));
  slot_wait(label, step);
  slot_settle();
  step.push_back(slot_send(io, line1, 1'b0));
  step.push_back(slot_send(2, line1, 1'b0));
  step[1].alone = 1'b0;
  step[2].alone = 1'b0;
  slot_wait(label, step);
  foreach (step[i]) begin
    slot_check_result($sformatf("%s, atomic %0d on L1", label, i), step[i]);
    if (!(reqs[step[i].key].rhtxn inside {bound})) bound.push_back(reqs[step[i].key].rhtxn);
  end
  slot_recall_unique({label, ", ReadUnique of L1"}, line1);
  slot_settle();

  // the pair
  memory.read_latency = fill_latency;
  slot_switch_line = line3;
  slot_switch_latency = error_latency;
  filling = slot_send(io, line3, 1'b0);
  wait_cycles(gap);
  failing = slot_send(NUM_CA + (gap + 1) % NUM_IO, line2, 1'b1);
  pair.push_back(filling);
  pair.push_back(failing);
  slot_wait(label, pair);
  slot_check_result({label, ", L3 fill"}, filling);
  slot_check_error({label, ", L2 read error"}, failing);
  slot_clear_error(line2);
  failed_lines.push_back(line2);

  // a later hit, then the home buffer is emptied for the next round
  memory.read_latency = 2;
  slot_settle();
  agent = amo_free_agent(line3, 0);
  hit.push_back(slot_send(agent, line3, 1'b0));
  slot_wait(label, hit);
  slot_check_result({label, ", hit on L3"}, hit[0]);
  slot_settle();
  slot_recall_unique({label, ", ReadUnique of L3"}, line3);
  slot_settle();
  slot_watch = 1'b0;

  met = reqs[failing.key].rhtxn inside {bound};
  slot_rounds++;
  if (met) slot_bound_rounds++;
  distance = int'(slot_reply.exists(failing.key) && slot_reply.exists(filling.key) ?
                  slot_reply[failing.key].stamp - slot_reply[filling.key].stamp : 9999);
  if (met) slot_distance[distance] = slot_distance.exists(distance) ? slot_distance[distance] + 1 : 1;
  foreach (bound[i]) bound_text = {bound_text, i ? " " : "", $sformatf("%0d", bound[i])};
  $display("  %s: requests in cycle %0d and %0d later, trackers %0d (L3) and %0d (L2), L1 on trackers %s%s, error reply %0d cycles after the L3 result",
           label, reqs[filling.key].first_send - reset_end, reqs[failing.key].first_send - reqs[filling.key].first_send, reqs[filling.key].rhtxn,
           reqs[failing.key].rhtxn, bound_text, met ? "" : " (L2 tracker not bound)", distance);
endtask

// TEST
task automatic test_amo_error_reply_slot();
  longint failed_lines[$];
  slot_atomic_t later[$];
  slot_knobs();
  slot_tracking = 1'b1;

  slot_first_rounds = 0;
  slot_first_unbound = 0;
  slot_first_distance.delete();
  for (int offset = 1; offset <= SLOT_FIRST_REACH; offset++) slot_first_round(offset);
  $display("  %0d of %0d rounds of phase 1 had the failing atomic on a tracker that served nothing else",
           slot_first_unbound, slot_first_rounds);
  slot_reach("phase 1", slot_first_rounds, slot_first_unbound, slot_first_distance);

  slot_rounds = 0;
  slot_bound_rounds = 0;
  slot_distance.delete();
  for (int l = 0; l < SLOT_LATENCIES; l++)
    for (int gap = 0; gap <= SLOT_MAX_GAP; gap++)
      slot_second_round(gap, SLOT_FILL_LATENCY[l], SLOT_ERROR_LATENCY[l], failed_lines);
  $display("  %0d of %0d rounds of phase 2 had the failing atomic on a tracker bound to the filled line",
           slot_bound_rounds, slot_rounds);
  slot_reach("phase 2", slot_rounds, slot_bound_rounds, slot_distance);

  // every line that failed fills now
  memory.read_latency = 2;
  foreach (failed_lines[i]) begin
    later.delete();
    slot_watch_start();
    later.push_back(slot_send(amo_free_agent(failed_lines[i]), failed_lines[i], 1'b0));
    slot_wait("fill of a failed line", later);
    slot_check_result($sformatf("fill of failed line %0d", i), later[0]);
  end
  slot_watch = 1'b0;
endtask

// REACH
// The error reply stands in the issue stage in the cycle of the fill's first write
// when it leaves 7 cycles ahead of the fill's result, at all three sets (seen with a
// probe of the job unit and the issue stage when the test was written). At least
// three quarters of the rounds must have the failing atomic on the tracker of the
// phase's case, and those rounds must put the error reply at every distance of a
// window around that.
localparam int SLOT_WINDOW_FIRST = -12;
localparam int SLOT_WINDOW_LAST = -3;

function automatic void slot_reach(string phase, int rounds, int reached, int distances[int]);
  foreach (distances[d]) $display("    error reply %0d cycles after the fill's result: %0d rounds", d, distances[d]);
  if (reached < rounds * 3 / 4)
    fail($sformatf("%s: only %0d of %0d rounds reached the tracker of the case, at least %0d needed", phase, reached,
                   rounds, rounds * 3 / 4));
  for (int d = SLOT_WINDOW_FIRST; d <= SLOT_WINDOW_LAST; d++)
    if (!distances.exists(d))
      fail($sformatf("%s: no round that reached the tracker of the case had the error reply %0d cycles after the fill's result",
                     phase, d));
endfunction

// TEST SELECTION
task automatic run_test_amo_err_slot(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_amo_error_reply_slot": test_amo_error_reply_slot();
    default: found = 1'b0;
  endcase
endtask
