// Directed tests from the coarse cases of the protocol model.

// SHARED STEPS
// Victim snoop set of an overflowed entry with no requester to leave out
function automatic void victim_set(bit coarse, bit [63:0] groups, output int list[$]);
  expected_set(coarse, groups, -1, list);
endfunction

// Fills the other ways of the line's set, then misses once more in it, so the line is
// victimized. Unlike fill_after it does not wait for the mesh to empty, because a held Comp
// must stay held. Returns the first cycle of the miss.
task automatic victimize(longint line, int requester, output longint from, output longint filled[$],
                         input int left_out = -1);
  /*verilator no_inline_task*/
  int key;
  filled.delete();
  for (int w = 1; w < NUM_WAYS; w++) begin
    filled.push_back(line_in_set(line_set(line)));
    run(other_agent(requester, left_out), REQ_READ_UNIQUE, filled[w-1], key);
  end
  wait_cycles(20);
  from = now;
  key = issue(requester, REQ_READ_SHARED, line_in_set(line_set(line)));
  wait_done(key);
  expect_data(key, LST_E, 0, "miss that victimizes the line");
endtask

// settle_line without its wait for every request, for a WriteBack kept waiting on purpose
task automatic settle_snoops(longint line);
  /*verilator no_inline_task*/
  int count, still;
  still = 0;
  while (still < 64 && !test_over) begin
    count = snoops_of(line);
    @(negedge clk);
    still = snoops_of(line) == count ? still + 1 : 0;
  end
endtask

function automatic longint first_snoop_to(longint line, int agent, longint from);
  foreach (snoop_trace[i])
    if (snoop_trace[i].line == line && snoop_trace[i].tgt == agent && snoop_trace[i].stamp >= from)
      return snoop_trace[i].stamp;
  return -1;
endfunction

// the line has no entry and memory holds the latest data
task automatic read_back(longint line, int used[$], string label);
  int reader, key;
  reader = agent_outside(used);
  run(reader, REQ_READ_SHARED, line, key);
  expect_data(key, LST_E, 0, {label, ", read back"});
  if (reqs[key].snoops != 0) fail($sformatf("%s, read back: %0d snoops of a line without an entry", label,
                                            reqs[key].snoops));
  do_load(reader, line);
endtask

// two agents of one group and one of another
function automatic void pick_model_agents(output int a, output int b, output int c);
  int g;
  g = $urandom_range(groups_used - 1, 0);
  if ((1 << group_shift) < 2 || groups_used < 2) begin
    fail($sformatf("groups of %0d agents, %0d used, cannot hold the case", 1 << group_shift, groups_used));
    a = 0;
    b = 1;
    c = 2;
    return;
  end
  a = pick_in_group(g, no_agents);
  b = pick_in_group(g, {a});
  while (a < 0 || b < 0) begin
    g = (g + 1) % groups_used;
    a = pick_in_group(g, no_agents);
    b = pick_in_group(g, {a});
  end
  c = pick_clear(groups_of({a}), {a, b});
endfunction

// SNPINV TO AN AGENT EVICTING FROM E
task automatic evicting_e_round(bit mode);
  /*verilator no_inline_task*/
  longint line, from, snooped;
  longint filled[$];
  int sharers[$];
  int expected[$];
  int seen[$];
  int more[$];
  bit [63:0] groups;
  int a, b, c, key, key_evict, kinds, miss_agent;
  string label;
  label = $sformatf("mode %0d, evicting E", mode);
  write_overflow_mode(mode);
  pick_model_agents(a, b, c);
  line = fresh_line();

  // A owns the line and evicts, its Comp held in the mesh
  run(a, REQ_READ_SHARED, line, key);
  expect_data(key, LST_E, 0, {label, ", A's miss"});
  delay_min[IN_RSP] = 4000;
  delay_max[IN_RSP] = 4000;
  key_evict = issue(a, REQ_EVICT, line);
  wait_cycles(40);

  // The home has taken the Evict once B's miss finds no entry. A's copy is then gone,
  // and the testbench's owner check would take a SnpInv to A's E copy for a fault.
  run(b, REQ_READ_SHARED, line, key);
  expect_data(key, LST_E, 0, {label, ", B's miss after A's Evict"});
  if (reqs[key].snoops != 0) fail($sformatf("%s: B's miss snooped %0d agents", label, reqs[key].snoops));
  if (reqs[key_evict].phase == RQ_DONE) fail($sformatf("%s: A's Comp was not held", label));
  set_state(a, line, LST_I);

  // C is forwarded by B, then more readers overflow a wider pointer list
  run(c, REQ_READ_SHARED, line, key);
  expect_data(key, LST_S, 1, {label, ", C forwarded by B"});
  sharers = {b, c};
  if (NUM_PTRS > 1) begin
    pick_clustered(NUM_PTRS - 1, {a, b, c}, more, group_of(c));
    foreach (more[i]) read_expect(more[i], line, LST_S, 0, 0, {label, ", reader to the overflow"});
    sharers = {sharers, more};
    $display("  case %s: overflow by the reader %0d, %0d pointers", label, NUM_PTRS + 1, NUM_PTRS);
  end
  groups = groups_of(sharers);
  if (!groups[group_of(a)]) fail($sformatf("%s: A's group is not set", label));

  // victim while the Comp is still held
  snoop_trace.delete();
  miss_agent = agent_outside({a, sharers});
  victimize(line, miss_agent, from, filled);
  settle_line(line);
  if (mode) check_victim(label, line, from, filled, groups);
  snooped = first_snoop_to(line, a, from);
  if (snooped < 0) fail($sformatf("%s: the victim did not snoop A", label));
  else if (reqs[key_evict].done_cycle <= snooped)
    fail($sformatf("%s: A's Comp arrived in cycle %0d, before the victim's snoop in cycle %0d", label,
                   reqs[key_evict].done_cycle - reset_end, snooped - reset_end));
  if (!mode) begin
    snoops_since(line, from, seen, kinds);
    victim_set(0, groups, expected);
    check_snoop_set({label, ", broadcast victim"}, seen, expected);
    check_kinds(label, seen, kinds, 1 << SNP_INV);
  end
  wait_done(key_evict);
  delay_min[IN_RSP] = 0;
  delay_max[IN_RSP] = 0;
  if (!reqs[key_evict].got_comp) fail($sformatf("%s: A's Evict got no Comp", label));
  expect_invalid(line, {a, sharers}, label);
  read_back(line, {a, sharers}, label);
  $display("  case %s: A %0d, B %0d, C %0d, victim snoop to A in cycle %0d, Comp in cycle %0d", label, a, b, c,
           snooped - reset_end, reqs[key_evict].done_cycle - reset_end);
endtask

task automatic test_coarse_evicting_e_victim();
  /*verilator no_inline_task*/
  coarse_start();
  if (NUM_PTRS == 1) $display("one pointer: C's forwarded read overflows the entry");
  else $display("%0d pointers: C's forwarded read and %0d more readers overflow the entry", NUM_PTRS, NUM_PTRS - 1);
  evicting_e_round(1);
  evicting_e_round(0);
  evicting_e_round(1);
endtask

// SNPINV TO AN AGENT WHOSE WRITE-BACK BUFFER WAS SNOOPED
task automatic writeback_snooped_round(bit mode, longint line, longint kept[$]);
  /*verilator no_inline_task*/
  longint from, start, burst_line;
  longint filled[$];
  int burst[$];
  int sharers[$];
  int more[$];
  int expected[$];
  bit [63:0] groups;
  int a, b, c, key, key_wb, agent, seen_a, kinds;
  int seen[$];
  string label;
  label = $sformatf("mode %0d, snooped write-back buffer", mode);
  write_overflow_mode(mode);
  pick_model_agents(a, b, c);
  run(a, REQ_READ_SHARED, line, key);
  expect_data(key, LST_E, 0, {label, ", A's miss"});
  do_store(a, line);

  // every tracker taken by reads against a slow memory, A's WriteBack last
  resend_held[a] = 1;
  memory.read_latency = 300;
  for (int i = 0; i < 3 * NUM_TRK; i++) begin
    do agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
    while (agent == a || agent == b || outstanding[agent] >= RETRIES_PER_CLASS);
    do burst_line = fresh_line();
    while (line_set(burst_line) inside {kept});
    burst.push_back(issue(agent, agent < NUM_CA ? REQ_READ_SHARED : REQ_READ_ONCE, burst_line, QOS_HIGH));
    if (i % 8 == 7) wait_cycles(1);
  end
  key_wb = issue(a, REQ_WRITE_BACK, line, QOS_HIGH);
  start = now;
  while (!(key_wb inside {held_grants}) && now - start < 100000 && !test_over) @(negedge clk);
  if (reqs[key_wb].retries == 0) fail($sformatf("%s: A's WriteBack got no RetryAck", label));
  if (!(key_wb inside {held_grants})) begin
    fail($sformatf("%s: A's WriteBack got no CreditGrant", label));
    resend_held[a] = 0;
    memory.read_latency = 40;
    return;
  end
  memory.read_latency = 40;
  foreach (burst[i]) wait_done(burst[i], 200000);

  // B is forwarded from the write-back buffer, and the fix-up leaves B alone
  snoop_trace.delete();
  from = now;
  run(b, REQ_READ_SHARED, line, key);
  expect_data(key, LST_S, 1, {label, ", B forwarded from A's write-back buffer"});
  if (reqs[key].snoops != 1) fail($sformatf("%s: B's read saw %0d snoops, expected 1", label, reqs[key].snoops));
  if (!get_line(a, line).wb_snooped) fail($sformatf("%s: A's write-back buffer was not snooped", label));
  settle_snoops(line);
  sharers = {b};
  if (NUM_PTRS > 1) begin
    pick_clustered(NUM_PTRS, {a, b}, more, group_of(c));
    foreach (more[i]) read_expect(more[i], line, LST_S, 0, 0, {label, ", reader after the fix-up"});
    sharers = {sharers, more};
    $display("  case %s: %0d readers after the fix-up overflow %0d pointers", label, NUM_PTRS, NUM_PTRS);
  end
  groups = groups_of({a, sharers});

  // victim while A still holds its grant
  snoop_trace.delete();
  victimize(line, agent_outside({a, sharers}), from, filled, a);
  settle_snoops(line);
  if (mode) check_victim(label, line, from, filled, groups);
  else begin
    snoops_since(line, from, seen, kinds);
    victim_set(0, groups, expected);
    check_snoop_set({label, ", broadcast victim"}, seen, expected);
    check_kinds(label, seen, kinds, 1 << SNP_INV);
  end
  seen_a = first_snoop_to(line, a, from) >= 0;
  if (!seen_a) fail($sformatf("%s: the victim did not snoop A", label));
  if (reqs[key_wb].phase == RQ_DONE) fail($sformatf("%s: A's WriteBack ended before its grant was used", label));
  expect_invalid(line, sharers, label);

  // the resent WriteBack finds no entry
  resend_held[a] = 0;
  while (held_grants.size() > 0) resend(held_grants.pop_front());
  wait_done(key_wb);
  if (reqs[key_wb].wb_reply != 1 || reqs[key_wb].got_dbid)
    fail($sformatf("%s: resent WriteBack got reply %0d with DBIDResp %0d, expected Comp alone", label,
                   reqs[key_wb].wb_reply, reqs[key_wb].got_dbid));
  wait_memory_quiet();
  if (memory.check_memory() != 0) fail($sformatf("%s: memory differs from the model", label));
  read_back(line, {a, sharers}, label);
  $display("  case %s: A %0d, B %0d, %0d retries of the WriteBack", label, a, b, reqs[key_wb].retries);
endtask

// The burst leaves entries behind, so the sets of both rounds' lines are kept out of it.
task automatic test_coarse_writeback_snooped_victim();
  /*verilator no_inline_task*/
  longint lines[2];
  longint kept[$];
  coarse_start();
  foreach (lines[i]) begin
    lines[i] = fresh_line();
    kept.push_back(line_set(lines[i]));
  end
  writeback_snooped_round(1, lines[0], kept);
  writeback_snooped_round(0, lines[1], kept);
endtask

// CLEAN EVICT CROSSING A COARSE UPGRADE
// C's data is held in the mesh so that A's Upgrade and B's read wait behind C's read,
// and C's Evict leaves gap cycles after its CompAck.
task automatic evict_upgrade_round(bit mode, int gap);
  /*verilator no_inline_task*/
  longint line, from, snooped;
  int expected[$];
  int seen[$];
  int more[$];
  int sharers[$];
  int others[$];
  bit [63:0] groups;
  int a, b, c, key, key_c, key_upgrade, key_b, key_evict, kinds;
  string label;
  label = $sformatf("mode %0d, Evict %0d cycles behind the CompAck", mode, gap);
  write_overflow_mode(mode);
  pick_model_agents(a, b, c);
  line = fresh_line();
  run(a, REQ_READ_SHARED, line, key);
  expect_data(key, LST_E, 0, {label, ", A's miss"});

  // C forwarded by A, overflowing at one pointer
  delay_min[IN_DAT] = 60;
  delay_max[IN_DAT] = 60;
  delay_min[IN_RSP] = 80;
  delay_max[IN_RSP] = 80;
  snoop_trace.delete();
  from = now;
  key_c = issue(c, REQ_READ_SHARED, line);
  while (get_line(a, line).state != LST_S && now - from < 2000 && !test_over) @(negedge clk);
  if (get_line(a, line).state != LST_S) fail($sformatf("%s: A did not forward to C", label));

  // A's Upgrade and B's read wait behind C's read, and C evicts after its CompAck
  if (NUM_PTRS == 1) begin
    key_upgrade = issue(a, REQ_UPGRADE, line);
    key_b = issue(b, REQ_READ_SHARED, line);
  end
  wait_done(key_c);
  expect_data(key_c, LST_S, 1, {label, ", C forwarded by A"});
  delay_min[IN_DAT] = 0;
  delay_max[IN_DAT] = 0;
  sharers = {a, c};

  // With more pointers the readers that overflow come after C, so the Upgrade and B's read
  // are sent only then, just ahead of the Evict.
  if (NUM_PTRS > 1) begin
    pick_clustered(NUM_PTRS - 1, {a, b, c}, more, group_of(c));
    foreach (more[i]) read_expect(more[i], line, LST_S, 0, 0, {label, ", reader to the overflow"});
    sharers = {sharers, more};
    snoop_trace.delete();
    from = now;
    key_upgrade = issue(a, REQ_UPGRADE, line);
    key_b = issue(b, REQ_READ_SHARED, line);
  end
  groups = groups_of(sharers);
  wait_cycles(gap);
  key_evict = issue(c, REQ_EVICT, line);
  wait_done(key_upgrade);
  wait_done(key_evict);
  wait_done(key_b);
  delay_min[IN_RSP] = 0;
  delay_max[IN_RSP] = 0;
  settle_line(line);

  // the Upgrade's snoops, with data, then B forwarded by A
  snoops_since(line, from, seen, kinds, -1, SNP_INV);
  expected_set(mode, groups, a, expected);
  check_snoop_set({label, ", Upgrade"}, seen, expected);
  snooped = first_snoop_to(line, c, reqs[key_upgrade].first_send);
  if (snooped >= 0 && snooped < reqs[key_evict].done_cycle && reqs[key_evict].first_send <= snooped)
    $display("  case %s: C held the SnpInv behind its Evict", label);
  if (!reqs[key_upgrade].got_data) fail($sformatf("%s: the Upgrade was answered without data", label));
  expect_data(key_b, LST_S, 1, {label, ", B forwarded by A"});
  if (!reqs[key_evict].got_comp) fail($sformatf("%s: C's Evict got no Comp", label));
  others = sharers;
  remove_agent(others, a);
  expect_invalid(line, others, label);

  // A leaves, and a ReadUnique from C must still find B
  evict_expect(a, line, label);
  if (mode && NUM_PTRS == 1) group_members(groups_of({a, b}), c, expected);
  else if (NUM_PTRS == 1) everyone_but(c, expected);
  else expected = {b};
  invalidate(c, REQ_READ_UNIQUE, line, expected, {label, ", ReadUnique after A's Evict"}, key);
  expect_data(key, LST_E, 0, {label, ", ReadUnique after A's Evict"});
  expect_invalid(line, {a, b}, label);
  expect_owner(line, c, label);
  $display("  case %s: A %0d, B %0d, C %0d, %0d Upgrade snoops", label, a, b, c, seen.size());
endtask

task automatic test_coarse_evict_cross_upgrade();
  /*verilator no_inline_task*/
  coarse_start();
  if (NUM_PTRS > 1)
    $display("%0d pointers: %0d readers after C overflow the entry, then the Upgrade and the Evict are sent", NUM_PTRS,
             NUM_PTRS - 1);
  for (int gap = 0; gap < 3; gap++) begin
    evict_upgrade_round(1, gap);
    evict_upgrade_round(0, gap);
  end
endtask
