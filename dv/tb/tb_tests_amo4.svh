// Far-atomic tests of the fill queue's order and of copies that wait in the job table.

// The job unit's checker sets this sticky flag when a fill of another line completes
// while a copy or merge waits in its job table entry.
`ifndef AMO_COPY_PASS_SEEN
`define AMO_COPY_PASS_SEEN dut.u_amo.u_job.u_mkh_amo_job_sva.copy_pass_seen
`endif

// FILL ORDER MONITOR
// Port events of a fill order round, kept while order_watch is set. Every stamp is
// the cycle in which the flit or handshake is on the port.
bit order_watch;
bit tracker_atomic[int];  // last DBIDResp of the tracker was for an atomic
longint order_beat_cycle[$];  // R handshakes in order
longint order_beat_line[$];
bit order_beat_last[$];
longint order_ar_line[int];
string order_flit_text[longint];  // data flits other than atomic WriteData, by cycle
longint order_answer[int];  // last snoop answer by htxn
longint order_write_line[$];  // AW handshakes
longint order_write_cycle[$];

always @(negedge clk)
  if (!rst) order_port_sample();

function automatic void order_port_sample();
  msg_t m;
  int htxn;
  bit atomic_data;
  if (m_rsp_valid === 1'b1) begin
    m = unpack_rspo(m_rsp_flit);
    if (m.op == RSPO_DBID || m.op == RSPO_COMP_DBID)
      tracker_atomic[m.htxn] = m.op == RSPO_DBID && reqs.exists(req_key(m.tgt, m.txn)) &&
                               is_atomic(reqs[req_key(m.tgt, m.txn)].op);
  end
  if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1)
    order_ar_line[int'(m_axi_arid)] = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
  if (!order_watch) return;

  if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) begin
    order_beat_cycle.push_back(now);
    order_beat_line.push_back(order_ar_line.exists(int'(m_axi_rid)) ? order_ar_line[int'(m_axi_rid)] : -1);
    order_beat_last.push_back(m_axi_rlast === 1'b1);
  end
  if (s_dat_valid === 1'b1) begin
    htxn = int'(s_dat_flit[DATI_HTXN_LSB+:TRK_W]);
    atomic_data = s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_WRITE && tracker_atomic.exists(htxn) &&
                  tracker_atomic[htxn];
    if (s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP && s_dat_flit[DATI_BEAT_LSB] === 1'b1)
      order_answer[htxn] = now;
    if (!atomic_data)
      order_flit_text[now] = $sformatf("%s beat %0d htxn %0d",
                                       s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_WRITE ? "WriteData" : "SnpRespData",
                                       s_dat_flit[DATI_BEAT_LSB], htxn);
  end
  if (s_rsp_valid === 1'b1 && s_rsp_flit[RSPI_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP)
    order_answer[int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W])] = now;
  if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
    order_write_line.push_back(longint'(m_axi_awaddr[ADDR_W-1:OFFSET_W]));
    order_write_cycle.push_back(now);
  end
endfunction

function automatic void order_watch_start();
  order_beat_cycle.delete();
  order_beat_line.delete();
  order_beat_last.delete();
  order_flit_text.delete();
  order_answer.delete();
  order_write_line.delete();
  order_write_cycle.delete();
  order_watch = 1'b1;
endfunction

// HELPERS
localparam int HELD_OPERAND = 1000000000;  // operand delay of an atomic that the test releases itself

function automatic void release_operand(int key);
  foreach (data_wait[i]) if (data_wait[i] == key) data_due[i] = now;
endfunction

function automatic int held_atomic(longint line, int excluded = -1);
  int key;
  key = issue_atomic(agent_except(line, excluded), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1,
                     random_operand());
  reqs[key].data_delay = HELD_OPERAND;
  return key;
endfunction

function automatic bit answer_waiting(int agent);
  int index;
  index = agent * 3 + OUT_DAT;
  for (int i = 0; i < out_queue[index].size(); i++)
    if (out_queue[index][i].op == DATI_SNP_RESP && out_queue[index][i].due > now + 1000) return 1'b1;
  return 1'b0;
endfunction

// an agent free on the line other than the one given
function automatic int agent_except(longint line, int excluded, int io_allowed = 1);
  int agent;
  for (int tries = 0; tries < 16; tries++) begin
    agent = amo_free_agent(line, io_allowed);
    if (agent >= 0 && agent != excluded) return agent;
  end
  fail($sformatf("testbench found no agent free on line %h", line));
  end_test();
  return 0;
endfunction

task automatic wait_dbid(int keys[$], string label);
  longint start;
  bit all;
  start = now;
  do begin
    all = 1'b1;
    foreach (keys[i]) if (!reqs[keys[i]].got_dbid) all = 1'b0;
    if (!all) @(negedge clk);
  end while (!all && now - start < 5000 && !test_over);
  if (!all) fail($sformatf("%s: some atomics had no DBIDResp after 5000 cycles", label));
endtask

// Victim writes have no request of their own, so the memory must go idle as well.
task automatic wait_settled();
  longint start;
  wait_quiet();
  start = now;
  while (!memory.idle() && now - start < 20000) @(negedge clk);
  if (!memory.idle()) fail("the memory port was still busy 20000 cycles after the last request");
  wait_cycles(50);
endtask

// HOME BUFFER CONTENTS
// A new line has no memory write before its fill, and in these tests a line leaves
// the home buffer with a memory write, but for the ReadUnique recall, which the
// round drops itself.
longint resident_lines[$];

function automatic void resident_prune();
  for (int i = resident_lines.size() - 1; i >= 0; i--)
    if (writes_of(resident_lines[i]) != 0) resident_lines.delete(i);
endfunction

// FILL ORDER
// The home buffer is full. Atomics on new lines have their fill data arrive one or
// two cycles apart, in an order chosen from their trackers (highest first, lowest
// first, or shuffled), and in some rounds one fill takes an owner's SnpRespData
// among the memory reads. Where the trackers allow it, every resident line has an
// atomic bound to it whose operand is held, so no line is replaced until the test
// releases one. At 16 trackers a few lines are bound only to move the fills'
// trackers, and replacements start as soon as the first fill waits. In half the
// rounds one line is freed first, so the first fill to be ready takes it. Holdup
// rounds put the WriteData of a WritePartial beside the R beats, and shared rounds
// land the SnpResp of one fill's sharers near another fill's last R beat, so that
// both can be ready in one cycle.
//
// Ready cycles follow the home's rule, with R beats held up by data flits other
// than atomic WriteData. A line counts as freed from the AW of its victim write,
// because the victim writes the line before it releases it.
localparam int ORDER_FILLS = 4;
localparam int ORDER_FREE_GAP = 200;  // cycles without progress before the next line is released
localparam int ORDER_HOLDUP_ROUNDS = 8;
localparam int ORDER_SHARED_ROUNDS = 8;
localparam int ORDER_UNSHARED = -1000000;
// SnpResp that the shared fill waits for, one a cycle at the home
localparam int ORDER_ANSWERS = NUM_PTRS >= 2 ? 2 : NUM_CA;
localparam bit ORDER_HELD = NUM_TRK - 2 >= HOME_BUFFER_LINES + ORDER_FILLS + 4;

int order_rounds;
int order_pressed;  // rounds with a later ready fill on a lower tracker at most two cycles behind
int order_same_cycle;  // neighbouring fills ready in one cycle, checked by htxn
int order_beats_held;  // R beats counted later than their handshake
int order_holdup_beats;  // the same, in holdup rounds

task automatic test_amo_fill_order();
  longint lines[$];
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  data_delay_max = 0;
  for (int i = 0; i < HOME_BUFFER_LINES; i++) lines.push_back(fresh_line());
  amo_fill_lines(lines);
  wait_settled();
  foreach (lines[i]) resident_lines.push_back(lines[i]);
  resident_prune();
  $display("  %0d of %0d lines resident after the first fills, %s", resident_lines.size(), HOME_BUFFER_LINES,
           ORDER_HELD ? "every one held in each round" : "too few trackers to hold them");

  for (int free_line = 1; free_line >= 0; free_line--)
    for (int placement = 0; placement < 3; placement++)
      for (int arrangement = 0; arrangement < 3; arrangement++)
        for (int gap = 1; gap <= 2; gap++) fill_order_round(free_line, placement, arrangement, gap, -1, -1, ORDER_UNSHARED);
  for (int round = 0; round < 8; round++)
    fill_order_round(round % 2, round % 3, round % 4 < 2 ? 0 : 2, 1 + round / 4, 1 + round % 2, -1, ORDER_UNSHARED);
  for (int round = 0; round < ORDER_HOLDUP_ROUNDS; round++)
    fill_order_round(round % 2, round % 3, round % 3, 1, -1, 1 + round, ORDER_UNSHARED);
  for (int round = 0; round < ORDER_SHARED_ROUNDS; round++)
    fill_order_round(round / 4, round % 3, round % 2, 1, -1, -1, 5 - ORDER_ANSWERS + round);

  $display("  %0d rounds, %0d with a later ready fill on a lower tracker, %0d same-cycle pairs checked by htxn",
           order_rounds, order_pressed, order_same_cycle);
  $display("  %0d R beats counted later than their handshake, %0d of them in the %0d holdup rounds", order_beats_held,
           order_holdup_beats, ORDER_HOLDUP_ROUNDS);
  if (order_pressed == 0)
    fail("no round had a later ready fill on a lower tracker within two cycles, so the case was missed");
  if (order_holdup_beats == 0)
    fail("no R beat of a holdup round was held up by a data flit, so the holdup case was missed");
  if (order_same_cycle == 0) fail("no two fills were ready in one cycle, so the htxn order went unchecked");
endtask

// free_line: one home buffer line is freed by a recall first, so the first fill to
//   be ready takes it and the others wait for lines
// placement: where the fills' trackers lie among the bound ones
// arrangement: 0 highest tracker first, 1 lowest first, 2 shuffled
// owner_at: place of the owner's data among the arrivals, or -1
// partial_at: cycle of the script in which a WritePartial's data is released, or -1
// shared_at: cycle of the script in which the sharers of the first fill answer,
//   negative before the script, or ORDER_UNSHARED
task automatic fill_order_round(bit free_line, int placement, int arrangement, int gap, int owner_at,
                                int partial_at, int shared_at);
  string names[3] = '{"highest tracker first", "lowest tracker first", "shuffled"};
  string label;
  longint fills[$];
  longint home_lines[$];
  int fill_keys[$];
  int held_keys[$];
  int all_keys[$];
  int partial_keys[$];
  int bound, bound_first, owner, owner_fill, sharer, shared_fill, memory_fills, released, k, pressed, failures;
  int first, last;
  int order[$];
  int trackers[$];
  longint slot[$];
  longint target[$];
  longint ready[$];
  longint result[$];
  longint start, reads_before;
  label = $sformatf("%s, placement %0d, %s, gap %0d%s%s", free_line ? "one line free" : "no line free", placement,
                    names[arrangement], gap, owner_at >= 0 ? $sformatf(", owner data at %0d", owner_at) : "",
                    partial_at >= 0 ? $sformatf(", WritePartial data at %0d", partial_at) : "",
                    shared_at != ORDER_UNSHARED ? $sformatf(", sharers answer at %0d", shared_at) : "");
  order_rounds++;
  failures = errors;
  resident_prune();

  // A ReadUnique takes a line out of the home buffer without a memory write.
  if (free_line) begin
    run(agent_except(resident_lines[0], -1, 0), REQ_READ_UNIQUE, resident_lines[0], k);
    resident_lines.delete(0);
    wait_settled();
  end
  bound = ORDER_HELD ? resident_lines.size() : 3 * placement;
  bound_first = ORDER_HELD ? placement * bound / 2 : bound;

  // new lines, one of them dirty at an owner
  owner = -1;
  owner_fill = -1;
  for (int i = 0; i < ORDER_FILLS; i++) fills.push_back(fresh_line());
  if (owner_at >= 0) begin
    owner_fill = $urandom_range(ORDER_FILLS - 1, 0);
    owner = other_agent(-1);
    make_owner(owner, fills[owner_fill], 1);
    answer_held_line = fills[owner_fill];
  end
  memory_fills = owner_at >= 0 ? ORDER_FILLS - 1 : ORDER_FILLS;

  // two sharers of one line, whose SnpResp waits for the script
  shared_fill = -1;
  if (shared_at != ORDER_UNSHARED) begin
    shared_fill = $urandom_range(ORDER_FILLS - 1, 0);
    sharer = other_agent(-1);
    run(sharer, REQ_READ_SHARED, fills[shared_fill], k);
    run(other_agent(sharer), REQ_READ_SHARED, fills[shared_fill], k);
    answer_held_line = fills[shared_fill];
  end
  home_lines = resident_lines;
  foreach (fills[i]) home_lines.push_back(fills[i]);

  // bound lines and fills, with the fills' reads held back
  reads_before = memory.ar_count;
  memory.hold_reads = 1;
  start = now;
  order_watch_start();
  for (int i = 0; i < bound; i++) begin
    if (i == bound_first)
      foreach (fills[f]) fill_keys.push_back(stream_atomic(agent_except(fills[f], owner), fills[f]));
    held_keys.push_back(held_atomic(resident_lines[i], owner));
  end
  if (bound_first >= bound) foreach (fills[f]) fill_keys.push_back(stream_atomic(agent_except(fills[f], owner), fills[f]));
  all_keys = held_keys;
  foreach (fill_keys[i]) all_keys.push_back(fill_keys[i]);
  wait_dbid(all_keys, label);
  for (int wait_count = 0; wait_count < 2000 && (memory.reads.size() < memory_fills ||
                                                 (owner >= 0 && !answer_waiting(owner))); wait_count++)
    wait_cycles(1);
  wait_cycles(40);
  if (memory.ar_count - reads_before != memory_fills)
    fail($sformatf("%s: %0d memory reads for %0d fills, so a bound line was not resident", label,
                   memory.ar_count - reads_before, memory_fills));
  if (owner >= 0 && !answer_waiting(owner)) fail($sformatf("%s: the owner's SnpRespData never queued", label));
  memory.hold_reads = 0;

  // A WritePartial to a line without an entry writes memory only, and its data
  // waits for the script.
  if (partial_at >= 0) begin
    partial_keys.push_back(issue(io_agent(), REQ_WRITE_PARTIAL, fresh_line(), -1, random_mask(), random_line()));
    reqs[partial_keys[0]].data_delay = HELD_OPERAND;
    wait_dbid(partial_keys, label);
  end

  // arrival order from the trackers
  foreach (fill_keys[i]) if (i != owner_fill) order.push_back(i);
  case (arrangement)
    0: order.sort(x) with (-reqs[fill_keys[x]].rhtxn);
    1: order.sort(x) with (reqs[fill_keys[x]].rhtxn);
    default: order.shuffle();
  endcase
  if (owner_fill >= 0) order.insert(owner_at, owner_fill);
  if (shared_fill >= 0) begin
    foreach (order[p]) if (order[p] == shared_fill) k = p;
    order.delete(k);
    order.push_front(shared_fill);
  end

  // R beats: every beat 0 first, then each last beat at its arrival slot
  for (int p = 0; p < ORDER_FILLS; p++) target.push_back(memory_fills + p * gap);
  for (int s = 0; s <= target[ORDER_FILLS-1]; s++) slot.push_back(-1);
  k = 0;
  foreach (order[p])
    if (order[p] != owner_fill) begin
      slot[k++] = fills[order[p]];
      slot[target[p]] = fills[order[p]];
    end

  // The owner's beat 1 reaches the port two cycles after its release, a scripted
  // beat one cycle after the script is set.
  first = shared_at != ORDER_UNSHARED && shared_at < 0 ? shared_at : 0;
  last = shared_at > slot.size() ? shared_at : slot.size();
  for (int d = first; d <= last; d++) begin
    if (d == 0) memory.r_script = slot;
    foreach (order[p])
      if (order[p] == owner_fill && target[p] - 1 == d) hold_answer(owner, reqs[fill_keys[owner_fill]].rhtxn, 1'b0);
    if (d == partial_at) release_operand(partial_keys[0]);
    if (d == shared_at)
      for (int agent = 0; agent < NUM_AGENTS_TB; agent++) hold_answer(agent, reqs[fill_keys[shared_fill]].rhtxn, 1'b0);
    wait_cycles(1);
  end
  wait_cycles(20);
  answer_held_line = -1;

  // Free lines one at a time. The line of a finished fill has no atomic queued, so
  // it is replaced for the next fill by itself. A held line is released only for
  // the first free or when no result or write has shown for ORDER_FREE_GAP cycles.
  if (ORDER_HELD) begin
    wait_cycles(ORDER_FREE_GAP);
    foreach (fill_keys[i])
      if (!free_line && amo_result_stamp.exists(fill_keys[i]))
        fail($sformatf("%s: the atomic on tracker %0d has its result before any line was freed, so it did not wait",
                       label, reqs[fill_keys[i]].rhtxn));
    held_keys.shuffle();
    released = 0;
    if (!free_line) release_operand(held_keys[released++]);
    fill_order_free(fill_keys, held_keys, released);
  end
  foreach (fill_keys[i]) wait_done(fill_keys[i], 20000);
  foreach (partial_keys[i]) wait_done(partial_keys[i], 20000);
  order_watch = 1'b0;
  foreach (held_keys[i]) release_operand(held_keys[i]);
  foreach (held_keys[i]) wait_done(held_keys[i], 20000);
  wait_settled();
  foreach (fills[i]) resident_lines.push_back(fills[i]);
  resident_prune();

  // ready cycles against results
  foreach (fill_keys[i]) begin
    trackers.push_back(reqs[fill_keys[i]].rhtxn);
    result.push_back(amo_result_stamp.exists(fill_keys[i]) ? amo_result_stamp[fill_keys[i]] : -1);
    if (result[i] < 0) fail($sformatf("%s: no result was seen for the atomic on tracker %0d", label, trackers[i]));
    else if (reqs[fill_keys[i]].rstatus != STS_OK)
      fail($sformatf("%s: the atomic on tracker %0d ended with status %0d", label, trackers[i],
                     reqs[fill_keys[i]].rstatus));
  end
  fill_ready(label, fills, trackers, partial_at >= 0, ready);
  order.delete();
  foreach (fill_keys[i]) order.push_back(i);
  order.sort(x) with (ready[x] * 1024 + trackers[x]);
  $display("  %s: %s", label, ready_text(order, trackers, ready, result));
  pressed = 0;
  for (int p = 1; p < order.size(); p++) begin
    int a, b;
    a = order[p-1];
    b = order[p];
    if (ready[a] < 0 || ready[b] < 0 || result[a] < 0 || result[b] < 0) continue;
    if (ready[a] == ready[b]) order_same_cycle++;
    else if (trackers[b] < trackers[a] && ready[b] - ready[a] <= 2) pressed = 1;
    if (result[b] <= result[a])
      fail($sformatf("%s: tracker %0d was ready in cycle %0d and had its result in cycle %0d, %s %0d (%s %0d)",
                     label, trackers[b], ready[b] - reset_end, result[b] - reset_end, "ahead of tracker",
                     trackers[a], "ready in cycle", ready[a] - reset_end));
  end
  order_pressed += pressed;
  fill_free_check(label, free_line, home_lines, result);
  if (errors != failures) $display("  %s: port events %s", label, order_events_text(fills));
endtask

// Release held lines while fills wait and nothing moves.
task automatic fill_order_free(int fill_keys[$], int held_keys[$], int released);
  int progress, last_progress;
  longint quiet_since;
  bit open;
  last_progress = -1;
  quiet_since = now;
  do begin
    open = 1'b0;
    progress = order_write_cycle.size();
    foreach (fill_keys[i]) begin
      if (reqs[fill_keys[i]].phase != RQ_DONE) open = 1'b1;
      if (amo_result_stamp.exists(fill_keys[i])) progress++;
    end
    if (progress != last_progress) begin
      last_progress = progress;
      quiet_since = now;
    end else if (open && now - quiet_since >= ORDER_FREE_GAP && released < held_keys.size()) begin
      release_operand(held_keys[released++]);
      quiet_since = now;
    end
    if (open) wait_cycles(1);
  end while (open && !test_over && now - quiet_since < 20000);
endtask

// Ready cycle of each fill from the port events of the round.
function automatic void fill_ready(string label, longint fills[$], int trackers[$], bit holdup, ref longint ready[$]);
  longint counted[$];
  longint previous;
  longint cycle;
  previous = -1;
  foreach (order_beat_cycle[i]) begin
    cycle = order_beat_cycle[i] > previous ? order_beat_cycle[i] : previous + 1;
    while (order_flit_text.exists(cycle)) cycle++;
    counted.push_back(cycle);
    previous = cycle;
    if (cycle > order_beat_cycle[i]) begin
      order_beats_held++;
      if (holdup) order_holdup_beats++;
    end
  end
  ready.delete();
  foreach (fills[f]) begin
    ready.push_back(-1);
    foreach (order_beat_cycle[i])
      if (order_beat_line[i] == fills[f] && order_beat_last[i]) ready[f] = counted[i];
    if (order_answer.exists(trackers[f]) && order_answer[trackers[f]] > ready[f]) ready[f] = order_answer[trackers[f]];
    if (ready[f] < 0) fail($sformatf("%s: no fill data was seen for the atomic on tracker %0d", label, trackers[f]));
  end
endfunction

// Lines must free one at a time, and each after the result of the fill that took
// the previous one.
function automatic void fill_free_check(string label, bit free_line, longint home_lines[$], longint result[$]);
  longint frees[$];
  longint results[$];
  int line_index;
  foreach (order_write_line[i])
    if (order_write_line[i] inside {home_lines}) frees.push_back(order_write_cycle[i]);
  foreach (result[i]) if (result[i] >= 0) results.push_back(result[i]);
  results.sort();
  for (int k = 1; k < results.size(); k++) begin
    line_index = k - free_line;
    if (line_index < 0) continue;
    if (line_index >= frees.size()) begin
      fail($sformatf("%s: only %0d victim writes for %0d fills, so a fill took a line that was not seen to free",
                     label, frees.size(), results.size() - free_line));
      break;
    end
    if (frees[line_index] <= results[k-1]) begin
      fail($sformatf("%s: a line freed (victim AW in cycle %0d) before the result in cycle %0d of the fill %s",
                     label, frees[line_index] - reset_end, results[k-1] - reset_end,
                     "that took the previous line, so the result order is not defined"));
      break;
    end
  end
endfunction

function automatic string ready_text(int order[$], int trackers[$], longint ready[$], longint result[$]);
  string text;
  text = "";
  foreach (order[p])
    text = {text, $sformatf("%stracker %0d ready in cycle %0d result %0d", p ? ", " : "", trackers[order[p]],
                            ready[order[p]] - reset_end, result[order[p]] - reset_end)};
  return text;
endfunction

function automatic string order_events_text(longint fills[$]);
  string text;
  int index;
  text = "R beats";
  foreach (order_beat_cycle[i]) begin
    index = -1;
    foreach (fills[f]) if (fills[f] == order_beat_line[i]) index = f;
    text = {text, $sformatf(" %0d%s(fill %0d)", order_beat_cycle[i] - reset_end, order_beat_last[i] ? "L" : "", index)};
  end
  text = {text, ", data flits"};
  foreach (order_flit_text[c]) text = {text, $sformatf(" %0d(%s)", c - reset_end, order_flit_text[c])};
  text = {text, ", snoop answers"};
  foreach (order_answer[h]) text = {text, $sformatf(" htxn %0d in %0d", h, order_answer[h] - reset_end)};
  text = {text, ", AW"};
  foreach (order_write_cycle[i])
    text = {text, $sformatf(" %0d(%s)", order_write_cycle[i] - reset_end, order_write_line[i] inside {fills} ? "fill line" :
                            "other")};
  return text;
endfunction

// COPY HELD IN THE JOB TABLE
// A copy or merge waits in its job table entry while atomics are in flight on its
// line, and fills of other lines pass it. Two kinds of round build the copy:
//   recall  a queue of atomics on a resident line whose operands are released
//           together, with a ReadShared, ReadUnique, ReadOnce or WritePartial
//           behind them
//   victim  the same queue, and a ReadShared miss in the line's set, whose other
//           ways were taken after the queue's lookup, so the replacement bits
//           name the line as the victim while the queued atomics issue
// Atomics on new lines have their fill reads released around the copy, so that
// fills complete while it waits. The victim's send time is swept.
localparam int COPY_RECALL_ROUNDS = 8;
localparam int COPY_VICTIM_ROUNDS = 48;
localparam int COPY_FILLS = 4;

int copy_victims;  // victim rounds in which the miss wrote the line to memory

task automatic test_amo_copy_pass();
  int recall_ops[4] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_WRITE_PARTIAL};
  int queue_length;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  data_delay_max = 0;
  queue_length = NUM_AGENTS_TB - 3 < 8 ? NUM_AGENTS_TB - 3 : 8;
  if (queue_length > NUM_TRK - 6 - COPY_FILLS) queue_length = NUM_TRK - 6 - COPY_FILLS;
  for (int round = 0; round < COPY_RECALL_ROUNDS && !test_over; round++)
    copy_pass_round(round, recall_ops[round%4], queue_length, -1, round / 4 * 6 - 3);
  for (int round = 0; round < COPY_VICTIM_ROUNDS && !test_over; round++)
    copy_pass_round(COPY_RECALL_ROUNDS + round, REQ_READ_SHARED, queue_length, round % 16, round / 16 * 4 - 8);
  $display("  %0d of %0d victim rounds wrote the queued line to memory", copy_victims, COPY_VICTIM_ROUNDS);
  if (copy_victims == 0) fail("no miss ever victimized the queued line, so the victim rounds missed their case");

`ifndef GATE_LEVEL
  if (`AMO_COPY_PASS_SEEN !== 1'b1)
    fail("no fill of another line completed while a copy or merge waited in its job table entry, so the pass did not happen");
  else $display("  a fill of another line completed while a copy or merge waited in its entry");
`endif
endtask

// miss_delay: cycles from the operands' release to the miss, or -1 for a recall round
// fill_lead: cycles from the recall or the miss to the release of the fill reads
task automatic copy_pass_round(int round, int recall_op, int queue_length, int miss_delay, int fill_lead);
  string label;
  longint line;
  longint fills[$];
  longint set_lines[$];
  longint miss_line;
  int set_agents[$];
  int fill_keys[$];
  int queue_keys[$];
  int members[$];
  int set;
  int agent, recall_key, recall_agent, key, start_at, request_at;
  longint last_queued, recall_done, reads_before, writes_before;
  longint slot[$];
  bit victim;
  victim = miss_delay >= 0;
  label = victim ? $sformatf("round %0d, victim miss %0d cycles after the operands, fill reads %0d cycles after it",
                             round, miss_delay, fill_lead) :
                   $sformatf("round %0d, %s recall, fill reads %0d cycles after it", round, op_name(recall_op),
                             fill_lead);

  line = fresh_line();
  set = line_set(line);
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  wait_settled();

  // queue with held operands, its head looks the line up
  recall_agent = recall_op == REQ_READ_ONCE || recall_op == REQ_WRITE_PARTIAL ? io_agent() : other_agent(-1);
  members.push_back(recall_agent);
  for (int i = 0; i < queue_length; i++) begin
    do agent = $urandom_range(NUM_AGENTS_TB - 1, 0); while (agent inside {members});
    members.push_back(agent);
    queue_keys.push_back(stream_atomic(agent, line));
    reqs[queue_keys[i]].data_delay = HELD_OPERAND;
  end
  wait_dbid(queue_keys, label);
  wait_cycles(20);

  // the set's other ways, taken in order after the line was last touched
  if (victim) begin
    for (int w = 0; w < NUM_WAYS - 1; w++) begin
      set_lines.push_back(line_in_set(set));
      set_agents.push_back(other_agent(recall_agent));
      run(set_agents[w], REQ_READ_SHARED, set_lines[w], key);
    end
    miss_line = line_in_set(set);
  end else begin
    if (recall_op == REQ_WRITE_PARTIAL)
      recall_key = issue(recall_agent, recall_op, line, -1, random_mask(), random_line());
    else recall_key = issue(recall_agent, recall_op, line);
  end

  // new lines with their reads held
  reads_before = memory.ar_count;
  memory.hold_reads = 1;
  for (int i = 0; i < COPY_FILLS; i++) begin
    fills.push_back(fresh_line());
    fill_keys.push_back(stream_atomic(amo_free_agent(fills[i]), fills[i]));
  end
  wait_dbid(fill_keys, label);
  for (int wait_count = 0; wait_count < 2000 && memory.reads.size() < COPY_FILLS; wait_count++) wait_cycles(1);
  wait_cycles(20);
  memory.hold_reads = 0;
  if (memory.ar_count - reads_before != COPY_FILLS)
    fail($sformatf("%s: %0d fill reads, expected %0d", label, memory.ar_count - reads_before, COPY_FILLS));

  // operands together, the miss and the fill data at their times
  foreach (fills[i]) slot.push_back(fills[i]);
  foreach (fills[i]) slot.push_back(fills[i]);
  writes_before = writes_of(line);
  request_at = victim ? miss_delay : 0;
  start_at = request_at + fill_lead < 0 ? request_at + fill_lead : 0;
  for (int t = start_at; t <= request_at + (fill_lead > 0 ? fill_lead : 0); t++) begin
    if (t == 0) foreach (queue_keys[i]) release_operand(queue_keys[i]);
    if (victim && t == request_at) recall_key = issue(recall_agent, REQ_READ_SHARED, miss_line);
    if (t == request_at + fill_lead) memory.r_script = slot;
    wait_cycles(1);
  end

  foreach (queue_keys[i]) wait_done(queue_keys[i], 20000);
  foreach (fill_keys[i]) wait_done(fill_keys[i], 20000);
  wait_done(recall_key, 20000);
  wait_settled();

  // results, fill order against reads, and the recall behind the queue
  foreach (fill_keys[i]) check_after_fill(fill_keys[i], label);
  last_queued = -1;
  foreach (queue_keys[i]) begin
    if (!amo_result_stamp.exists(queue_keys[i])) begin
      fail($sformatf("%s: no result of queued atomic %0d on the port", label, i));
      continue;
    end
    if (reqs[queue_keys[i]].rstatus != STS_OK)
      fail($sformatf("%s: queued atomic %0d ended with status %0d", label, i, reqs[queue_keys[i]].rstatus));
    if (amo_result_stamp[queue_keys[i]] > last_queued) last_queued = amo_result_stamp[queue_keys[i]];
  end
  recall_done = reqs[recall_key].done_cycle;
  if (victim) begin
    if (writes_of(line) > writes_before) copy_victims++;
    if (!reqs[recall_key].got_data || reqs[recall_key].rstatus != STS_OK || reqs[recall_key].rstate != LST_E)
      fail($sformatf("%s: the miss got data %0d state %0d status %0d", label, reqs[recall_key].got_data,
                     reqs[recall_key].rstate, reqs[recall_key].rstatus));
    $display("  %s: line %swritten by a victim, queue results to cycle %0d", label,
             writes_of(line) > writes_before ? "" : "not ", last_queued - reset_end);
  end else begin
    if (recall_done <= last_queued)
      fail($sformatf("%s: the recall ended in cycle %0d, before the queued result in cycle %0d", label,
                     recall_done - reset_end, last_queued - reset_end));
    if (reqs[recall_key].snoops != 0)
      fail($sformatf("%s: the recall sent %0d snoops", label, reqs[recall_key].snoops));
    if (recall_op == REQ_WRITE_PARTIAL) begin
      if (!reqs[recall_key].got_comp || reqs[recall_key].got_data)
        fail($sformatf("%s: the WritePartial ended without Comp", label));
    end else if (!reqs[recall_key].got_data || reqs[recall_key].rforwarded || reqs[recall_key].rstatus != STS_OK ||
                 reqs[recall_key].rstate != (recall_op == REQ_READ_SHARED ? LST_E : recall_op == REQ_READ_UNIQUE ?
                                             LST_M : LST_I))
      fail($sformatf("%s: the recall got data %0d forwarded %0d state %0d status %0d", label,
                     reqs[recall_key].got_data, reqs[recall_key].rforwarded, reqs[recall_key].rstate,
                     reqs[recall_key].rstatus));
    $display("  %s: queue results to cycle %0d, recall done in cycle %0d", label, last_queued - reset_end,
             recall_done - reset_end);
  end

  // Every line leaves the directory, so a later round finds its set empty.
  if (recall_op == REQ_WRITE_PARTIAL) run(io_agent(), REQ_READ_ONCE, line, key);
  give_up_copy(recall_agent, victim ? miss_line : line);
  clear_line(line);
  foreach (fills[i]) clear_line(fills[i]);
  foreach (set_lines[i]) give_up_copy(set_agents[i], set_lines[i]);
  wait_settled();
endtask

// a home-owned line is recalled and the reader gives its copy up
task automatic clear_line(longint line);
  int agent;
  int key;
  if (!ref_home_owned(line)) return;
  agent = amo_free_agent(line, 0);
  run(agent, REQ_READ_SHARED, line, key);
  give_up_copy(agent, line);
endtask

// TEST SELECTION
task automatic run_test_amo4(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_amo_fill_order": test_amo_fill_order();
    "top_amo_copy_pass": test_amo_copy_pass();
    default: found = 1'b0;
  endcase
endtask
