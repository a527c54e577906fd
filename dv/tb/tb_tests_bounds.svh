// Completion bounds of waits for shared resources.

// HOME BUFFER REPLACEMENT UNDER VICTIM PRESSURE
// Every home buffer line is resident, and a stream of misses to several full sets keeps
// both victim trackers busy, with a miss of each set waiting for the next one. Atomics
// on new lines then need replacements. Each replacement takes its place in the victim
// trackers' order, so it waits for the misses queued ahead of it, at most one per set,
// and not for the end of the stream. The fills wait for lines in the order in which
// their memory reads end, which random read latencies shuffle, and each line that frees
// goes to the oldest waiting fill, so the atomics complete in that order.
localparam int ORDER_SETS = 8;
localparam int ORDER_ATOMICS = (NUM_TRK >= 32) ? 6 : 3;  // leaves the stream room at 16 trackers
localparam int ORDER_ANSWER = 300;  // snoop answer delay, so each victim lives this long
localparam int ORDER_GAP = 20;  // cycles between misses, well above the victims' rate

// last read beat of each line, by the AXI ID of its read
longint bounds_rlast[longint];
longint bounds_ar_line[int];
bit bounds_trace_on;

always @(posedge clk)
  if (!rst && bounds_trace_on) begin
    if (m_axi_arvalid && m_axi_arready) bounds_ar_line[int'(m_axi_arid)] = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && bounds_ar_line.exists(int'(m_axi_rid)))
      bounds_rlast[bounds_ar_line[int'(m_axi_rid)]] = now;
  end

function automatic bit set_listed(int set, int sets[$]);
  foreach (sets[i]) if (sets[i] == set) return 1'b1;
  return 1'b0;
endfunction

task automatic test_amo_replace_order();
  longint resident[$];
  int quiet_sets[$];
  int sets[$];
  longint filled[$];
  int owners[$];
  int stream[$];
  longint lines[$];
  longint line;
  int atomic_keys[$];
  int order[$];
  int place;
  int key, open, cap, set, agent, next_set;
  longint start, sent, stream_end, limit, latency;
  mesh_quiet_knobs();

  // every home buffer line resident, with no atomic queued
  for (int i = 0; i < HOME_BUFFER_LINES; i++) begin
    resident.push_back(fresh_line());
    quiet_sets.push_back(line_set(resident[i]));
    amo_run(amo_free_agent(resident[i]), 0, amo_addr(resident[i], AMO_SIZE_64), AMO_ADD, AMO_SIZE_64,
            random_operand(), '0, key);
  end

  // full sets apart from the resident lines, so the stream never victimizes one
  while (sets.size() < ORDER_SETS) begin
    set = $urandom_range(NUM_SETS - 1, 0);
    if (set_listed(set, quiet_sets) || set_listed(set, sets)) continue;
    sets.push_back(set);
    fill_set(set, NUM_WAYS, filled, owners);
  end
  while (lines.size() < ORDER_ATOMICS) begin
    line = fresh_line();
    if (!set_listed(line_set(line), quiet_sets) && !set_listed(line_set(line), sets)) lines.push_back(line);
  end

  // The stream leaves request trackers free, so the atomics are never retried. Each
  // atomic may wait for the replacement of the one before it.
  cap = NUM_TRK - 2 - 2 * ORDER_ATOMICS;
  limit = (ORDER_SETS + 2) * (ORDER_ANSWER + 300) + 3000;
  answer_delay = ORDER_ANSWER;
  // Read latencies spread, so the fills' data can arrive in any order of their trackers.
  memory.random_latency = 1;
  memory.read_latency_max = 400;
  bounds_rlast.delete();
  bounds_trace_on = 1'b1;
  start = now;
  stream_end = start + 2000 + (ORDER_ATOMICS + 1) * limit;
  next_set = 0;
  while (now < stream_end) begin
    open = 0;
    foreach (stream[i]) if (reqs[stream[i]].phase != RQ_DONE) open++;
    if (open < cap) begin
      agent = $urandom_range(NUM_CA - 1, 0);
      stream.push_back(issue(agent, REQ_READ_SHARED, line_in_set(sets[next_set])));
      next_set = (next_set + 1) % ORDER_SETS;
    end
    if (atomic_keys.size() == 0 && now - start >= 2000)
      foreach (lines[i])
        atomic_keys.push_back(issue_atomic(NUM_CA + i % NUM_IO, 0, amo_addr(lines[i], AMO_SIZE_64), AMO_ADD,
                                           AMO_SIZE_64, -1, random_operand()));
    wait_cycles(ORDER_GAP);
  end
  answer_delay = 0;
  foreach (atomic_keys[i]) wait_done(atomic_keys[i], 400000);
  bounds_trace_on = 1'b0;
  foreach (stream[i]) wait_done(stream[i], 400000);
  wait_quiet();

  $display("  %0d misses in the stream, which ended in cycle %0d", stream.size(), stream_end - reset_end);
  foreach (atomic_keys[i]) begin
    key = atomic_keys[i];
    sent = reqs[key].send_cycle;
    latency = reqs[key].done_cycle - sent;
    $display("  atomic %0d sent in cycle %0d, done after %0d cycles, limit %0d", i, sent - reset_end, latency,
             (i + 1) * limit);
    if (reqs[key].retries != 0) fail($sformatf("atomic %0d was retried, so the test did not apply", i));
    if (latency > (i + 1) * limit)
      fail($sformatf("atomic %0d took %0d cycles behind the stream of misses, limit %0d", i, latency,
                     (i + 1) * limit));
  end

  // completions in the order of the fills' last read beats
  foreach (lines[i]) begin
    if (!bounds_rlast.exists(lines[i])) begin
      fail($sformatf("atomic %0d read no memory", i));
      continue;
    end
    place = order.size();
    while (place > 0 && bounds_rlast[lines[order[place-1]]] > bounds_rlast[lines[i]]) place--;
    order.insert(place, i);
  end
  for (int n = 1; n < order.size(); n++)
    if (reqs[atomic_keys[order[n]]].done_cycle < reqs[atomic_keys[order[n-1]]].done_cycle)
      fail($sformatf("atomic %0d, whose fill data came in cycle %0d, completed before atomic %0d, whose data came in cycle %0d",
                     order[n], bounds_rlast[lines[order[n]]] - reset_end, order[n-1],
                     bounds_rlast[lines[order[n-1]]] - reset_end));
endtask

// FLUSH
// The flush bound is checked step by step. The testbench reads the sequencer's state
// only to split the measured length into its steps. The agent, mesh and memory times
// in the formulas are the worst ones seen at the ports during the flush, each within
// the stated assumption, so the margin left is the design's own.
localparam int FLUSH_OWNED = 48;  // dirty owners, one recall and write-back each
localparam int FLUSH_SHARED = 16;  // one to NUM_PTRS sharers, SnpInv to each
localparam int FLUSH_COUNTED = 4;  // NUM_PTRS+1 sharers, a broadcast each
localparam int FLUSH_HELD = 4;  // requests of the agent that holds its CreditGrants

// design constants of the flush terms, in cycles
localparam int FLUSH_KS = 10;  // a victim's own steps around its snoops: job, summary, free
localparam int FLUSH_KW = 8;  // and around its write: request, W beats, B to free
localparam int FLUSH_KH = 16;  // a home-owned victim's own steps around the copy
localparam int FLUSH_JC = 8;  // copy and release job of the far-atomic engine
localparam int FLUSH_LW = 12;  // one walk op per entry: issue, pass, result, rewind
localparam int FLUSH_SETTLE = 8;  // the sequencer's sampling in a state change

bit fb_on;
longint fb_snp_sent[longint];  // by {agent, htxn}
int fb_walk_snoops[longint];  // snoops per line sent in the walk and finish
longint fb_credit_due[$];  // snoop flits whose credit is still out
longint fb_aw_ids[$];
longint fb_wlast[int];
longint fb_ts, fb_tc, fb_tm, fb_tw;
longint fb_since[3];  // AR, AW, W valid waiting since
longint fb_snp_line[longint];  // line of each outstanding snoop, by {agent, htxn}
longint fb_line_ts[longint];  // per victim line: latest answer after its snoop
longint fb_line_tm[longint];  // per victim line: ready waits of its write
longint fb_line_tw[longint];  // per victim line: last W beat to B
longint fb_engine_lines[$];  // lines written back while the engine emptied the home buffer
longint fb_aw_lines[$];  // writes whose W beats are still to come
longint fb_b_line[int][$];  // writes waiting for B, by AXI ID
longint fb_w_line;
longint fb_snp_starved;  // walk cycles in which the home held no snoop credit
longint fb_walk_evicts;
longint fb_drain_last;
longint fb_last_event;  // last answer, data or memory response at the ports
longint fb_state_cycle[5];  // first cycle of each sequencer state
int fb_state;

function automatic longint fb_snoop_key(int agent, int htxn);
  return longint'(agent) * 4096 + htxn;
endfunction

always @(posedge clk)
  if (!rst && fb_on) begin : flush_monitor
    longint key, line, waited;
    // sequencer steps
    if (int'(dut.u_ras.u_seq.state_reg) != fb_state) begin
      fb_state = int'(dut.u_ras.u_seq.state_reg);
      fb_state_cycle[fb_state] = now;
      if (fb_state == 2) fb_drain_last = fb_last_event;
    end

    // snoops out, answers in
    if ((fb_state == 3 || fb_state == 4) && home_credits[IN_SNP] == 0) fb_snp_starved++;
    if (fb_state == 3 && s_req_valid && s_req_flit[REQ_OP_LSB+:REQ_OP_W] == REQ_EVICT) fb_walk_evicts++;
    if (m_snp_valid) begin
      key = fb_snoop_key(int'(m_snp_flit[SNP_TGT_LSB+:AGENT_W]), int'(m_snp_flit[SNP_HTXN_LSB+:TRK_W]));
      fb_snp_sent[key] = now;
      fb_snp_line[key] = longint'(m_snp_flit[SNP_LINE_LSB+:LINE_W]);
      fb_credit_due.push_back(now);
      if (fb_state == 3 || fb_state == 4) fb_walk_snoops[longint'(m_snp_flit[SNP_LINE_LSB+:LINE_W])]++;
    end
    if (m_snp_credit && fb_credit_due.size() > 0) fb_tc = max_long(fb_tc, now - fb_credit_due.pop_front());
    if (s_rsp_valid) begin
      fb_last_event = now;
      if (s_rsp_flit[RSPI_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP)
        fb_answer(fb_snoop_key(int'(s_rsp_flit[RSPI_SRC_LSB+:AGENT_W]), int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W])));
    end
    if (s_dat_valid) begin
      fb_last_event = now;
      if (s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP && s_dat_flit[DATI_BEAT_LSB])
        fb_answer(fb_snoop_key(int'(s_dat_flit[DATI_SRC_LSB+:AGENT_W]), int'(s_dat_flit[DATI_HTXN_LSB+:TRK_W])));
    end

    // memory ready waits, write answers
    fb_tm = max_long(fb_tm, fb_wait(0, m_axi_arvalid, m_axi_arready));
    waited = fb_wait(1, m_axi_awvalid, m_axi_awready);
    fb_tm = max_long(fb_tm, waited);
    if (m_axi_awvalid && m_axi_awready) begin
      line = longint'(m_axi_awaddr[ADDR_W-1:OFFSET_W]);
      fb_line_tm[line] = waited;
      fb_aw_lines.push_back(line);
      fb_b_line[int'(m_axi_awid)].push_back(line);
      if (fb_state == 2) fb_engine_lines.push_back(line);
      fb_aw_ids.push_back(longint'(m_axi_awid));
    end
    waited = fb_wait(2, m_axi_wvalid, m_axi_wready);
    fb_tm = max_long(fb_tm, waited);
    if (m_axi_wvalid && m_axi_wready && fb_aw_lines.size() > 0) begin
      fb_line_tm[fb_aw_lines[0]] += waited;
      if (m_axi_wlast) begin
        fb_w_line = fb_aw_lines.pop_front();
        fb_wlast[int'(fb_aw_ids.pop_front())] = now;
      end
    end
    if (m_axi_bvalid && m_axi_bready) begin
      fb_last_event = now;
      if (fb_wlast.exists(int'(m_axi_bid))) fb_tw = max_long(fb_tw, now - fb_wlast[int'(m_axi_bid)]);
      if (fb_b_line.exists(int'(m_axi_bid)) && fb_b_line[int'(m_axi_bid)].size() > 0 && fb_wlast.exists(int'(m_axi_bid)))
        fb_line_tw[fb_b_line[int'(m_axi_bid)].pop_front()] = now - fb_wlast[int'(m_axi_bid)];
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) fb_last_event = now;
  end

function automatic longint max_long(longint a, longint b);
  return a > b ? a : b;
endfunction

function automatic void fb_answer(longint key);
  longint line;
  if (!fb_snp_sent.exists(key)) return;
  line = fb_snp_line[key];
  fb_ts = max_long(fb_ts, now - fb_snp_sent[key]);
  fb_line_ts[line] = max_long(fb_line_ts.exists(line) ? fb_line_ts[line] : 0, now - fb_snp_sent[key]);
  fb_snp_sent.delete(key);
  fb_snp_line.delete(key);
endfunction

// cycles from a valid to its ready, counting the handshake cycle
function automatic longint fb_wait(int channel, logic valid, logic ready);
  longint waited;
  waited = 0;
  if (valid && fb_since[channel] < 0) fb_since[channel] = now;
  if (valid && ready) begin
    waited = now - fb_since[channel] + 1;
    fb_since[channel] = -1;
  end
  return waited;
endfunction

function automatic void fb_reset();
  fb_snp_sent.delete();
  fb_snp_line.delete();
  fb_line_ts.delete();
  fb_line_tm.delete();
  fb_line_tw.delete();
  fb_engine_lines.delete();
  fb_snp_starved = 0;
  fb_walk_evicts = 0;
  fb_aw_lines.delete();
  fb_b_line.delete();
  fb_walk_snoops.delete();
  fb_credit_due.delete();
  fb_aw_ids.delete();
  fb_wlast.delete();
  fb_ts = 0;
  fb_tc = 0;
  fb_tm = 0;
  fb_tw = 0;
  foreach (fb_since[i]) fb_since[i] = -1;
  fb_drain_last = -1;
  fb_last_event = now;
  foreach (fb_state_cycle[i]) fb_state_cycle[i] = -1;
  fb_state = 0;
endfunction

// one victim of the walk, and one home-owned victim, with the agent and memory times
// seen for its own line
function automatic longint fb_of(longint times[longint], longint line);
  return times.exists(line) ? times[line] : 0;
endfunction

function automatic longint flush_ve(longint line);
  longint n, write;
  n = fb_walk_snoops.exists(line) ? fb_walk_snoops[line] : 0;
  write = fb_line_tw.exists(line) ? FLUSH_KW + fb_line_tm[line] + fb_line_tw[line] : 0;
  return FLUSH_KS + 2 * n + fb_snp_starved + fb_of(fb_line_ts, line) + write;
endfunction

function automatic longint flush_vh(longint line);
  return FLUSH_KH + FLUSH_JC + fb_of(fb_line_tm, line) + fb_of(fb_line_tw, line);
endfunction

// pass of an op while only the victim trackers and Evicts compete for D0
function automatic longint flush_pass();
  return 2 * 2 + 8;
endfunction

task automatic test_flush_bound();
  longint owned[$];
  longint shared[$];
  longint walk_lines[$];
  int sharers[$];
  int keys[$];
  int met[$];
  longint sent_at[int];
  longint line;
  int held_agent, agent, key, over, entries, widest;
  longint start, length, spent, limit, worst, worst_limit, stated;
  longint drain, engine, walk, finish, sum_ve, max_ve, sum_vh, max_vh, bound_engine, bound_walk, bound_finish;
  string label;
  label = "flush bound";
  mesh_defaults();
  withhold_rate = 0;
  apb_write(MKH_IRQ_ENABLE, MKH_IRQ_FLUSH_DONE_MASK);

  // a full home buffer, dirty owners, pointer lists and counted entries
  for (int i = 0; i < HOME_BUFFER_LINES; i++) begin
    line = fresh_line();
    amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  end
  for (int i = 0; i < FLUSH_OWNED; i++) begin
    owned.push_back(fresh_line());
    keys.push_back(issue($urandom_range(NUM_CA - 1, 0), REQ_READ_UNIQUE, owned[i]));
  end
  wait_quiet();
  foreach (keys[i]) do_store(reqs[keys[i]].agent, owned[i]);
  keys.delete();
  for (int i = 0; i < FLUSH_SHARED + FLUSH_COUNTED; i++) begin
    shared.push_back(fresh_line());
    make_sharers(shared[i], i < FLUSH_SHARED ? 1 + i % NUM_PTRS : NUM_PTRS + 1, sharers);
  end
  walk_lines = {owned, shared};

  // A burst against a slow memory keeps the trackers busy at START. The held agent's
  // requests come last, so they are retried, and it keeps the grants that reserve
  // trackers for them.
  held_agent = NUM_CA - 1;
  resend_held[held_agent] = 1;
  memory.read_latency = 300;
  for (int i = 0; i < 3 * NUM_TRK; i++) begin
    do agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
    while (agent == held_agent || outstanding[agent] >= RETRIES_PER_CLASS);
    line = fresh_line();
    keys.push_back(issue(agent, agent < NUM_CA ? REQ_READ_SHARED : REQ_READ_ONCE, line, QOS_HIGH));
    if (i % 8 == 7) wait_cycles(1);
  end
  for (int i = 0; i < FLUSH_HELD; i++) keys.push_back(issue(held_agent, REQ_READ_SHARED, fresh_line(), QOS_HIGH));
  start = now;
  while (held_grants.size() < 2 && now - start < 400000 && !test_over) @(negedge clk);
  if (held_grants.size() < 2) begin
    fail($sformatf("%s: the held agent got %0d CreditGrants, 2 needed", label, held_grants.size()));
    return;
  end

  // START while trackers are busy and the held grants reserve trackers. Snoop credits are
  // paired with snoops in order, so none may be owed from before.
  start = now;
  while (owed[IN_SNP] != 0 && now - start < 1000) @(negedge clk);
  fb_reset();
  fb_on = 1'b1;
  watch_flush_start();
  wait_cycles(20);
  for (int i = 0; i < 8; i++) begin
    do agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
    while (agent == held_agent || outstanding[agent] >= RETRIES_PER_CLASS);
    key = issue(agent, agent < NUM_CA ? REQ_READ_SHARED : REQ_READ_ONCE, fresh_line(), QOS_HIGH);
    keys.push_back(key);
    met.push_back(key);
    sent_at[key] = now;
  end
  // one held grant is used during the flush, the others only after DONE
  key = held_grants.pop_front();
  met.push_back(key);
  sent_at[key] = now;
  resend(key);

  stated = flush_bound_stated();
  while (!irq_seen && now - flush_start <= stated && !test_over) @(negedge clk);
  fb_on = 1'b0;
  if (!irq_seen) begin
    fail($sformatf("%s: no FLUSH_DONE after %0d cycles, the stated flush bound", label, now - flush_start));
    return;
  end
  length = irq_rise - flush_start;
  memory.read_latency = 40;

  // the work the flush found, with the burst's misses that completed in the drain
  foreach (keys[i])
    if (reqs[keys[i]].agent < NUM_CA && reqs[keys[i]].phase == RQ_DONE && reqs[keys[i]].done_cycle < fb_state_cycle[2])
      walk_lines.push_back(reqs[keys[i]].line);
  entries = walk_lines.size();
  sum_ve = 0;
  max_ve = 0;
  widest = 0;
  foreach (walk_lines[i]) begin
    if (!fb_walk_snoops.exists(walk_lines[i])) begin
      fail($sformatf("%s: line %h, cached at START, was not snooped in the walk", label, walk_lines[i]));
      continue;
    end
    sum_ve += flush_ve(walk_lines[i]);
    max_ve = max_long(max_ve, flush_ve(walk_lines[i]));
    if (fb_walk_snoops[walk_lines[i]] > widest) widest = fb_walk_snoops[walk_lines[i]];
  end
  if (fb_walk_snoops.size() != entries)
    fail($sformatf("%s: the walk snooped %0d lines, %0d were cached at START", label, fb_walk_snoops.size(), entries));
  if (fb_engine_lines.size() != HOME_BUFFER_LINES)
    fail($sformatf("%s: %0d memory writes while the engine emptied the home buffer, %0d lines were resident", label,
                   fb_engine_lines.size(), HOME_BUFFER_LINES));
  sum_vh = 0;
  max_vh = 0;
  foreach (fb_engine_lines[i]) begin
    sum_vh += flush_vh(fb_engine_lines[i]);
    max_vh = max_long(max_vh, flush_vh(fb_engine_lines[i]));
  end
  if (fb_state_cycle[2] < 0 || fb_state_cycle[3] < 0 || fb_state_cycle[4] < 0)
    fail($sformatf("%s: the sequencer skipped a step", label));

  // each step against its term
  drain = fb_state_cycle[2] - max_long(fb_drain_last, flush_start);
  engine = fb_state_cycle[3] - fb_state_cycle[2];
  walk = fb_state_cycle[4] - fb_state_cycle[3];
  finish = irq_rise - fb_state_cycle[4];
  bound_engine = HOME_BUFFER_LINES * (flush_pass() + 8) + sum_vh / 2 + max_vh + FLUSH_SETTLE;
  bound_walk = NUM_SETS + 2 * fb_walk_evicts + entries * FLUSH_LW + sum_ve / 2 + FLUSH_SETTLE;
  bound_finish = max_ve + FLUSH_SETTLE;
  $display("%s: Ts %0d, Tc %0d, Tm %0d, Tw %0d seen; %0d entries, widest %0d snoops, %0d home buffer lines", label,
           fb_ts, fb_tc, fb_tm, fb_tw, entries, widest, fb_engine_lines.size());
  $display("%s: %0d walk cycles without a snoop credit, %0d Evicts in the walk", label, fb_snp_starved, fb_walk_evicts);
  $display("%s: drain %0d cycles after the last answer, bound %0d", label, drain, 2 * NUM_TRK + 8 + FLUSH_SETTLE);
  $display("%s: home buffer %0d cycles, bound %0d", label, engine, bound_engine);
  $display("%s: walk %0d cycles, bound %0d", label, walk, bound_walk);
  $display("%s: finish %0d cycles, bound %0d", label, finish, bound_finish);
  $display("%s: flush took %0d cycles, %0d after its drain, bound %0d; stated bound %0d", label, length,
           length - (fb_state_cycle[2] - flush_start), bound_engine + bound_walk + bound_finish, stated);
  if (drain > 2 * NUM_TRK + 8 + FLUSH_SETTLE)
    fail($sformatf("%s: drain ended %0d cycles after the last answer", label, drain));
  if (engine > bound_engine) fail($sformatf("%s: home buffer step took %0d cycles, bound %0d", label, engine,
                                            bound_engine));
  if (walk > bound_walk) fail($sformatf("%s: walk took %0d cycles, bound %0d", label, walk, bound_walk));
  if (finish > bound_finish) fail($sformatf("%s: finish took %0d cycles, bound %0d", label, finish, bound_finish));
  if (length > stated) fail($sformatf("%s: flush took %0d cycles, stated bound %0d", label, length, stated));
  if (held_grants.size() == 0) fail($sformatf("%s: no CreditGrant was held through the flush", label));

  // the grants held through the flush still reserve their trackers
  resend_held[held_agent] = 0;
  while (held_grants.size() > 0) resend(held_grants.pop_front());
  foreach (keys[i]) wait_done(keys[i], 400000);
  close_flush_watch(label);
  wait_memory_quiet();
  if (memory.check_memory() != 0) fail($sformatf("%s: memory differs from the model after the flush", label));

  over = 0;
  worst = 0;
  worst_limit = 0;
  foreach (met[i]) begin
    key = met[i];
    if (reqs[key].retries == 0) fail($sformatf("%s: request of agent %0d txn %0d sent during the flush was not retried",
                                              label, reqs[key].agent, reqs[key].txn));
    spent = reqs[key].done_cycle - sent_at[key];
    limit = stated + bound_grant_high(reqs[key].retry_rank) + bound_stated_completion();
    if (spent > worst) begin
      worst = spent;
      worst_limit = limit;
    end
    if (spent > limit) begin
      over++;
      fail($sformatf("%s: request of agent %0d txn %0d took %0d cycles from its send in the flush, bound %0d",
                     label, reqs[key].agent, reqs[key].txn, spent, limit));
    end
  end
  $display("%s: %0d requests met the flush, longest %0d cycles, its bound %0d, %0d over", label, met.size(), worst,
           worst_limit, over);
  apb_write(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK);
  clear_irq_status();
endtask

// the interface's flush bound at the assumptions the testbench keeps, for a full
// directory of broadcast entries
function automatic longint flush_bound_stated();
  longint ts, tc, tm, tw, ve, vh, entries, drain, home, walk;
  ts = bound_ts();
  tc = mesh_tc();
  tm = memory.ready_wait_max + 1;
  tw = memory.b_delay_max + 2 * NUM_TRK + 4;
  ve = FLUSH_KS + 2 * NUM_CA * (tc + 1) + ts + FLUSH_KW + 3 * tm + tw;
  vh = FLUSH_KH + FLUSH_JC + 3 * tm + tw;
  entries = longint'(NUM_SETS) * NUM_WAYS;
  drain = bound_stated_completion() + bound_x() + 2 * NUM_TRK + 8 + FLUSH_SETTLE;
  home = AMO_LINES * (flush_pass() + 8) + (AMO_LINES * vh) / 2 + vh + FLUSH_SETTLE;
  walk = 3 * NUM_SETS + entries * FLUSH_LW + (entries * ve) / 2 + FLUSH_SETTLE;  // Evicts in every other cycle
  return drain + home + walk + ve + FLUSH_SETTLE;
endfunction

// TEST SELECTION
task automatic run_test_bounds(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_amo_replace_order": test_amo_replace_order();
    "top_flush_bound": test_flush_bound();
    default: found = 1'b0;
  endcase
endtask
