// More far-atomic tests, and a WriteBack met by a broadcast SnpInv.

// HELPERS
longint line_writes[longint];  // AW handshakes per line

always @(posedge clk)
  if (!rst && m_axi_awvalid && m_axi_awready) begin
    longint line;
    line = longint'(m_axi_awaddr[ADDR_W-1:OFFSET_W]);
    line_writes[line] = line_writes.exists(line) ? line_writes[line] + 1 : 1;
  end

function automatic longint writes_of(longint line);
  return line_writes.exists(line) ? line_writes[line] : 0;
endfunction

// an agent in I on the line with nothing outstanding there, not in the list
function automatic int idle_agent_outside(longint line, int used[$], bit io_allowed);
  int agent;
  cline_t c;
  for (int tries = 0; tries < 16 * NUM_AGENTS_TB; tries++) begin
    agent = io_allowed ? $urandom_range(NUM_AGENTS_TB - 1, 0) : $urandom_range(NUM_CA - 1, 0);
    c = get_line(agent, line);
    if (!(agent inside {used}) && c.state == LST_I && c.busy_txn < 0 && !c.evict_out && !c.wb_out &&
        outstanding[agent] < 4)
      return agent;
  end
  return -1;
endfunction

// one atomic on each line, eight at a time
task automatic amo_fill_lines(longint lines[$]);
  int keys[$];
  int agent;
  foreach (lines[i]) begin
    agent = amo_free_agent(lines[i]);
    if (agent < 0) begin
      foreach (keys[k]) wait_done(keys[k]);
      keys.delete();
      agent = amo_free_agent(lines[i]);
    end
    keys.push_back(issue_atomic(agent, 0, amo_addr(lines[i], AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1,
                                random_operand()));
    if (keys.size() == 8) begin
      foreach (keys[k]) wait_done(keys[k]);
      keys.delete();
    end
  end
  foreach (keys[k]) wait_done(keys[k]);
endtask

// A request flit kept in the mesh until it is released. Its agent must send nothing
// else on the request channel meanwhile.
function automatic void hold_request(int key, bit hold);
  int index;
  index = reqs[key].agent * 3 + OUT_REQ;
  for (int i = 0; i < out_queue[index].size(); i++)
    if (out_queue[index][i].txn == reqs[key].txn) out_queue[index][i].due = hold ? 64'h7fff_ffff_ffff_ffff : now;
endfunction

// ATOMICS CHAINED BEHIND A RECALL
// The home buffer is full and the line was filled last. An atomic waits on the
// resident line, a ReadShared or ReadUnique recalls it, and two or three atomics
// follow the recall, so the second and later ones are queued behind an atomic
// while the line is still resident. Once the recall's CompData is back, atomics to
// two new lines fill the home buffer again, while the atomics behind the recall
// still wait for the requester's SnpInvData answer, which is held until both
// new lines are filled. Two fills are needed
// because the interface leaves open whether a spare line is kept free, so one of
// them takes the line that the recall released. Modes 0 to 3 have an atomic
// ahead of the recall, with bit 0 holding its operand back and bit 1 those of the
// atomics behind the recall. Modes 4 and 5 have none ahead, the case of the
// protocol model, with the operands behind early or late.
task automatic test_amo_recall_chain();
  int ops[2] = '{REQ_READ_SHARED, REQ_READ_UNIQUE};
  mesh_quiet_knobs();
  foreach (ops[i]) for (int mode = 0; mode < 6; mode++) recall_chain_round(ops[i], mode, 2 + mode % 2);
endtask

task automatic recall_chain_round(int op, int mode, int behind);
  longint line;
  longint other[2];
  longint filled[$];
  int used[$];
  int keys[$];
  int key_other[2];
  int agent;
  int key;
  int key_first;
  int key_recall;
  int requester;
  int cas;
  int size;
  int snoops_before;
  longint addr;
  bit ahead;
  bit behind_late;
  string label;
  ahead = mode < 4;
  behind_late = ahead ? mode[1] : mode == 5;
  label = $sformatf("%s with %0d atomics behind, %s", op_name(op), behind, mode == 0 ? "operands early" :
                    mode == 1 ? "first operand late" : mode == 2 ? "operands behind late" : mode == 3 ?
                    "all operands late" : mode == 4 ? "none ahead, operands early" : "none ahead, operands late");

  line = fresh_line();
  for (int i = 0; i < HOME_BUFFER_LINES - 1; i++) filled.push_back(fresh_line());
  amo_fill_lines(filled);
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  wait_quiet();

  // the chain, with the requester's answer held until the new lines are in
  answer_delay = 400;
  answer_held_line = line;
  snoop_type_count[line] = 0;
  snoops_before = snoops_of(line);
  agent = idle_agent_outside(line, used, 1);
  used.push_back(agent);
  requester = idle_agent_outside(line, used, 0);
  used.push_back(requester);
  if (agent < 0 || requester < 0) begin
    fail($sformatf("%s: no idle agent for the first atomic or the recall", label));
    return;
  end
  key_first = -1;
  if (ahead) begin
    key_first = issue_atomic(agent, 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1, random_operand());
    reqs[key_first].data_delay = mode[0] ? 150 : 0;
    wait_cycles(1);
  end
  key_recall = issue(requester, op, line);
  for (int k = 0; k < behind; k++) begin
    wait_cycles($urandom_range(1, 0));
    agent = idle_agent_outside(line, used, 1);
    if (agent < 0) begin
      fail($sformatf("%s: no idle agent for atomic %0d behind the recall", label, k));
      break;
    end
    used.push_back(agent);
    cas = k % 2;
    size = cas ? $urandom_range(2, 0) : $urandom_range(1, 0);
    addr = amo_addr(line, size);
    keys.push_back(issue_atomic(agent, cas, addr, cas ? 0 : $urandom_range(AMO_MAXU, 0), size, -1, random_operand(),
                                amo_now(addr, size)));
    reqs[keys[k]].data_delay = behind_late ? 100 + 30 * k : 0;
  end

  // new lines take the released home buffer line
  wait_done(key_recall);
  foreach (other[i]) begin
    other[i] = fresh_line();
    key_other[i] = issue_atomic(amo_free_agent(other[i]), 0, amo_addr(other[i], AMO_SIZE_64), AMO_SWAP, AMO_SIZE_64,
                                -1, random_operand());
  end
  foreach (key_other[i]) wait_done(key_other[i]);
  answer_held_line = -1;
  release_answers(requester);
  foreach (keys[k]) wait_done(keys[k]);
  if (ahead) wait_done(key_first);
  answer_delay = 0;
  wait_quiet();

  // the case was reached: the atomics behind left before the line could leave
  if (ahead && keys.size() > 0 && reqs[keys[$]].first_send >= reqs[key_first].done_cycle)
    fail($sformatf("%s: the last atomic left for the home in cycle %0d, after the first result in cycle %0d", label,
                   reqs[keys[$]].first_send - reset_end, reqs[key_first].done_cycle - reset_end));
  if (!ahead && keys.size() > 0 && reqs[keys[$]].first_send >= reqs[key_recall].done_cycle)
    fail($sformatf("%s: the last atomic left for the home in cycle %0d, after the recall's CompData", label,
                   reqs[keys[$]].first_send - reset_end));
  foreach (key_other[i])
    if (keys.size() > 0 && reqs[key_other[i]].done_cycle >= reqs[keys[$]].done_cycle)
      fail($sformatf("%s: new line %0d was filled in cycle %0d, after the last atomic behind the recall", label, i,
                     reqs[key_other[i]].done_cycle - reset_end));

  // the recall, then one SnpInvData that takes the line back
  if (!reqs[key_recall].got_data || reqs[key_recall].rforwarded || reqs[key_recall].snoops != 0 ||
      reqs[key_recall].rstate != (op == REQ_READ_SHARED ? LST_E : LST_M))
    fail($sformatf("%s: recall got data %0d, forwarded %0d, %0d snoops, state %0d", label,
                   reqs[key_recall].got_data, reqs[key_recall].rforwarded, reqs[key_recall].snoops,
                   reqs[key_recall].rstate));
  if (snoops_of(line) - snoops_before != 1 || snoop_type_count[line] != (1 << SNP_INV_DATA))
    fail($sformatf("%s: %0d snoops of types %b on the line, expected one SnpInvData", label,
                   snoops_of(line) - snoops_before, snoop_type_count[line]));
  if (get_line(requester, line).state != LST_I)
    fail($sformatf("%s: the recall's requester ends in state %0d", label, get_line(requester, line).state));
  foreach (keys[k])
    if (reqs[keys[k]].rstatus != STS_OK) fail($sformatf("%s: atomic %0d behind the recall ended with status %0d",
                                                        label, k, reqs[keys[k]].rstatus));

  // the lines read back against the model
  run(io_agent(), REQ_READ_ONCE, line, key);
  foreach (other[i]) run(io_agent(), REQ_READ_ONCE, other[i], key);
  if (keys.size() > 0)
    $display("  case %s: recall done in cycle %0d, new lines filled by cycle %0d, last atomic done in cycle %0d",
             label, reqs[key_recall].done_cycle - reset_end, reqs[key_other[1]].done_cycle - reset_end,
             reqs[keys[$]].done_cycle - reset_end);
endtask

// AXI STALLS FOR OPERAND BEATS
// Atomics on four resident lines keep operand beats coming while read misses keep R
// busy, one of each offered per two cycles. At least 50 operand beats must meet a
// valid R beat, and the stall check must not find a stall that an operand beat
// alone would have had to pay for.
task automatic test_amo_rready_operand();
  longint lines[$];
  longint line;
  int keys[$];
  int key;
  int agent;
  longint start;
  longint beside_before;
  longint beside;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  for (int i = 0; i < 4; i++) lines.push_back(fresh_line());
  amo_fill_lines(lines);
  wait_quiet();

`ifdef GATE_LEVEL
  fail("the RREADY check is not bound in a netlist run");
`else
  beside_before = dut.rready_check.operands_beside_r;
  start = now;
  while (now - start < 4000 && !test_over) begin
    if ((now - start) % 2 == 0) begin
      agent = $urandom_range(NUM_CA - 1, 0);
      if (outstanding[agent] < 4) void'(issue(agent, REQ_READ_SHARED, fresh_line()));
    end else begin
      line = lines[$urandom_range(3, 0)];
      agent = amo_free_agent(line);
      if (agent >= 0) keys.push_back(issue_atomic(agent, 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1,
                                                  random_operand()));
    end
    @(negedge clk);
  end
  foreach (keys[k]) wait_done(keys[k]);
  wait_quiet();
  beside = dut.rready_check.operands_beside_r - beside_before;
  $display("  %0d atomics, %0d operand beats with R valid, %0d RREADY stall cycles", keys.size(), beside,
           dut.rready_check.stalls);
  if (beside < 50) fail($sformatf("%0d operand beats met a valid R beat, at least 50 needed", beside));
  if (dut.rready_check.errors != 0)
    fail($sformatf("%0d of %0d RREADY stall cycles had no data flit to write the data buffer",
                   dut.rready_check.errors, dut.rready_check.stalls));
`endif
endtask

// SNPINV TO AN AGENT WITH A WRITEBACK OUTSTANDING
// The owner's WriteBack is kept in the mesh. A reader is forwarded from the
// write-back buffer, the fix-up removes the owner, NUM_PTRS+1 more readers make the
// entry counted, and a ReadUnique broadcasts SnpInv, which reaches the owner while
// its WriteBack is still outstanding. Variant 0 releases the WriteBack one cycle
// after the ReadUnique, 1 once the owner has answered its SnpInv, 2 after the
// ReadUnique completes.
task automatic test_writeback_snoop_inv();
  mesh_quiet_knobs();
  trace_on = 1;
  for (int round = 0; round < 6; round++) writeback_snoop_inv_case(round % 3);
  trace_on = 0;
endtask

task automatic writeback_snoop_inv_case(int variant);
  longint line;
  int used[$];
  int expected[$];
  int count[int];
  int kinds;
  int owner;
  int reader;
  int requester;
  int key;
  int key_wb;
  int key_first;
  int key_unique;
  int to_owner;
  longint writes_before;
  longint start;
  string label;
  label = $sformatf("WriteBack snooped by SnpInv, variant %0d", variant);
  line = fresh_line();
  owner = other_agent(-1);
  used.push_back(owner);
  make_owner(owner, line, 1);
  wait_quiet();
  writes_before = writes_of(line);
  snoop_trace.delete();

  key_wb = issue(owner, REQ_WRITE_BACK, line);
  hold_request(key_wb, 1);

  // forward from the write-back buffer
  reader = agent_outside(used);
  used.push_back(reader);
  run(reader, REQ_READ_SHARED, line, key_first);
  if (!reqs[key_first].rforwarded || reqs[key_first].rstate != LST_S)
    fail($sformatf("%s: first reader got state %0d, forwarded %0d, expected S from the write-back buffer", label,
                   reqs[key_first].rstate, reqs[key_first].rforwarded));
  if (get_line(owner, line).wb_snoop_op != SNP_FWD_SHARED)
    fail($sformatf("%s: the owner's write-back buffer was not snooped by SnpFwdShared", label));

  // readers until the entry is counted
  for (int i = 0; i <= NUM_PTRS; i++) begin
    reader = agent_outside(used);
    used.push_back(reader);
    run(reader, REQ_READ_SHARED, line, key);
  end
  if (!ref_counted(line)) fail($sformatf("%s: the model does not hold the entry counted", label));

  // the broadcast
  requester = agent_outside(used);
  key_unique = issue(requester, REQ_READ_UNIQUE, line);
  if (variant == 0) begin
    wait_cycles(1);
    hold_request(key_wb, 0);
  end
  start = now;
  while (get_line(owner, line).wb_snoop_op != SNP_INV && now - start < 20000 && !test_over) @(negedge clk);
  if (!get_line(owner, line).wb_out) fail($sformatf("%s: the WriteBack completed before the SnpInv arrived", label));
  if (get_line(owner, line).wb_snoop_op != SNP_INV) fail($sformatf("%s: no SnpInv reached the owner", label));
  if (variant == 1) hold_request(key_wb, 0);
  wait_done(key_unique);
  if (variant == 2) hold_request(key_wb, 0);
  wait_done(key_wb);
  wait_quiet();

  // outcome
  if (reqs[key_wb].wb_reply != 1)
    fail($sformatf("%s: WriteBack got reply %0d, expected Comp", label, reqs[key_wb].wb_reply));
  if (writes_of(line) - writes_before != 1)
    fail($sformatf("%s: %0d memory writes of the line, expected one, from the forward's SnpRespData", label,
                   writes_of(line) - writes_before));
  if (!reqs[key_unique].got_data || reqs[key_unique].rforwarded || reqs[key_unique].rstate != LST_E)
    fail($sformatf("%s: ReadUnique got state %0d, forwarded %0d, expected E from memory", label,
                   reqs[key_unique].rstate, reqs[key_unique].rforwarded));
  snoops_by(line, key_unique, count, kinds);
  all_but(requester, expected);
  check_targets({label, ", broadcast"}, count, expected);
  if (kinds != 1 << SNP_INV) fail($sformatf("%s: broadcast snoop types %b", label, kinds));
  to_owner = 0;
  foreach (snoop_trace[i])
    if (snoop_trace[i].line == line && snoop_trace[i].tgt == owner && snoop_trace[i].stamp > reqs[key_first].done_cycle)
      to_owner++;
  if (to_owner != 1) fail($sformatf("%s: %0d snoops to the owner after the first reader, expected one", label,
                                    to_owner));
  foreach (used[i])
    if (get_line(used[i], line).state != LST_I)
      fail($sformatf("%s: agent %0d ends in state %0d", label, used[i], get_line(used[i], line).state));

  // the new owner writes, and the next reader is forwarded its data
  do_store(requester, line);
  used.push_back(requester);
  flow(agent_outside(used), REQ_READ_SHARED, line, {label, ", ReadShared after"});
endtask

// WHAT A REPLACEMENT RACE PROMISES
// The race of top_amo_replace_race, held to what the interface promises. A line is
// made the least recently used one at the point where the next fill replaces a
// line: a sacrificial line is filled first, then the line, then other lines one at
// a time until the sacrificial line is written back. Whether a spare line is kept
// free is left open, so this works either way. Every other way of the line's set is
// then held by a late snoop answer, an atomic to a new line forces the replacement,
// and a miss in the set follows the fill read of the new line by 36 to 66 cycles,
// across the cycles in which the replacement meets the directory. The line leaves
// the home buffer at most once, so it is written to memory at most once in the race
// and exactly once up to the end of a ReadShared that follows (by the replacement
// or the victim, or else by the ReadShared's recall). The atomic and the miss
// complete, and the data is checked against the model.
longint line_reads[longint];  // AR handshakes per line

always @(posedge clk)
  if (!rst && m_axi_arvalid && m_axi_arready) begin
    longint line;
    line = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
    line_reads[line] = line_reads.exists(line) ? line_reads[line] + 1 : 1;
  end

task automatic test_amo_replace_once();
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  for (int round = 0; round < 16; round++) replace_once_round(round, 36 + 2 * round);
endtask

task automatic replace_once_round(int round, int delay);
  longint line;
  longint spare;
  longint fresh;
  longint set_lines[$];
  int owners[$];
  longint miss;
  longint writes_before;
  longint race_writes;
  longint start;
  int holds[$];
  int key;
  int key_miss;
  int key_new;
  int key_read;
  int fills;
  string label;
  label = $sformatf("round %0d, miss %0d cycles after the fill read", round, delay);

  // the line becomes the next one to be replaced
  spare = fresh_line();
  line = fresh_line();
  miss = line_in_set(line_set(line));
  amo_run(amo_free_agent(spare), 0, amo_addr(spare, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  fill_set(line_set(line), NUM_WAYS - 1, set_lines, owners);
  fills = 0;
  while (writes_of(spare) == 0 && fills < 2 * HOME_BUFFER_LINES && !test_over) begin
    fresh = fresh_line();
    amo_run(amo_free_agent(fresh), 0, amo_addr(fresh, AMO_SIZE_32), AMO_OR, AMO_SIZE_32, random_operand(), '0, key);
    wait_quiet();
    wait_cycles(20);
    fills++;
  end
  if (writes_of(spare) == 0) begin
    fail($sformatf("%s: the sacrificial line was not replaced after %0d fills", label, fills));
    return;
  end
  if (writes_of(line) != 0) fail($sformatf("%s: the line was written back before the race", label));

  // the other ways are held by forward snoops whose answers come late
  answer_delay = 300;
  holds.delete();
  foreach (set_lines[i]) holds.push_back(issue(amo_free_agent(set_lines[i], 0), REQ_READ_SHARED, set_lines[i]));
  wait_cycles(20);
  answer_delay = 0;
  writes_before = writes_of(line);
  fresh = fresh_line();
  key_new = issue_atomic(io_agent(), 0, amo_addr(fresh, AMO_SIZE_32), AMO_ADD, AMO_SIZE_32, -1, random_operand());
  start = now;
  while (!line_reads.exists(fresh) && now - start < 2000 && !test_over) @(negedge clk);
  wait_cycles(delay);
  key_miss = issue(amo_free_agent(miss, 0), REQ_READ_SHARED, miss);
  wait_done(key_new);
  wait_done(key_miss);
  foreach (holds[i]) wait_done(holds[i]);
  wait_quiet();
  race_writes = writes_of(line) - writes_before;

  if (!reqs[key_new].got_data || reqs[key_new].rstatus != STS_OK)
    fail($sformatf("%s: the atomic that forced the replacement ended with status %0d", label,
                   reqs[key_new].rstatus));
  if (!reqs[key_miss].got_data || reqs[key_miss].rstatus != STS_OK)
    fail($sformatf("%s: the miss in the set ended with status %0d", label, reqs[key_miss].rstatus));
  if (race_writes > 1)
    fail($sformatf("%s: %0d memory writes of line %h in the race, at most 1 allowed", label, race_writes, line));

  // the line is read back, from memory or by a recall from the home buffer
  run(amo_free_agent(line, 0), REQ_READ_SHARED, line, key_read);
  wait_quiet();
  if (!reqs[key_read].got_data || reqs[key_read].rforwarded || reqs[key_read].rstate != LST_E ||
      reqs[key_read].snoops != 0)
    fail($sformatf("%s: ReadShared of the line got data %0d, forwarded %0d, state %0d, %0d snoops", label,
                   reqs[key_read].got_data, reqs[key_read].rforwarded, reqs[key_read].rstate,
                   reqs[key_read].snoops));
  if (writes_of(line) - writes_before != 1)
    fail($sformatf("%s: %0d memory writes of line %h up to the ReadShared, expected exactly 1", label,
                   writes_of(line) - writes_before, line));
  $display("  %s: %0d fills to the threshold, %0d writes of the line in the race, %0d up to the ReadShared", label,
           fills, race_writes, writes_of(line) - writes_before);
endtask

// A home-owned victim takes out a line that is not the least recently used one
// while a fill waits, with the miss swept one cycle at a time across the start
// of the replacement.
task automatic test_amo_replace_leaving();
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  for (int round = 0; round < 17; round++) replace_leaving_round(round, 28 + round);
endtask

task automatic replace_leaving_round(int round, int delay);
  longint spare;
  longint oldest;
  longint line;
  longint fresh;
  longint set_lines[$];
  int owners[$];
  longint miss;
  longint line_before;
  longint oldest_before;
  longint race_writes;
  longint start;
  int holds[$];
  int key;
  int key_miss;
  int key_new;
  int key_read;
  int fills;
  string label;
  label = $sformatf("round %0d, miss %0d cycles after the fill read", round, delay);

  // the oldest line is next to be replaced, and the line comes after it
  spare = fresh_line();
  oldest = fresh_line();
  line = fresh_line();
  miss = line_in_set(line_set(line));
  amo_run(amo_free_agent(spare), 0, amo_addr(spare, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  amo_run(amo_free_agent(oldest), 0, amo_addr(oldest, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0,
          key);
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  fill_set(line_set(line), NUM_WAYS - 1, set_lines, owners);
  fills = 0;
  while (writes_of(spare) == 0 && fills < 2 * HOME_BUFFER_LINES && !test_over) begin
    fresh = fresh_line();
    amo_run(amo_free_agent(fresh), 0, amo_addr(fresh, AMO_SIZE_32), AMO_OR, AMO_SIZE_32, random_operand(), '0, key);
    wait_quiet();
    wait_cycles(20);
    fills++;
  end
  if (writes_of(spare) == 0) begin
    fail($sformatf("%s: the sacrificial line was not replaced after %0d fills", label, fills));
    return;
  end
  if (writes_of(oldest) != 0 || writes_of(line) != 0)
    fail($sformatf("%s: a line was written back before the race", label));

  // the miss can take only the line's way, and the new line's fill waits for a line
  answer_delay = 300;
  holds.delete();
  foreach (set_lines[i]) holds.push_back(issue(amo_free_agent(set_lines[i], 0), REQ_READ_SHARED, set_lines[i]));
  wait_cycles(20);
  answer_delay = 0;
  line_before = writes_of(line);
  oldest_before = writes_of(oldest);
  fresh = fresh_line();
  key_new = issue_atomic(io_agent(), 0, amo_addr(fresh, AMO_SIZE_32), AMO_ADD, AMO_SIZE_32, -1, random_operand());
  start = now;
  while (!line_reads.exists(fresh) && now - start < 2000 && !test_over) @(negedge clk);
  wait_cycles(delay);
  key_miss = issue(amo_free_agent(miss, 0), REQ_READ_SHARED, miss);
  wait_done(key_new);
  wait_done(key_miss);
  foreach (holds[i]) wait_done(holds[i]);
  wait_quiet();
  race_writes = writes_of(oldest) - oldest_before;

  if (!reqs[key_new].got_data || reqs[key_new].rstatus != STS_OK)
    fail($sformatf("%s: the atomic that waited for a line ended with status %0d", label, reqs[key_new].rstatus));
  if (!reqs[key_miss].got_data || reqs[key_miss].rstatus != STS_OK)
    fail($sformatf("%s: the miss in the set ended with status %0d", label, reqs[key_miss].rstatus));
  if (writes_of(line) - line_before != 1)
    fail($sformatf("%s: %0d memory writes of the line taken by the miss, expected exactly 1", label,
                   writes_of(line) - line_before));
  if (race_writes > 1)
    fail($sformatf("%s: %0d memory writes of the oldest line, at most 1 allowed", label, race_writes));

  // both lines read back their values
  run(amo_free_agent(line, 0), REQ_READ_SHARED, line, key_read);
  run(amo_free_agent(oldest, 0), REQ_READ_SHARED, oldest, key_read);
  wait_quiet();
  $display("  %s: %0d fills to the threshold, %0d writes of the oldest line in the race", label, fills,
           race_writes);
endtask

// TEST SELECTION
task automatic run_test_amo2(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_amo_recall_chain": test_amo_recall_chain();
    "top_amo_rready_operand": test_amo_rready_operand();
    "top_writeback_snoop_inv": test_writeback_snoop_inv();
    "top_amo_replace_once": test_amo_replace_once();
    "top_amo_replace_leaving": test_amo_replace_leaving();
    default: found = 1'b0;
  endcase
endtask
