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
  fb_reset();
  fb_on = 1'b1;
  fb_starve_always = 1'b1;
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
  fb_on = 1'b0;
  fb_starve_always = 1'b0;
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
  check_fill_rate(lines, atomic_keys, order);
endtask

// FLUSH
// The flush bound is checked step by step, and the testbench reads the sequencer's
// state only to split the measured length into its steps. Here and in the queue and
// lone request checks below, the agent, mesh and memory times in the formulas are
// the ones seen at the ports for each line, each within the stated assumption, so
// the margin left is the design's own.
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
longint fb_htxn_line[int];  // line of each tracker's last snoop or CompData
longint fb_req_in[int];  // request flit in, by request key
longint fb_reply_out[int];  // last CompData beat out, by request key
longint fb_cd_out[int];  // last CompData beat out, by tracker
longint fb_line_ta[longint];  // per line: CompData out to CompAck in
longint fb_line_acked[longint];  // per line: CompAck in
longint fb_line_answered[longint];  // per line: first snoop answer in
longint fb_line_ar[longint];  // per line: AR handshake
longint fb_line_arwait[longint];
longint fb_line_tr[longint];  // per line: AR handshake to the last R beat
longint fb_ar_id_line[int];
int fb_victim_snoops[longint];  // snoops of victim trackers per line
int fb_line_snoop_count[longint];
longint fb_victim_first[longint];  // first snoop of the victim of a line
longint fb_victim_ts[longint];  // per line: latest answer to a victim snoop
longint fb_snp_starved;  // walk cycles in which the home held no snoop credit
bit fb_starve_always;  // count them outside a flush too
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
    // A netlist keeps no sequencer state, so top_flush_bound runs at RTL only.
`ifndef GATE_LEVEL
    if (int'(dut.u_ras.u_seq.state_reg) != fb_state) begin
      fb_state = int'(dut.u_ras.u_seq.state_reg);
      fb_state_cycle[fb_state] = now;
      if (fb_state == 2) fb_drain_last = fb_last_event;
    end
`endif

    // snoops out, answers in
    if ((fb_state == 3 || fb_state == 4 || fb_starve_always) && home_credits[IN_SNP] == 0) fb_snp_starved++;
    if (fb_state == 3 && s_req_valid && s_req_flit[REQ_OP_LSB+:REQ_OP_W] == REQ_EVICT) fb_walk_evicts++;
    if (m_snp_valid) begin
      key = fb_snoop_key(int'(m_snp_flit[SNP_TGT_LSB+:AGENT_W]), int'(m_snp_flit[SNP_HTXN_LSB+:TRK_W]));
      fb_snp_sent[key] = now;
      fb_snp_line[key] = longint'(m_snp_flit[SNP_LINE_LSB+:LINE_W]);
      line = longint'(m_snp_flit[SNP_LINE_LSB+:LINE_W]);
      fb_htxn_line[int'(m_snp_flit[SNP_HTXN_LSB+:TRK_W])] = line;
      fb_line_snoop_count[line]++;
      if (int'(m_snp_flit[SNP_HTXN_LSB+:TRK_W]) >= NUM_TRK - 2) begin
        fb_victim_snoops[line]++;
        if (!fb_victim_first.exists(line)) fb_victim_first[line] = now;
      end
      fb_credit_due.push_back(now);
      if (fb_state == 3 || fb_state == 4) fb_walk_snoops[longint'(m_snp_flit[SNP_LINE_LSB+:LINE_W])]++;
    end
    if (m_snp_credit && fb_credit_due.size() > 0) fb_tc = max_long(fb_tc, now - fb_credit_due.pop_front());
    if (s_req_valid) fb_req_in[req_key(int'(s_req_flit[REQ_SRC_LSB+:AGENT_W]), int'(s_req_flit[REQ_TXN_LSB+:TXN_W]))] = now;
    if (m_dat_valid && m_dat_flit[DATO_BEAT_LSB]) begin
      key = req_key(int'(m_dat_flit[DATO_TGT_LSB+:AGENT_W]), int'(m_dat_flit[DATO_TXN_LSB+:TXN_W]));
      fb_reply_out[int'(key)] = now;
      if (reqs.exists(int'(key))) begin
        fb_cd_out[int'(m_dat_flit[DATO_HTXN_LSB+:TRK_W])] = now;
        fb_htxn_line[int'(m_dat_flit[DATO_HTXN_LSB+:TRK_W])] = reqs[int'(key)].line;
      end
    end
    if (s_rsp_valid && s_rsp_flit[RSPI_OP_LSB+:RSPI_OP_W] == RSPI_COMP_ACK &&
        fb_htxn_line.exists(int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W]))) begin
      line = fb_htxn_line[int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W])];
      fb_line_acked[line] = now;
      if (fb_cd_out.exists(int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W])))
        fb_line_ta[line] = now - fb_cd_out[int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W])];
    end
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
    waited = fb_wait(0, m_axi_arvalid, m_axi_arready);
    fb_tm = max_long(fb_tm, waited);
    if (m_axi_arvalid && m_axi_arready) begin
      line = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
      fb_line_arwait[line] = waited;
      fb_line_ar[line] = now;
      fb_ar_id_line[int'(m_axi_arid)] = line;
    end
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
        void'(fb_aw_lines.pop_front());
        fb_wlast[int'(fb_aw_ids.pop_front())] = now;
      end
    end
    if (m_axi_bvalid && m_axi_bready) begin
      fb_last_event = now;
      if (fb_wlast.exists(int'(m_axi_bid))) fb_tw = max_long(fb_tw, now - fb_wlast[int'(m_axi_bid)]);
      if (fb_b_line.exists(int'(m_axi_bid)) && fb_b_line[int'(m_axi_bid)].size() > 0 && fb_wlast.exists(int'(m_axi_bid)))
        fb_line_tw[fb_b_line[int'(m_axi_bid)].pop_front()] = now - fb_wlast[int'(m_axi_bid)];
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
      fb_last_event = now;
      if (fb_ar_id_line.exists(int'(m_axi_rid))) begin
        line = fb_ar_id_line[int'(m_axi_rid)];
        if (fb_line_ar.exists(line)) fb_line_tr[line] = now - fb_line_ar[line];
      end
    end
  end

function automatic longint max_long(longint a, longint b);
  return a > b ? a : b;
endfunction

function automatic void fb_answer(longint key);
  longint line;
  if (!fb_snp_sent.exists(key)) return;
  line = fb_snp_line[key];
  if (!fb_line_answered.exists(line)) fb_line_answered[line] = now;
  fb_ts = max_long(fb_ts, now - fb_snp_sent[key]);
  fb_line_ts[line] = max_long(fb_line_ts.exists(line) ? fb_line_ts[line] : 0, now - fb_snp_sent[key]);
  if (key % 4096 >= NUM_TRK - 2)
    fb_victim_ts[line] = max_long(fb_victim_ts.exists(line) ? fb_victim_ts[line] : 0, now - fb_snp_sent[key]);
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
  fb_htxn_line.delete();
  fb_req_in.delete();
  fb_reply_out.delete();
  fb_cd_out.delete();
  fb_line_ta.delete();
  fb_line_acked.delete();
  fb_line_answered.delete();
  fb_line_ar.delete();
  fb_line_arwait.delete();
  fb_line_tr.delete();
  fb_ar_id_line.delete();
  fb_victim_snoops.delete();
  fb_line_snoop_count.delete();
  fb_victim_first.delete();
  fb_victim_ts.delete();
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

// Home buffer step: one replacement at a time, each a pass and a hold, and a victim
// tracker for each, one of the two freed by the replacement two before it.
function automatic longint flush_engine_end(longint start);
  longint made[$];
  longint made_at, done;
  done = start;
  foreach (fb_engine_lines[k]) begin
    made_at = start + flush_pass() + 2;
    if (k >= 1) made_at = max_long(made_at, made[k-1] + flush_pass() + 9);
    if (k >= 2) made_at = max_long(made_at, made[k-2] + flush_vh(fb_engine_lines[k-2]) + 8 + flush_pass() + 2);
    made.push_back(made_at);
    done = max_long(done, made_at + flush_vh(fb_engine_lines[k]));
  end
  return done + FLUSH_SETTLE;
endfunction

// Walk: one op per set and cycle, a rewind for each valid entry, and a victim tracker
// for each entry, one of the two freed by the entry two before it. last_free is when
// the last victim frees.
function automatic longint flush_walk_end(longint lines[$], longint start, output longint last_free);
  longint order[$];
  longint made[$];
  longint made_at, walk_end;
  int place, set, last_set;
  foreach (lines[i]) begin
    if (!fb_victim_first.exists(lines[i])) continue;
    place = order.size();
    while (place > 0 && fb_victim_first[order[place-1]] > fb_victim_first[lines[i]]) place--;
    order.insert(place, lines[i]);
  end
  last_set = 0;
  last_free = start;
  foreach (order[k]) begin
    set = line_set(order[k]);
    made_at = start + 2 * fb_walk_evicts + set + FLUSH_LW / 2;
    if (k >= 1) made_at = max_long(made_at, made[k-1] + (set > last_set ? set - last_set : 0) + FLUSH_LW / 2);
    if (k >= 2) made_at = max_long(made_at, made[k-2] + flush_ve(order[k-2]) + FLUSH_LW);
    made.push_back(made_at);
    last_free = max_long(last_free, made_at + flush_ve(order[k]));
    last_set = set;
  end
  walk_end = order.size() > 0 ? made[$] + (NUM_SETS - 1 - last_set) : start + 2 * fb_walk_evicts + NUM_SETS;
  return walk_end + 8 + FLUSH_SETTLE;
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
  int held_agent, agent, key, over, entries, widest, retries_before;
  longint start, length, spent, limit, worst, worst_limit, stated;
  longint drain, engine, walk, finish, bound_engine, bound_walk, bound_finish, last_free;
  string label;
  label = "flush bound";
`ifdef GATE_LEVEL
  fail("the flush bound test reads the sequencer's state, which a netlist does not keep");
`endif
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
  retries_before = retries_seen;
  for (int i = 0; i < 3 * NUM_TRK; i++) begin
    do agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
    while (agent == held_agent || outstanding[agent] >= RETRIES_PER_CLASS);
    line = fresh_line();
    keys.push_back(issue(agent, agent < NUM_CA ? REQ_READ_SHARED : REQ_READ_ONCE, line, QOS_HIGH));
    if (i % 8 == 7) wait_cycles(1);
  end
  // The held agent sends once the home has refused a request. Its requests then meet
  // pending retries and are refused too, whatever the timing of the burst.
  start = now;
  while (retries_seen == retries_before && now - start < 20000 && !test_over) @(negedge clk);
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
  widest = 0;
  foreach (walk_lines[i]) begin
    if (!fb_walk_snoops.exists(walk_lines[i])) begin
      fail($sformatf("%s: line %h, cached at START, was not snooped in the walk", label, walk_lines[i]));
      continue;
    end
    if (fb_walk_snoops[walk_lines[i]] > widest) widest = fb_walk_snoops[walk_lines[i]];
  end
  if (fb_walk_snoops.size() != entries)
    fail($sformatf("%s: the walk snooped %0d lines, %0d were cached at START", label, fb_walk_snoops.size(), entries));
  if (fb_engine_lines.size() != HOME_BUFFER_LINES)
    fail($sformatf("%s: %0d memory writes while the engine emptied the home buffer, %0d lines were resident", label,
                   fb_engine_lines.size(), HOME_BUFFER_LINES));
  if (fb_state_cycle[2] < 0 || fb_state_cycle[3] < 0 || fb_state_cycle[4] < 0)
    fail($sformatf("%s: the sequencer skipped a step", label));

  // each step against its term
  drain = fb_state_cycle[2] - max_long(fb_drain_last, flush_start);
  engine = fb_state_cycle[3] - fb_state_cycle[2];
  walk = fb_state_cycle[4] - fb_state_cycle[3];
  finish = irq_rise - fb_state_cycle[4];
  bound_engine = flush_engine_end(fb_state_cycle[2]) - fb_state_cycle[2];
  bound_walk = flush_walk_end(walk_lines, fb_state_cycle[3], last_free) - fb_state_cycle[3];
  bound_finish = max_long(fb_state_cycle[4], last_free) + FLUSH_SETTLE - fb_state_cycle[4];
  $display("%s: Ts %0d, Tc %0d, Tm %0d, Tw %0d seen; %0d entries, widest %0d snoops, %0d home buffer lines", label,
           fb_ts, fb_tc, fb_tm, fb_tw, entries, widest, fb_engine_lines.size());
  $display("%s: %0d walk cycles without a snoop credit, %0d Evicts in the walk", label, fb_snp_starved, fb_walk_evicts);
  $display("%s: drain %0d cycles after the last answer, bound %0d", label, drain, 2 * NUM_TRK + 8 + FLUSH_SETTLE);
  $display("%s: home buffer %0d cycles, bound %0d", label, engine, bound_engine);
  $display("%s: walk %0d cycles, bound %0d", label, walk, bound_walk);
  $display("%s: finish %0d cycles, bound %0d", label, finish, bound_finish);
  $display("%s: flush took %0d cycles, %0d after its drain; stated bound %0d", label, length,
           length - (fb_state_cycle[2] - flush_start), stated);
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
    limit = stated + bound_grant_high(reqs[key].retry_rank) + bound_request(0);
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
  drain = bound_request(0) + bound_x() + 2 * NUM_TRK + 8 + FLUSH_SETTLE;
  home = AMO_LINES * (flush_pass() + 9) + (AMO_LINES * (vh + flush_pass() + 10)) / 2 + vh + flush_pass() + 10 +
      FLUSH_SETTLE;
  walk = 3 * NUM_SETS + entries * FLUSH_LW + (entries * ve) / 2 + 8 + FLUSH_SETTLE;  // Evicts in every other cycle
  return drain + home + walk + ve + FLUSH_SETTLE;
endfunction

// MISSES ON A HELD SET
// Every way of a set is held by a forward whose answer is slow, and a stream of misses
// to new lines of the set follows. Each miss waits in the set's queue, so the misses
// must read memory in the order in which the home accepted them, each within its place
// in the queue, and every request must complete within the completion bound. Once the
// holders are done, the queue must pass its misses at the rate that its ways and the
// victim trackers allow.
longint corner_ar[longint];
bit corner_ar_on;

always @(posedge clk)
  if (!rst && corner_ar_on && m_axi_arvalid && !corner_ar.exists(longint'(m_axi_araddr[ADDR_W-1:OFFSET_W])))
    corner_ar[longint'(m_axi_araddr[ADDR_W-1:OFFSET_W])] = now - 1;

task automatic test_busy_set_bound();
  longint filled[$];
  int owners[$];
  longint misses[$];
  int miss_keys[$];
  int holder_keys[$];
  int set, base, key;
  longint worst, limit;
  int over;
  int order[$];
  int late;

  mesh_quiet_knobs();
  fb_reset();
  fb_on = 1'b1;
  fb_starve_always = 1'b1;
  set = $urandom_range(NUM_SETS - 1, 0);
  fill_set(set, NUM_WAYS, filled, owners);

  // hold every way with a forward answered late
  answer_delay = 800;
  foreach (filled[i]) begin
    base = snoops_of(filled[i]);
    holder_keys.push_back(issue(other_agent(owners[i]), REQ_READ_SHARED, filled[i]));
    wait_snoops(filled[i], base + 1);
  end
  wait_cycles(2);
  answer_delay = 0;

  corner_ar.delete();
  corner_ar_on = 1;
  for (int i = 0; i < 20 * NUM_WAYS; i++) begin
    misses.push_back(line_in_set(set));
    miss_keys.push_back(issue(i % NUM_CA, REQ_READ_SHARED, misses[i]));
    wait_cycles(2);
  end
  foreach (miss_keys[i]) wait_done(miss_keys[i], 400000);
  wait_quiet();
  corner_ar_on = 0;
  fb_on = 1'b0;
  fb_starve_always = 1'b0;
  check_queue_rate(holder_keys, misses, miss_keys);

  // ways go to the misses in the order of acceptance, the send of the copy that was not retried
  foreach (misses[i]) begin
    int place;
    if (!corner_ar.exists(misses[i])) fail($sformatf("miss %0d read no memory", i));
    place = order.size();
    while (place > 0 && reqs[miss_keys[order[place-1]]].send_cycle > reqs[miss_keys[i]].send_cycle) place--;
    order.insert(place, i);
  end
  late = 0;
  for (int n = 1; n < order.size(); n++)
    if (corner_ar.exists(misses[order[n]]) && corner_ar.exists(misses[order[n-1]]) &&
        corner_ar[misses[order[n]]] < corner_ar[misses[order[n-1]]]) begin
      if (late < 5)
        $display("  miss accepted in cycle %0d read memory in cycle %0d, before the one accepted in cycle %0d at %0d",
                 reqs[miss_keys[order[n]]].send_cycle - reset_end, corner_ar[misses[order[n]]] - reset_end,
                 reqs[miss_keys[order[n-1]]].send_cycle - reset_end, corner_ar[misses[order[n-1]]] - reset_end);
      late++;
    end
  if (late) fail($sformatf("%0d misses took a way of the held set ahead of an older waiting miss", late));

  // the n-th miss to wait has at most n waiting ahead of it
  foreach (order[n]) begin
    key = miss_keys[order[n]];
    limit = (n + 1) * bound_queue_head() + 2 * NUM_TRK + 8;
    if (corner_ar.exists(misses[order[n]]) && corner_ar[misses[order[n]]] - reqs[key].send_cycle > limit)
      fail($sformatf("miss %0d of the queue read memory %0d cycles after it was accepted, bound %0d", n,
                     corner_ar[misses[order[n]]] - reqs[key].send_cycle, limit));
  end

  worst = 0;
  over = 0;
  foreach (miss_keys[i]) begin
    key = miss_keys[i];
    limit = bound_request(reqs[key].retries);
    if (reqs[key].done_cycle - reqs[key].first_send > worst) worst = reqs[key].done_cycle - reqs[key].first_send;
    if (reqs[key].done_cycle - reqs[key].first_send > limit) over++;
  end
  $display("misses %0d, longest %0d cycles, bound without retries %0d", miss_keys.size(), worst, bound_request(0));
  if (over) fail($sformatf("%0d misses exceeded the completion bound", over));
endtask


// Once the holders are done, the queue's k-th acceptance is bounded by the latest of
// four events: its request's arrival, the acceptance before it, the end of the victim
// that took the acceptance two before it (two victim trackers), and the release of
// the way taken NUM_WAYS acceptances before it, each followed by the design's own
// latency. Each
// victim and each way hold takes the agent and memory times seen for its own lines.
localparam int QUEUE_L1 = 8;  // next head after an acceptance
localparam int QUEUE_L2 = 10;  // freed victim tracker to the reserved head's acceptance
localparam int QUEUE_L3 = 10;  // released way to the head's acceptance
localparam int QUEUE_DAR = 4;  // acceptance to AR valid
localparam int QUEUE_ARRIVE = 4;  // request flit to acceptance, with a way and a victim tracker free
localparam int QUEUE_KH = 12;  // a miss's own steps around its read and CompAck

function automatic longint queue_hold(longint line);
  return QUEUE_KH + fb_of(fb_line_arwait, line) + fb_of(fb_line_tr, line) + fb_of(fb_line_ta, line);
endfunction

// the victim that a miss displaced, with no write since the holders are clean
function automatic longint queue_victim(longint line);
  return FLUSH_KS + 2 * fb_of_int(fb_victim_snoops, line) + fb_snp_starved + fb_of(fb_victim_ts, line);
endfunction

function automatic longint fb_of_int(int counts[longint], longint line);
  return counts.exists(line) ? counts[line] : 0;
endfunction

task automatic check_queue_rate(int holder_keys[$], longint misses[$], int miss_keys[$]);
  longint start, read_order[$], victims[$], victim_at[$], accept[$];
  longint due, slack, worst_slack, worst_at, worst_due, done, released[$];
  int place, over;
  int key_of[longint];

  // each holder done, with its CompAck and its owner's answer in, in order
  foreach (holder_keys[i]) begin
    if (!fb_line_acked.exists(reqs[holder_keys[i]].line)) begin
      fail($sformatf("held set: no CompAck seen for holder %0d", i));
      return;
    end
    done = max_long(fb_line_acked[reqs[holder_keys[i]].line], fb_of(fb_line_answered, reqs[holder_keys[i]].line));
    place = released.size();
    while (place > 0 && released[place-1] > done) place--;
    released.insert(place, done);
  end
  start = released[0];

  // misses in the order of their reads, victims in the order of their first snoop
  foreach (misses[i]) key_of[misses[i]] = miss_keys[i];
  foreach (misses[i]) begin
    if (!fb_line_ar.exists(misses[i])) continue;
    place = read_order.size();
    while (place > 0 && fb_line_ar[read_order[place-1]] > fb_line_ar[misses[i]]) place--;
    read_order.insert(place, misses[i]);
  end
  foreach (fb_victim_first[line]) begin
    place = victim_at.size();
    while (place > 0 && victim_at[place-1] > fb_victim_first[line]) place--;
    victim_at.insert(place, fb_victim_first[line]);
    victims.insert(place, line);
  end
  if (victims.size() != read_order.size())
    fail($sformatf("held set: %0d misses read memory and %0d victims snooped, one each expected", read_order.size(),
                   victims.size()));

  over = 0;
  worst_slack = -1;
  foreach (read_order[k]) begin
    due = released[k < released.size() ? k : released.size() - 1] + QUEUE_L3;
    if (k >= NUM_WAYS) due = accept[k-NUM_WAYS] + queue_hold(read_order[k-NUM_WAYS]) + QUEUE_L3;
    if (k >= 1) due = max_long(due, accept[k-1] + QUEUE_L1);
    if (fb_req_in.exists(key_of[read_order[k]])) due = max_long(due, fb_req_in[key_of[read_order[k]]] + QUEUE_ARRIVE);
    if (k >= 2 && k - 2 < victims.size()) due = max_long(due, accept[k-2] + queue_victim(victims[k-2]) + QUEUE_L2);
    accept.push_back(due);
    due += QUEUE_DAR + fb_of(fb_line_arwait, read_order[k]);
    slack = due - fb_line_ar[read_order[k]];
    if (k == 0 || slack < worst_slack) begin
      worst_slack = slack;
      worst_at = fb_line_ar[read_order[k]] - start;
      worst_due = due - start;
    end
    if (slack < 0) begin
      over++;
      if (over <= 5)
        $display("  miss %0d of the queue read memory %0d cycles after the first holder was done, %0d past its bound", k,
                 fb_line_ar[read_order[k]] - start, -slack);
    end
  end
  $display("held set: %0d misses, last read %0d cycles after the first holder was done, bound %0d; closest %0d of %0d",
           read_order.size(), fb_line_ar[read_order[$]] - start, accept[$] + QUEUE_DAR - start, worst_at, worst_due);
  $display("held set: %0d cycles without a snoop credit", fb_snp_starved);
  if (over) fail($sformatf("held set: %0d misses read memory later than the queue's rate allows", over));
endtask

// FILL QUEUE RATE
// Fills wait in the order of their data. Each one needs a replacement, which waits in
// the victim trackers' queue behind at most one lookup per set of the stream, and the
// two trackers each free one victim within the longest victim life seen.
localparam int FILL_KD = 4;  // last R beat to the fill waiting for a line
localparam int FILL_KF = 24;  // line taken to the result at the agent: fill job, issue, ALU, reply

task automatic check_fill_rate(longint lines[$], int keys[$], int order[$]);
  longint pass, life, longest, turn, due, prev, spent, worst_spent, worst_due;
  int over, n;
  pass = 2 * NUM_TRK + 8;
  longest = 0;
  foreach (fb_victim_first[line]) longest = max_long(longest, queue_victim(line));
  foreach (fb_line_tw[line]) if (!fb_victim_first.exists(line)) longest = max_long(longest, flush_vh(line));
  turn = 2 * pass + 8 + ((ORDER_SETS + 2) / 2) * (longest + QUEUE_L2) + FLUSH_KH + FLUSH_JC + FILL_KF;
  prev = 0;
  over = 0;
  worst_spent = 0;
  worst_due = 0;
  foreach (order[k]) begin
    n = order[k];
    due = max_long(bounds_rlast[lines[n]] + FILL_KD, prev) + turn;
    prev = reqs[keys[n]].done_cycle;
    spent = reqs[keys[n]].done_cycle - reqs[keys[n]].send_cycle;
    if (spent * (due - reqs[keys[n]].send_cycle + 1) >= worst_spent * (worst_due + 1) || k == 0) begin
      worst_spent = spent;
      worst_due = due - reqs[keys[n]].send_cycle;
    end
    $display("  fill %0d (atomic %0d): done %0d cycles after its send, bound %0d", k, n, spent,
             due - reqs[keys[n]].send_cycle);
    if (reqs[keys[n]].done_cycle > due) over++;
  end
  $display("fill queue: longest victim %0d cycles, %0d per fill ahead; closest %0d of %0d", longest, turn, worst_spent,
           worst_due);
  if (over) fail($sformatf("%0d atomics completed later than the fill queue's rate allows", over));
endtask

// LONE REQUESTS
// One request at a time on a quiet fabric, against the completion bound of a request
// alone in the slice: the longer of its memory read and its snoops, each with the
// design's own latency around the agent and memory times seen for its line.
localparam int LONE_KAR = 8;  // request flit to ARVALID, the unloaded latency target
localparam int LONE_KR = 8;  // last R beat to the last CompData beat
localparam int LONE_KS = 8;  // request flit to the first snoop
localparam int LONE_KSR = 12;  // last snoop answer to the last CompData beat
localparam int LONE_ROUNDS = 6;

function automatic longint lone_bound(longint line);
  longint read_path, snoop_path;
  read_path = 0;
  snoop_path = 0;
  if (fb_line_ar.exists(line)) read_path = LONE_KAR + fb_line_arwait[line] + fb_of(fb_line_tr, line) + LONE_KR;
  if (fb_line_snoop_count.exists(line))
    snoop_path = LONE_KS + fb_line_snoop_count[line] + fb_snp_starved + fb_of(fb_line_ts, line) + LONE_KSR;
  return max_long(read_path, snoop_path);
endfunction

task automatic test_completion_bound();
  string kinds[5] = '{"ReadShared miss", "ReadOnce miss", "ReadUnique miss", "ReadUnique on a pointer list",
                      "ReadUnique on a counted entry"};
  int sharers[$];
  int key, agent, over;
  longint line, spent, limit, worst[5], worst_limit[5];
  mesh_quiet_knobs();
  over = 0;
  foreach (worst[i]) begin
    worst[i] = 0;
    worst_limit[i] = 0;
  end
  for (int round = 0; round < LONE_ROUNDS; round++)
    for (int kind = 0; kind < 5; kind++) begin
      // a list of two or more sharers needs two pointers
      if (kind == 3 && NUM_PTRS < 2) continue;
      line = fresh_line();
      agent = other_agent(-1);
      if (kind == 3) make_sharers(line, 2 + round % (NUM_PTRS - 1), sharers);
      if (kind == 4) make_sharers(line, NUM_PTRS + 1, sharers);
      if (kind >= 3) agent = other_agent(sharers[0], sharers.size() > 1 ? sharers[1] : -1);
      wait_quiet();
      wait_memory_quiet();
      wait_cycles(20);
      fb_reset();
      fb_on = 1'b1;
      fb_starve_always = 1'b1;
      answer_delay = kind >= 3 && round % 2 == 1 ? 60 : 0;  // every other round the snoops take longer than the read
      key = issue(kind == 1 ? io_agent() : agent, kind == 1 ? REQ_READ_ONCE : kind == 0 ? REQ_READ_SHARED :
                  REQ_READ_UNIQUE, line);
      wait_done(key);
      wait_quiet();
      answer_delay = 0;
      fb_on = 1'b0;
      fb_starve_always = 1'b0;
      if (!fb_req_in.exists(key) || !fb_reply_out.exists(key)) begin
        fail($sformatf("lone %s: request or reply not seen at the ports", kinds[kind]));
        continue;
      end
      spent = fb_reply_out[key] - fb_req_in[key];
      limit = lone_bound(line);
      if (spent * (worst_limit[kind] + 1) >= worst[kind] * (limit + 1)) begin
        worst[kind] = spent;
        worst_limit[kind] = limit;
      end
      if (spent > limit) begin
        over++;
        fail($sformatf("lone %s on line %h: last CompData beat %0d cycles after the request, bound %0d", kinds[kind],
                       line, spent, limit));
      end
    end
  foreach (kinds[i])
    if (i == 3 && NUM_PTRS < 2) $display("lone %s: not run, a list of two sharers needs two pointers", kinds[i]);
    else $display("lone %s: closest %0d cycles of %0d", kinds[i], worst[i], worst_limit[i]);
endtask

// TEST SELECTION
task automatic run_test_bounds(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_amo_replace_order": test_amo_replace_order();
    "top_flush_bound": test_flush_bound();
    "top_busy_set_bound": test_busy_set_bound();
    "top_completion_bound": test_completion_bound();
    default: found = 1'b0;
  endcase
endtask
