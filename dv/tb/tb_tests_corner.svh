// Corner-case tests.

// SHARED HELPERS
// a caching agent that is not in the list
function automatic int agent_outside(int used[$]);
  int a;
  do a = $urandom_range(NUM_CA - 1, 0); while (a inside {used});
  return a;
endfunction

task automatic wait_snoops(longint line, int count, int limit = 20000);
  longint start;
  start = now;
  while (snoops_of(line) < count && now - start < limit && !test_over) @(negedge clk);
  if (snoops_of(line) < count)
    fail($sformatf("line %h saw %0d snoops after %0d cycles, expected %0d", line, snoops_of(line), limit, count));
endtask

// snoops of a line sent to each agent by one transaction, from the trace
function automatic void snoops_by(longint line, int key, output int count[int], output int kinds);
  count.delete();
  kinds = 0;
  foreach (snoop_trace[i])
    if (snoop_trace[i].line == line && snoop_trace[i].htxn == reqs[key].rhtxn &&
        snoop_trace[i].stamp >= reqs[key].first_send && snoop_trace[i].stamp <= reqs[key].done_cycle) begin
      count[snoop_trace[i].tgt] = count.exists(snoop_trace[i].tgt) ? count[snoop_trace[i].tgt] + 1 : 1;
      kinds |= 1 << snoop_trace[i].op;
    end
endfunction

// every agent of the expected list exactly once, nobody else
function automatic void check_targets(string label, int count[int], int expected[$]);
  foreach (count[a])
    if (!(a inside {expected})) fail($sformatf("%s: agent %0d snooped %0d times, expected none", label, a, count[a]));
    else if (count[a] != 1) fail($sformatf("%s: agent %0d snooped %0d times", label, a, count[a]));
  foreach (expected[i])
    if (!count.exists(expected[i])) fail($sformatf("%s: agent %0d was not snooped", label, expected[i]));
endfunction

function automatic void all_but(int excluded, output int list[$]);
  list.delete();
  for (int a = 0; a < NUM_CA; a++) if (a != excluded) list.push_back(a);
endfunction

// FIFTH SHARER DURING A BROADCAST
// NUM_PTRS+1 sharers put the line in counted mode. A ReadUnique from outside, or an
// Upgrade from a sharer, broadcasts SnpInv with slow answers. Readers arrive while
// the snoops go out and while answers are missing, one of them a sharer that has
// already been invalidated. A final ReadUnique shows which agents the entry holds.
task automatic fifth_sharer_case(bit upgrade, int late);
  longint line;
  int sharers[$];
  int used[$];
  int readers[$];
  int reader_keys[$];
  int holders[$];
  int expected[$];
  int count[int];
  int kinds;
  int requester, final_agent, key, final_key;
  int snoop_base;
  longint last_snoop;
  bit [511:0] written;
  string label;

  label = $sformatf("%s, %0d readers", upgrade ? "Upgrade" : "ReadUnique", late);
  line = fresh_line();
  make_sharers(line, NUM_PTRS + 1, sharers);
  used = sharers;
  requester = upgrade ? sharers[0] : agent_outside(used);
  used.push_back(requester);
  for (int i = 0; i < late - 1; i++) begin
    readers.push_back(agent_outside(used));
    used.push_back(readers[i]);
  end
  readers.push_back(sharers[1]);

  snoop_trace.delete();
  trace_on = 1;
  answer_delay = 300;
  snoop_base = snoops_of(line);
  key = issue(requester, upgrade ? REQ_UPGRADE : REQ_READ_UNIQUE, line);

  // first reader behind the first snoop, one more halfway, the rest once every snoop is out
  wait_snoops(line, snoop_base + 1);
  reader_keys.push_back(issue(readers[0], REQ_READ_SHARED, line));
  if (late > 2) begin
    wait_snoops(line, snoop_base + NUM_CA / 2);
    reader_keys.push_back(issue(readers[1], REQ_READ_SHARED, line));
  end
  wait_snoops(line, snoop_base + NUM_CA - 1);
  while (get_line(readers[late-1], line).state != LST_I && !test_over) @(negedge clk);
  for (int i = reader_keys.size(); i < late; i++) reader_keys.push_back(issue(readers[i], REQ_READ_SHARED, line));

  // the requester writes as soon as it has the line, before the first reader is forwarded
  while (reqs[key].phase != RQ_DONE && !test_over) @(negedge clk);
  do_store(requester, line);
  written = get_line(requester, line).data;
  answer_delay = 0;
  foreach (reader_keys[i]) wait_done(reader_keys[i]);
  wait_quiet();

  // the broadcast: every caching agent but the requester, once
  snoops_by(line, key, count, kinds);
  all_but(requester, expected);
  check_targets({label, ", broadcast"}, count, expected);
  if (kinds != 1 << SNP_INV) fail($sformatf("%s: broadcast snoop types %b", label, kinds));
  last_snoop = 0;
  foreach (snoop_trace[i])
    if (snoop_trace[i].line == line && snoop_trace[i].htxn == reqs[key].rhtxn &&
        snoop_trace[i].stamp <= reqs[key].done_cycle && snoop_trace[i].stamp > last_snoop)
      last_snoop = snoop_trace[i].stamp;
  if (reqs[reader_keys[0]].first_send > last_snoop)
    fail($sformatf("%s: first reader arrived in cycle %0d, after the last snoop in cycle %0d", label,
                   reqs[reader_keys[0]].first_send, last_snoop));
  if (reqs[reader_keys[late-1]].first_send <= last_snoop ||
      reqs[reader_keys[late-1]].first_send >= reqs[key].done_cycle)
    fail($sformatf("%s: last reader arrived in cycle %0d, outside the wait for answers (%0d to %0d)", label,
                   reqs[reader_keys[late-1]].first_send, last_snoop, reqs[key].done_cycle));

  // readers wait for the line, the first one is forwarded by the new owner
  foreach (reader_keys[i]) begin
    if (reqs[reader_keys[i]].first_send < reqs[key].first_send) fail("reader sent before the invalidation");
    if (reqs[reader_keys[i]].rdata != written) fail($sformatf("%s: reader %0d did not get the written data", label,
                                                               readers[i]));
    if (reqs[reader_keys[i]].rstate != LST_S) fail($sformatf("%s: reader %0d granted %0d", label, readers[i],
                                                              reqs[reader_keys[i]].rstate));
    if (reqs[reader_keys[i]].rforwarded != (i == 0))
      fail($sformatf("%s: reader %0d forwarded %0d", label, readers[i], reqs[reader_keys[i]].rforwarded));
    snoops_by(line, reader_keys[i], count, kinds);
    if (i == 0) begin
      expected.delete();
      expected.push_back(requester);
      check_targets({label, ", first reader"}, count, expected);
      if (kinds != 1 << SNP_FWD_SHARED) fail($sformatf("%s: first reader's snoop types %b", label, kinds));
    end else if (count.size() != 0) fail($sformatf("%s: reader %0d caused snoops", label, readers[i]));
  end

  // the entry seen through a later invalidation
  holders = readers;
  holders.push_back(requester);
  final_agent = agent_outside(used);
  final_key = issue(final_agent, REQ_READ_UNIQUE, line);
  wait_done(final_key);
  wait_quiet();
  snoops_by(line, final_key, count, kinds);
  if (holders.size() <= NUM_PTRS) expected = holders;
  else all_but(final_agent, expected);
  check_targets({label, ", later ReadUnique"}, count, expected);
  if (reqs[final_key].rdata != written) fail($sformatf("%s: later ReadUnique did not get the written data", label));
  foreach (holders[i])
    if (get_line(holders[i], line).state != LST_I) fail($sformatf("%s: agent %0d still holds the line", label,
                                                                   holders[i]));
  trace_on = 0;
  $display("  case %s: broadcast of %0d snoops ended in cycle %0d, readers sent from cycle %0d to %0d, %0d holders",
           label, NUM_CA - 1, last_snoop - reset_end, reqs[reader_keys[0]].first_send - reset_end,
           reqs[reader_keys[late-1]].first_send - reset_end, holders.size());
endtask

task automatic test_fifth_sharer_broadcast();
  mesh_quiet_knobs();
  fifth_sharer_case(0, NUM_PTRS > 1 ? NUM_PTRS - 1 : 2);
  fifth_sharer_case(1, NUM_PTRS > 1 ? NUM_PTRS - 1 : 2);
  fifth_sharer_case(0, NUM_PTRS + 1);
  fifth_sharer_case(1, NUM_PTRS + 1);
endtask

// The owner evicts and the snoop is held until its Comp is in. The owner must
// then answer I without forwarding, even though it forwards whenever it may.
task automatic test_evict_comp_first_forward();
  int owner, requester, owner_key, request_key;
  longint line;
  int ops[2] = '{REQ_READ_UNIQUE, REQ_READ_ONCE};
  mesh_quiet_knobs();
  decline_rate = 0;
  for (int round = 0; round < 2; round++) begin
    foreach (ops[i]) begin
      line = fresh_line();
      owner = other_agent(-1);
      requester = ops[i] == REQ_READ_ONCE ? io_agent() : other_agent(owner);
      make_owner(owner, line, 0);
      hold_crossing(2);
      issue_pair(requester, ops[i], line, owner, REQ_EVICT, line, 12, request_key, owner_key);
      hold_crossing(0);

      if (!reqs[owner_key].got_comp) fail($sformatf("%s crossing: the Evict got no Comp", op_name(ops[i])));
      if (reqs[request_key].snoops != 1)
        fail($sformatf("%s crossing: %0d snoops, expected 1", op_name(ops[i]), reqs[request_key].snoops));
      if (!reqs[request_key].got_data || reqs[request_key].rforwarded)
        fail($sformatf("%s crossing: expected CompData from the home after the owner's Comp", op_name(ops[i])));
      if (ops[i] == REQ_READ_UNIQUE && reqs[request_key].rstate != LST_E)
        fail($sformatf("ReadUnique crossing: granted %0d, expected E", reqs[request_key].rstate));
      if (ops[i] == REQ_READ_ONCE && reqs[request_key].rstate != LST_I)
        fail($sformatf("ReadOnce crossing: granted %0d, expected I", reqs[request_key].rstate));

      flow(other_agent(owner, requester), REQ_READ_SHARED, line,
           $sformatf("ReadShared after %s crossing, round %0d", op_name(ops[i]), round));
    end
  end
endtask

// A counted entry is decremented by clean evicts until it frees itself. A
// ReadShared that follows must miss and get E from memory.
task automatic test_counted_evict_to_zero();
  int sharers[$];
  int key;
  int last;
  int pick;
  longint line;
  mesh_quiet_knobs();
  for (int round = 0; round < 4; round++) begin
    line = fresh_line();
    make_sharers(line, NUM_PTRS + 1 + round % 2, sharers);
    if (!ref_counted(line)) fail($sformatf("round %0d: %0d sharers did not overflow the pointers", round, sharers.size()));

    while (sharers.size() > 0) begin
      pick = $urandom_range(sharers.size() - 1, 0);
      last = sharers[pick];
      sharers.delete(pick);
      run(last, REQ_EVICT, line, key);
      if (!reqs[key].got_comp || reqs[key].got_data) fail($sformatf("round %0d: Evict answered without Comp", round));
      wait_cycles(4);
      if (ref_holder_count(line) != sharers.size())
        fail($sformatf("round %0d: %0d holders after an Evict, expected %0d", round, ref_holder_count(line),
                       sharers.size()));
    end

    flow(other_agent(last), REQ_READ_SHARED, line, $sformatf("ReadShared after the count reached zero, round %0d",
                                                               round));
  end
endtask

// WriteBacks sent while every tracker waits on slow memory reads are retried,
// resent under a grant and still write their data.
task automatic test_writeback_retried();
  int owners[$];
  longint lines[$];
  int read_keys[$];
  int write_keys[$];
  int agent;
  int retried_writes;
  memory.read_latency = 300;
  mesh_defaults();
  for (int round = 0; round < 2; round++) begin
    owners.delete();
    lines.delete();
    read_keys.delete();
    write_keys.delete();
    for (int i = 0; i < 4; i++) begin
      owners.push_back(other_agent(i > 0 ? owners[0] : -1, i > 1 ? owners[1] : -1, i > 2 ? owners[2] : -1));
      lines.push_back(fresh_line());
      make_owner(owners[i], lines[i], 1);
    end

    // flood
    for (int i = 0; i < 3 * NUM_TRK; i++) begin
      agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
      if (agent < NUM_CA) read_keys.push_back(issue(agent, REQ_READ_SHARED, fresh_line(), $urandom_range(1, 0)));
      else read_keys.push_back(issue(agent, REQ_READ_ONCE, fresh_line(), $urandom_range(1, 0)));
      if (i % 8 == 7) wait_cycles(1);
    end
    foreach (owners[i]) write_keys.push_back(issue(owners[i], REQ_WRITE_BACK, lines[i], $urandom_range(1, 0)));

    foreach (read_keys[i]) wait_done(read_keys[i], 400000);
    foreach (write_keys[i]) wait_done(write_keys[i], 400000);
    foreach (write_keys[i]) begin
      if (reqs[write_keys[i]].retries > 0) retried_writes++;
      if (reqs[write_keys[i]].wb_reply != 2)
        fail($sformatf("round %0d: WriteBack of agent %0d got reply %0d, expected CompDBIDResp", round, owners[i],
                       reqs[write_keys[i]].wb_reply));
    end

    // written lines come back from memory
    foreach (lines[i])
      flow(other_agent(owners[i]), REQ_READ_SHARED, lines[i], $sformatf("ReadShared of written line %0d, round %0d", i,
                                                                       round));
  end
  memory.read_latency = 40;
  if (retried_writes == 0) fail("no WriteBack was retried while every tracker was busy");
  $display("  %0d of 8 WriteBacks retried", retried_writes);
endtask

// TEST SELECTION
task automatic run_test_corner(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_fifth_sharer_broadcast": test_fifth_sharer_broadcast();
    "top_evict_comp_first_forward": test_evict_comp_first_forward();
    "top_counted_evict_to_zero": test_counted_evict_to_zero();
    "top_writeback_retried": test_writeback_retried();
    default: found = 1'b0;
  endcase
endtask
