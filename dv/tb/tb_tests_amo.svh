// Far-atomic tests.

// HELPERS
localparam int HOME_BUFFER_LINES = 32;

function automatic longint amo_addr(longint line, int size);
  int n;
  n = amo_bytes(size);
  return (line << OFFSET_W) | longint'(n * $urandom_range(64 / n - 1, 0));
endfunction

function automatic bit [127:0] amo_now(longint addr, int size);
  bit [511:0] value;
  ref_latest(addr >> OFFSET_W, value);
  return lane_of(value, int'(addr % 64), amo_bytes(size));
endfunction

function automatic int amo_free_agent(longint line, int io_allowed = 1);
  int agent;
  cline_t c;
  for (int tries = 0; tries < 4 * NUM_AGENTS_TB; tries++) begin
    agent = io_allowed ? $urandom_range(NUM_AGENTS_TB - 1, 0) : $urandom_range(NUM_CA - 1, 0);
    c = get_line(agent, line);
    if (c.state == LST_I && c.busy_txn < 0 && !c.evict_out && !c.wb_out && outstanding[agent] < 4) return agent;
  end
  return -1;
endfunction

task automatic amo_run(int agent, int cas, longint addr, int amo_op, int amo_size, bit [127:0] operand,
                       bit [127:0] compare, output int key);
  /*verilator no_inline_task*/
  key = issue_atomic(agent, cas, addr, amo_op, amo_size, -1, operand, compare);
  wait_done(key);
endtask

// a caching agent drops its own copy first
task automatic give_up_copy(int agent, longint line);
  int key;
  cline_t c;
  c = get_line(agent, line);
  if (agent >= NUM_CA || c.state == LST_I) return;
  run(agent, c.state == LST_M ? REQ_WRITE_BACK : REQ_EVICT, line, key);
endtask

// the snoops and reply the model predicts for an atomic, against the ports
task automatic amo_flow(int agent, longint line, string label, int cas = 0, int amo_op = AMO_ADD,
                        int amo_size = AMO_SIZE_64);
  int grant, snoop, count, reply;
  int key;
  longint addr;
  req_t r;
  give_up_copy(agent, line);
  ref_predict(line, agent, cas ? REQ_ATOMIC_CAS : REQ_ATOMIC_ALU, grant, snoop, count, reply);
  snoop_type_count[line] = 0;
  addr = amo_addr(line, amo_size);
  amo_run(agent, cas, addr, amo_op, amo_size, random_operand(), amo_now(addr, amo_size), key);
  wait_cycles(30);
  r = reqs[key];
  if (r.snoops != count) fail($sformatf("%s: %0d snoops, expected %0d", label, r.snoops, count));
  if (count > 0 && snoop_type_count[line] != (1 << snoop))
    fail($sformatf("%s: snoop types %b, expected type %0d", label, snoop_type_count[line], snoop));
  if (!r.got_data || r.rstatus != STS_OK) fail($sformatf("%s: no result with STS_OK", label));
  $display("  case %s: snoops %0d", label, r.snoops);
endtask

// Every home-owned line is recalled, so memory can be compared at the end. The recall's
// memory write may still be on its way when the CompData arrives, so the fabric drains after.
task automatic amo_recall_all();
  longint line;
  int agent;
  int key;
  int recalled;
  recalled = 0;
  for (int i = 0; i < ref_line_count(); i++) begin
    line = ref_line_at(i);
    if (!ref_home_owned(line) || ref_lost(line)) continue;
    agent = amo_free_agent(line, 0);
    if (agent < 0) begin
      fail($sformatf("no caching agent is free to recall line %h", line));
      continue;
    end
    run(agent, REQ_READ_SHARED, line, key);
    recalled++;
  end
  if (recalled > 0) drain();
endtask

// OPERATIONS AND SIZES
task automatic test_amo_ops();
  bit [63:0] edges[5] = '{64'd0, 64'd1, 64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000, 64'hffff_ffff_ffff_ffff};
  bit [63:0] edges32[5] = '{64'd0, 64'd1, 64'h7fff_ffff, 64'h8000_0000, 64'hffff_ffff};
  bit [127:0] value;
  bit [127:0] operand;
  longint line;
  longint addr;
  int key;
  int agent;
  mesh_quiet_knobs();

  for (int size = AMO_SIZE_32; size <= AMO_SIZE_64; size++) begin
    for (int op = AMO_SWAP; op <= AMO_MAXU; op++) begin
      line = fresh_line();
      foreach (edges[i]) begin
        foreach (edges[j]) begin
          if (op <= AMO_XOR && $urandom_range(3, 0) != 0) continue;
          addr = amo_addr(line, size);
          agent = amo_free_agent(line);
          value = size == AMO_SIZE_32 ? edges32[i] : edges[i];
          operand = size == AMO_SIZE_32 ? edges32[j] : edges[j];
          amo_run(agent, 0, addr, AMO_SWAP, size, value, '0, key);
          amo_run(amo_free_agent(line), 0, addr, op, size, operand, '0, key);
        end
      end
      // random values on every lane of the line
      for (int k = 0; k < 8; k++)
        amo_run(amo_free_agent(line), 0, amo_addr(line, size), op, size, random_operand(), '0, key);
    end
  end

  // ADD wrap-around
  for (int size = AMO_SIZE_32; size <= AMO_SIZE_64; size++) begin
    line = fresh_line();
    addr = amo_addr(line, size);
    amo_run(amo_free_agent(line), 0, addr, AMO_SWAP, size, '1, '0, key);
    amo_run(amo_free_agent(line), 0, addr, AMO_ADD, size, 128'd1, '0, key);
    amo_run(amo_free_agent(line), 0, addr, AMO_ADD, size, '1, '0, key);
    if (amo_now(addr, size) != (size == AMO_SIZE_32 ? 128'hffff_ffff : 128'hffff_ffff_ffff_ffff))
      fail($sformatf("ADD wrap-around at size %0d left %h in the model", 32 << size, amo_now(addr, size)));
  end

  // CAS success and failure at every size, the failing compare off by one bit anywhere
  for (int size = AMO_SIZE_32; size <= AMO_SIZE_128; size++) begin
    line = fresh_line();
    for (int k = 0; k < 12; k++) begin
      addr = amo_addr(line, size);
      value = amo_now(addr, size);
      if (k % 2) value[$urandom_range((32 << size) - 1, 0)] ^= 1'b1;
      amo_run(amo_free_agent(line), 1, addr, 0, size, random_operand(), value, key);
      if ((k % 2 == 0) != (reqs[key].rdata[127:0] == value))
        fail($sformatf("CAS size %0d round %0d: old %h, compare %h", 32 << size, k, reqs[key].rdata[127:0], value));
    end
  end
endtask

// MISS FLOWS
task automatic test_amo_miss_flows();
  longint line;
  int sharers[$];
  int owner;
  int agent;
  string names[6] = '{"none", "pointer S", "counted S", "owner clean", "owner dirty", "home owned"};
  mesh_quiet_knobs();
  for (int kind = 0; kind < 2; kind++) begin
    for (int state = 0; state < 6; state++) begin
      if (state == 1 && NUM_PTRS < 2) begin
        $display("  case %s skipped: with one pointer two sharers are counted", names[state]);
        continue;
      end
      line = fresh_line();
      owner = $urandom_range(NUM_CA - 1, 0);
      sharers.delete();
      case (state)
        1: make_sharers(line, 2, sharers);
        2: make_sharers(line, NUM_PTRS + 1, sharers);
        3: make_owner(owner, line, 0);
        4: make_owner(owner, line, 1);
        5: amo_flow(other_agent(-1), line, "setup home owned");
        default: ;
      endcase
      if (kind) agent = io_agent();
      else do agent = other_agent(owner); while (agent inside {sharers});
      amo_flow(agent, line, $sformatf("%s atomic on %s", kind ? "I/O" : "caching", names[state]), $urandom_range(1, 0),
               $urandom_range(AMO_MAXU, 0), $urandom_range(1, 0));
      // the entry is home owned now, so a ReadShared recalls it without snoops
      flow(other_agent(agent), REQ_READ_SHARED, line, $sformatf("ReadShared recall after %s", names[state]));
    end
  end
endtask

// a caching agent that held the line gives it up, then sends the atomic
task automatic test_amo_own_copy();
  longint line;
  int sharers[$];
  int agent;
  int key;
  mesh_quiet_knobs();
  for (int state = 0; state < 4; state++) begin
    line = fresh_line();
    sharers.delete();
    case (state)
      0: begin
        make_sharers(line, NUM_PTRS > 1 ? 2 : 1, sharers);
        agent = sharers[0];
      end
      1: begin
        make_sharers(line, NUM_PTRS + 1, sharers);
        agent = sharers[0];
      end
      2: begin
        agent = other_agent(-1);
        make_owner(agent, line, 0);
      end
      default: begin
        agent = other_agent(-1);
        make_owner(agent, line, 1);
        do_store(agent, line);
      end
    endcase
    amo_flow(agent, line, $sformatf("atomic after giving up own copy, case %0d", state), 0, AMO_ADD, AMO_SIZE_64);
    flow(other_agent(agent), REQ_READ_UNIQUE, line, $sformatf("ReadUnique recall after case %0d", state));
  end
endtask

// RECALL UNDER A QUEUE OF ATOMICS
task automatic test_amo_recall();
  int ops[4] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_WRITE_PARTIAL};
  longint line;
  int keys[$];
  int used[$];
  int requester;
  int recall_key;
  int agent;
  int key;
  int queue_length;
  int snoops_before;
  mesh_quiet_knobs();
  queue_length = NUM_AGENTS_TB > 24 ? 8 : NUM_AGENTS_TB / 3;
  foreach (ops[i]) begin
    for (int round = 0; round < 3; round++) begin
      line = fresh_line();
      amo_run(other_agent(-1), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
      keys.delete();
      used.delete();
      requester = ops[i] >= REQ_READ_ONCE ? io_agent() : other_agent(-1);
      used.push_back(requester);

      // atomics ahead, the recall, atomics behind
      for (int k = 0; k < 2 * queue_length; k++) begin
        if (k == queue_length)
          recall_key = issue(requester, ops[i], line, -1, random_mask(), random_line());
        do agent = $urandom_range(NUM_AGENTS_TB - 1, 0); while (agent inside {used});
        used.push_back(agent);
        keys.push_back(issue_atomic(agent, $urandom_range(1, 0), amo_addr(line, AMO_SIZE_32 + k % 2), k % 2 ?
                                    AMO_ADD : $urandom_range(AMO_MAXU, 0), k % 2, -1, random_operand(),
                                    amo_now((line << OFFSET_W), AMO_SIZE_32)));
        if (round > 0) wait_cycles(round - 1);
      end
      snoops_before = snoops_of(line);
      wait_done(recall_key);
      foreach (keys[k]) wait_done(keys[k]);
      wait_cycles(30);

      case (ops[i])
        REQ_READ_SHARED, REQ_READ_UNIQUE: begin
          if (!reqs[recall_key].got_data || reqs[recall_key].rforwarded ||
              reqs[recall_key].rstate != (ops[i] == REQ_READ_SHARED ? LST_E : LST_M))
            fail($sformatf("%s recall: data %0d forwarded %0d state %0d", op_name(ops[i]), reqs[recall_key].got_data,
                           reqs[recall_key].rforwarded, reqs[recall_key].rstate));
          if (reqs[recall_key].snoops != 0) fail($sformatf("%s recall sent %0d snoops", op_name(ops[i]),
                                                           reqs[recall_key].snoops));
          // the atomics behind take the line back from the requester
          if (get_line(requester, line).state != LST_I)
            fail($sformatf("%s recall: atomics behind it left the requester in %0d", op_name(ops[i]),
                           get_line(requester, line).state));
          if (snoop_type_count[line] != (1 << SNP_INV_DATA))
            fail($sformatf("%s recall: snoop types %b, expected SnpInvData", op_name(ops[i]), snoop_type_count[line]));
        end
        REQ_READ_ONCE: begin
          if (!reqs[recall_key].got_data || reqs[recall_key].rstate != LST_I) fail("ReadOnce of a home-owned line");
          if (snoops_of(line) != snoops_before) fail("ReadOnce of a home-owned line caused snoops");
        end
        default: if (!reqs[recall_key].got_comp) fail("WritePartial of a home-owned line got no Comp");
      endcase
      snoop_type_count[line] = 0;
      $display("  case %s round %0d done", op_name(ops[i]), round);
    end
  end
endtask

// REPLACEMENT IN THE HOME BUFFER
task automatic test_amo_replace();
  longint lines[$];
  longint set_lines[$];
  int keys[$];
  longint writes_before;
  int agent;
  int set;
  int key;
  mesh_quiet_knobs();
  for (int i = 0; i < 40; i++) lines.push_back(fresh_line());
  writes_before = memory.aw_count;
  for (int pass = 0; pass < 3; pass++) begin
    foreach (lines[i]) begin
      agent = amo_free_agent(lines[i]);
      if (agent < 0) begin
        foreach (keys[k]) wait_done(keys[k]);
        keys.delete();
        agent = amo_free_agent(lines[i]);
      end
      keys.push_back(issue_atomic(agent, 0, amo_addr(lines[i], AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand()));
      // a few lines keep atomics queued while the buffer turns over
      if (i % 5 == 0) keys.push_back(issue_atomic(amo_free_agent(lines[i]), 0, amo_addr(lines[i], AMO_SIZE_32), AMO_XOR,
                                                  AMO_SIZE_32, random_operand()));
      if (keys.size() >= 12) begin
        foreach (keys[k]) wait_done(keys[k]);
        keys.delete();
      end
    end
  end
  foreach (keys[k]) wait_done(keys[k]);
  wait_quiet();
  $display("  home buffer write-backs: %0d memory writes for %0d lines", memory.aw_count - writes_before, lines.size());
  if (memory.aw_count - writes_before < 3 * (lines.size() - HOME_BUFFER_LINES))
    fail($sformatf("%0d memory writes over three passes on %0d lines, at least %0d expected", memory.aw_count -
                   writes_before, lines.size(), 3 * (lines.size() - HOME_BUFFER_LINES)));

  // every way of one set home owned, then misses victimize them
  set_lines.delete();
  set_lines.push_back(fresh_line());
  set = line_set(set_lines[0]);
  for (int i = 1; i < NUM_WAYS; i++) set_lines.push_back(line_in_set(set));
  foreach (set_lines[i]) amo_run(amo_free_agent(set_lines[i]), 0, amo_addr(set_lines[i], AMO_SIZE_32), AMO_ADD,
                                 AMO_SIZE_32, random_operand(), '0, key);
  writes_before = memory.aw_count;
  for (int i = 0; i < NUM_WAYS; i++) run(other_agent(-1), REQ_READ_UNIQUE, line_in_set(set), key);
  wait_quiet();
  if (memory.aw_count - writes_before < NUM_WAYS)
    fail($sformatf("%0d memory writes after %0d misses on a set of home-owned lines", memory.aw_count - writes_before,
                   NUM_WAYS));
  // the fills read back what the victims wrote
  foreach (set_lines[i]) amo_run(amo_free_agent(set_lines[i]), 0, amo_addr(set_lines[i], AMO_SIZE_64), AMO_XOR,
                                 AMO_SIZE_64, random_operand(), '0, key);
endtask

// MEMORY ERRORS
task automatic test_amo_errors();
  longint line;
  int sharers[$];
  int key;
  int owner;
  longint lines[$];
  mesh_quiet_knobs();

  // fill read error with no entry, a pointer S entry and a clean owner
  for (int state = 0; state < 3; state++) begin
    line = fresh_line();
    owner = other_agent(-1);
    case (state)
      1: make_sharers(line, NUM_PTRS > 1 ? 2 : 1, sharers);
      2: make_owner(owner, line, 0);
      default: ;
    endcase
    ref_set_error(line, state == 1 ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
    // the clean-owner case sends a CAS, so both atomic kinds see a failed fill
    amo_run(amo_free_agent(line), state == 2, amo_addr(line, AMO_SIZE_64), state == 2 ? 0 : AMO_ADD, AMO_SIZE_64,
            random_operand(), '0, key);
    if (reqs[key].rstatus != STS_DATA_ERR)
      fail($sformatf("atomic fill with a read error, case %0d: status %0d", state, reqs[key].rstatus));
    ref_set_home_owned(line, 0);
    ref_set_error(line, 0);
    // the entry was cleared, so a ReadUnique is served from memory without snoops
    flow(other_agent(owner), REQ_READ_UNIQUE, line, $sformatf("ReadUnique after failed fill, case %0d", state));
  end

  // write error on the recall write and on a home buffer replacement
  line = fresh_line();
  ref_set_error(line, REF_ERR_WR_SLVERR);
  amo_run(amo_free_agent(line), 1, amo_addr(line, AMO_SIZE_128), 0, AMO_SIZE_128, random_operand(), '0, key);
  run(other_agent(-1), REQ_READ_SHARED, line, key);
  if (!reqs[key].got_data || reqs[key].rstatus != STS_OK) fail("recall with a write error did not give CompData OK");
  line = fresh_line();
  ref_set_error(line, REF_ERR_WR_DECERR);
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_32), AMO_OR, AMO_SIZE_32, random_operand(), '0, key);
  for (int i = 0; i < HOME_BUFFER_LINES + 2; i++) begin
    lines.push_back(fresh_line());
    amo_run(amo_free_agent(lines[i]), 0, amo_addr(lines[i], AMO_SIZE_64), AMO_SWAP, AMO_SIZE_64, random_operand(),
            '0, key);
  end
  wait_quiet();
  if (memory.write_errors < 2) fail($sformatf("%0d memory write errors, 2 expected", memory.write_errors));
endtask

// RESET
task automatic test_amo_reset();
  int key;
  longint line;
  mesh_defaults();
  set_pool_random(16, 4);
  weight_atomic = 40;
  for (int round = 0; round < 3; round++) begin
    random_traffic(800 + 300 * round);
    reset_pulse(2 + round);
    resync_model();

    // an atomic sent with the first request credit
    line = pool[$urandom_range(pool.size() - 1, 0)];
    key = issue_atomic(io_agent(), round % 2, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(),
                       amo_now(amo_addr(line, AMO_SIZE_64), AMO_SIZE_64));
    wait_done(key, NUM_SETS + 5000);
    if (reqs[key].first_send - reset_end > NUM_SETS + 9)
      fail($sformatf("first atomic sent in cycle %0d", reqs[key].first_send - reset_end));
    if (!reqs[key].got_data) fail("atomic in the first cycle after reset got no result");
    random_traffic(1000);
    drain();
  end
endtask

// CORNER CASES
// The counted line is allocated first and every other way of its set after it, so the
// replacement bits name it as the next victim. A miss in the set and an atomic on the
// counted line are then sent close together in either order. Either lookup may come first,
// and each round must end with exactly one broadcast on the line.
task automatic test_amo_victim_broadcast();
  longint set_lines[$];
  longint line;
  longint miss;
  int sharers[$];
  int owners[$];
  int key_amo, key_miss;
  int victim_first;
  int amo_first;
  int htxn;
  int broadcast;
  int set;
  int gap;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  victim_first = 0;
  amo_first = 0;
  for (int round = 0; round < 16; round++) begin
    line = fresh_line();
    set = line_set(line);
    miss = line_in_set(set);
    make_sharers(line, NUM_PTRS + 1, sharers);
    fill_set(set, NUM_WAYS - 1, set_lines, owners);
    wait_quiet();

    trace_on = 1;
    snoop_trace.delete();
    gap = round % 4;
    if (round % 8 < 4) begin
      key_miss = issue(amo_free_agent(miss, 0), REQ_READ_SHARED, miss);
      wait_cycles(gap);
      key_amo = issue_atomic(io_agent(), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand());
    end else begin
      key_amo = issue_atomic(io_agent(), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand());
      wait_cycles(gap);
      key_miss = issue(amo_free_agent(miss, 0), REQ_READ_SHARED, miss);
    end
    wait_done(key_amo);
    wait_done(key_miss);
    wait_quiet();
    trace_on = 0;

    // one broadcast on the line, by the victim or by the atomic
    broadcast = 0;
    htxn = -1;
    foreach (snoop_trace[i]) begin
      if (snoop_trace[i].line != line) continue;
      if (snoop_trace[i].op != SNP_INV) fail($sformatf("round %0d: snoop %0d on the counted line", round,
                                                       snoop_trace[i].op));
      if (htxn >= 0 && snoop_trace[i].htxn != htxn)
        fail($sformatf("round %0d: snoops on the counted line from trackers %0d and %0d", round, htxn,
                       snoop_trace[i].htxn));
      htxn = snoop_trace[i].htxn;
      broadcast++;
    end
    if (broadcast != NUM_CA) fail($sformatf("round %0d: %0d SnpInv on the counted line, expected %0d", round,
                                            broadcast, NUM_CA));
    if (htxn >= NUM_TRK - 2) victim_first++;
    else if (htxn == reqs[key_amo].rhtxn) amo_first++;
    else fail($sformatf("round %0d: broadcast from tracker %0d, the atomic has %0d", round, htxn,
                        reqs[key_amo].rhtxn));
    $display("  round %0d (%s %0d cycles ahead): broadcast by tracker %0d, atomic tracker %0d", round,
             round % 8 < 4 ? "miss" : "atomic", gap, htxn, reqs[key_amo].rhtxn);
  end
  $display("  victim ahead of the atomic in %0d rounds, atomic first in %0d", victim_first, amo_first);
  if (victim_first == 0) fail("no round victimized the counted line while the atomic waited");
endtask

// an atomic to a line another agent holds dirty, also with its WriteBack crossing
task automatic test_amo_dirty_owner();
  longint line;
  int owner;
  int key_amo, key_wb;
  int cas;
  int size;
  longint addr;
  longint reads_before;
  mesh_quiet_knobs();
  for (int round = 0; round < 8; round++) begin
    line = fresh_line();
    owner = other_agent(-1);
    make_owner(owner, line, 1);
    do_store(owner, line);
    reads_before = memory.ar_count;
    snoop_type_count[line] = 0;
    cas = round % 4 >= 2;
    size = cas ? round % 3 : round % 2;
    addr = amo_addr(line, size);
    key_amo = issue_atomic(round % 2 ? io_agent() : other_agent(owner), cas, addr, AMO_ADD, size, random_operand(),
                           amo_now(addr, size));
    key_wb = -1;
    if (round >= 4) begin
      wait_cycles(round - 4);
      if (get_line(owner, line).state == LST_M) key_wb = issue(owner, REQ_WRITE_BACK, line);
      else $display("  round %0d: the snoop reached the owner first, no WriteBack crosses", round);
    end
    wait_done(key_amo);
    if (key_wb >= 0) wait_done(key_wb);
    wait_quiet();
    if (snoop_type_count[line] != (1 << SNP_INV_DATA))
      fail($sformatf("round %0d: snoop types %b on a dirty line, expected SnpInvData", round, snoop_type_count[line]));
    if (round < 4 && memory.ar_count != reads_before)
      fail($sformatf("round %0d: the fill read memory although the owner sent its dirty line", round));
    if (key_wb >= 0 && reqs[key_wb].wb_reply != 1)
      fail($sformatf("round %0d: WriteBack crossing the atomic's SnpInvData got reply %0d", round,
                     reqs[key_wb].wb_reply));
  end
endtask

// many atomics on one word and its neighbours at once
task automatic test_amo_same_word();
  longint line;
  longint base;
  int keys[$];
  int agent;
  int size;
  int cas;
  for (int round = 0; round < 20; round++) begin
    // results reach their agents out of order in the second half, so the order check has
    // several atomics to perform ahead of one result
    if (round < 10) mesh_quiet_knobs();
    else begin
      mesh_defaults();
      delay_max[IN_DAT] = 40;
    end
    line = fresh_line();
    base = (line << OFFSET_W) | longint'(16 * $urandom_range(3, 0));
    keys.delete();
    for (int k = 0; k < 16 && k < NUM_AGENTS_TB; k++) begin
      agent = amo_free_agent(line);
      if (agent < 0) break;
      cas = $urandom_range(3, 0) == 0;
      size = cas ? $urandom_range(2, 0) : $urandom_range(1, 0);
      keys.push_back(issue_atomic(agent, cas, base + longint'(round % 2 ? (size == 0 ? 4 * $urandom_range(3, 0) :
                                                                           size == 1 ? 8 * $urandom_range(1, 0) : 0) :
                                                              0), $urandom_range(AMO_MAXU, 0), size, -1,
                                  random_operand(), amo_now(base, size)));
    end
    foreach (keys[k]) wait_done(keys[k]);
  end
endtask

// malformed atomics only are refused
task automatic test_atomic_error();
  longint line;
  longint addr;
  int key;
  int agent;
  mesh_quiet_knobs();
  for (int kind = 0; kind < 2; kind++) begin
    for (int cas = 0; cas < 2; cas++) begin
      for (int size = 0; size < 4; size++) begin
        line = fresh_line();
        agent = kind ? io_agent() : other_agent(-1);
        addr = (line << OFFSET_W) | longint'(16 * $urandom_range(3, 0));
        if (amo_malformed(cas, addr, cas ? 0 : AMO_ADD, size)) refuse_atomic(agent, cas, addr, AMO_ADD, size);
        else begin
          amo_run(agent, cas, addr, AMO_ADD, size, random_operand(), amo_now(addr, size), key);
          if (!reqs[key].got_data || reqs[key].rstatus != STS_OK)
            fail($sformatf("well-formed atomic cas %0d size %0d was not performed", cas, size));
          // misaligned within the operand size
          if (size < 3) refuse_atomic(agent, cas, addr | longint'($urandom_range(amo_bytes(size) - 1, 1)), AMO_ADD, size);
        end
      end
      if (!cas) for (int op = AMO_MAXU + 1; op < 16; op++)
        refuse_atomic(kind ? io_agent() : other_agent(-1), 0, amo_addr(fresh_line(), AMO_SIZE_32), op, AMO_SIZE_32);
    end
  end
endtask

task automatic refuse_atomic(int agent, int cas, longint addr, int amo_op, int amo_size);
  int key;
  longint accesses;
  longint snoops;
  accesses = memory.ar_count + memory.aw_count;
  snoops = flits_seen[IN_SNP];
  key = issue_atomic(agent, cas, addr, amo_op, amo_size, -1, random_operand(), random_operand());
  if (!reqs[key].expect_error) fail($sformatf("testbench counts atomic op %0d size %0d at %h as well formed", amo_op,
                                              amo_size, addr));
  wait_done(key);
  wait_cycles(20);
  if (memory.ar_count + memory.aw_count != accesses || flits_seen[IN_SNP] != snoops)
    fail($sformatf("refused atomic op %0d size %0d at %h caused memory or snoop traffic", amo_op, amo_size, addr));
endtask

// CASES FROM THE PROTOCOL MODELS
// A's second atomic is sent as soon as its first result is back, while B waits behind A's fill.
task automatic test_amo_chained();
  longint line;
  longint addr;
  int a, b;
  int key_a1, key_b, key_a2;
  mesh_quiet_knobs();
  memory.read_latency = 200;
  for (int round = 0; round < 4; round++) begin
    line = fresh_line();
    addr = amo_addr(line, AMO_SIZE_64);
    a = round % 2 ? io_agent() : other_agent(-1);
    do b = round % 2 ? other_agent(-1) : io_agent(); while (b == a);
    key_a1 = issue_atomic(a, 0, addr, AMO_SWAP, AMO_SIZE_64, -1, 128'h1111);
    wait_cycles(5 + round);
    key_b = issue_atomic(b, 0, addr, AMO_SWAP, AMO_SIZE_64, -1, 128'h2222);
    wait_done(key_a1);
    key_a2 = issue_atomic(a, 0, addr, AMO_SWAP, AMO_SIZE_64, -1, 128'h3333);
    wait_done(key_b);
    wait_done(key_a2);
    if (reqs[key_b].rdata[63:0] != 64'h1111 || reqs[key_a2].rdata[63:0] != 64'h2222)
      fail($sformatf("round %0d: B returned %h and A's second atomic %h, expected 1111 and 2222", round,
                     reqs[key_b].rdata[63:0], reqs[key_a2].rdata[63:0]));
  end
  memory.read_latency = 40;
endtask

// A directory victim takes a home-owned line while an atomic on it waits for its operand.
task automatic test_amo_victim_queued();
  longint line;
  longint addr;
  int key;
  int key_held;
  int keys[$];
  mesh_quiet_knobs();
  for (int round = 0; round < 3; round++) begin
    line = fresh_line();
    addr = amo_addr(line, AMO_SIZE_64);
    amo_run(amo_free_agent(line), 0, addr, AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
    key_held = issue_atomic(amo_free_agent(line), 0, addr, AMO_XOR, AMO_SIZE_64, -1, random_operand());
    reqs[key_held].data_delay = 300 + 100 * round;
    keys.delete();
    for (int i = 0; i < NUM_WAYS + 2; i++)
      keys.push_back(issue(other_agent(-1), REQ_READ_UNIQUE, line_in_set(line_set(line))));
    wait_done(key_held);

    // a second wave replaces the line once nothing holds it, and an atomic arrives among it
    for (int i = 0; i < NUM_WAYS; i++)
      keys.push_back(issue(other_agent(-1), REQ_READ_UNIQUE, line_in_set(line_set(line))));
    key = issue_atomic(amo_free_agent(line), 0, addr, AMO_ADD, AMO_SIZE_64, -1, random_operand());
    foreach (keys[i]) wait_done(keys[i]);
    wait_done(key);
    wait_quiet();
    run(io_agent(), REQ_READ_ONCE, line, key);
  end
endtask

// A WritePartial holds a resident line with its data held back while atomics to 33 new lines
// turn the home buffer over.
task automatic test_amo_replace_held();
  longint line;
  longint others[$];
  int key;
  int key_write;
  int keys[$];
  mesh_quiet_knobs();
  line = fresh_line();
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  key_write = issue(io_agent(), REQ_WRITE_PARTIAL, line, -1, random_mask(), random_line());
  reqs[key_write].data_delay = 800;
  for (int i = 0; i < HOME_BUFFER_LINES + 1; i++) begin
    others.push_back(fresh_line());
    keys.push_back(issue_atomic(amo_free_agent(others[i]), 0, amo_addr(others[i], AMO_SIZE_32), AMO_ADD, AMO_SIZE_32,
                                random_operand()));
    if (keys.size() == 8) begin
      foreach (keys[k]) wait_done(keys[k]);
      keys.delete();
    end
  end
  foreach (keys[k]) wait_done(keys[k]);
  wait_done(key_write);
  run(io_agent(), REQ_READ_ONCE, line, key);
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
endtask

// The home buffer replaces its least recently used line while a miss in that line's set,
// whose other ways are all held, looks for a victim in the same cycles.
task automatic test_amo_replace_race();
  longint line;
  longint set_lines[$];
  int owners[$];
  longint others[$];
  longint miss;
  int holds[$];
  int key;
  int key_miss;
  int key_new;
  int set;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  for (int round = 0; round < 3; round++) begin
    line = fresh_line();
    set = line_set(line);
    miss = line_in_set(set);
    amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
    fill_set(set, NUM_WAYS - 1, set_lines, owners);
    others.delete();
    for (int i = 0; i < HOME_BUFFER_LINES - 1; i++) begin
      others.push_back(fresh_line());
      amo_run(amo_free_agent(others[i]), 0, amo_addr(others[i], AMO_SIZE_32), AMO_OR, AMO_SIZE_32, random_operand(),
              '0, key);
    end
    wait_quiet();

    // the other ways are held by forward snoops whose answers come late
    answer_delay = 300;
    holds.delete();
    foreach (set_lines[i]) holds.push_back(issue(amo_free_agent(set_lines[i], 0), REQ_READ_SHARED, set_lines[i]));
    wait_cycles(20);
    answer_delay = 0;
    counted_line = line;
    counted_writes = 0;
    others.push_back(fresh_line());
    key_new = issue_atomic(io_agent(), 0, amo_addr(others[$], AMO_SIZE_32), AMO_ADD, AMO_SIZE_32, random_operand());
    wait_cycles(round);
    key_miss = issue(amo_free_agent(miss, 0), REQ_READ_SHARED, miss);
    wait_done(key_new);
    wait_done(key_miss);
    foreach (holds[i]) wait_done(holds[i]);
    wait_quiet();
    if (counted_writes != 1)
      fail($sformatf("round %0d: %0d memory writes of the replaced line %h, expected 1", round, counted_writes, line));
    counted_line = -1;
    run(amo_free_agent(line, 0), REQ_READ_SHARED, line, key);
  end
endtask

// A ReadShared recalls a line behind two queued atomics, the second with its operand held back.
task automatic test_amo_recall_queued();
  longint line;
  longint addr;
  int key;
  int key_first;
  int key_second;
  int key_read;
  mesh_quiet_knobs();
  for (int round = 0; round < 4; round++) begin
    line = fresh_line();
    addr = amo_addr(line, AMO_SIZE_64);
    amo_run(amo_free_agent(line), 0, addr, AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
    key_first = issue_atomic(amo_free_agent(line), 0, addr, AMO_ADD, AMO_SIZE_64, -1, random_operand());
    key_second = issue_atomic(amo_free_agent(line), round % 2, addr, AMO_XOR, AMO_SIZE_64, -1, random_operand(),
                              amo_now(addr, AMO_SIZE_64));
    reqs[key_second].data_delay = 200 + 50 * round;
    key_read = issue(amo_free_agent(line, 0), REQ_READ_SHARED, line);
    wait_done(key_read);
    wait_done(key_first);
    wait_done(key_second);
    if (reqs[key_read].done_cycle < reqs[key_second].done_cycle || reqs[key_read].rstate != LST_E ||
        reqs[key_read].rforwarded)
      fail($sformatf("round %0d: ReadShared done in cycle %0d with state %0d, second atomic done in cycle %0d", round,
                     reqs[key_read].done_cycle - reset_end, reqs[key_read].rstate,
                     reqs[key_second].done_cycle - reset_end));
  end
endtask

// ISSUE PICK
// A queued atomic on the tracker picked last and a filling atomic on another line become
// ready for issue. The queued atomic's operand delay sweeps across the fill, so one round
// has both ready in the same cycle, where the round-robin pick must take the other tracker.
task automatic test_amo_issue_tie();
  longint line;
  longint other;
  int key;
  int key_queued;
  int key_fill;
  int queued_first;
  int fill_first;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  line = fresh_line();
  queued_first = 0;
  fill_first = 0;
  for (int delay = 0; delay < 160; delay++) begin
    // every tracker is free, so this atomic is picked on tracker 0
    wait_quiet();
    wait_cycles(20);
    amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0,
            key);
    wait_quiet();
    wait_cycles(20);

    other = fresh_line();
    key_queued = issue_atomic(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1,
                              random_operand());
    reqs[key_queued].data_delay = delay;
    key_fill = issue_atomic(amo_free_agent(other), 0, amo_addr(other, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1,
                            random_operand());
    reqs[key_fill].data_delay = 0;
    wait_done(key_queued);
    wait_done(key_fill);
    if (reqs[key_queued].done_cycle < reqs[key_fill].done_cycle) queued_first++;
    else if (reqs[key_fill].done_cycle < reqs[key_queued].done_cycle) fill_first++;

    // the filled line leaves the home buffer again
    run(amo_free_agent(other, 0), REQ_READ_SHARED, other, key);
  end
  $display("issue tie sweep: queued atomic first in %0d rounds, filled atomic first in %0d", queued_first,
           fill_first);
  if (queued_first == 0 || fill_first == 0) fail("the operand delays did not sweep across the fill");
endtask

// PERFORMANCE
// 64 agents keep one AMOADD each in flight on one resident line.
task automatic test_amo_throughput();
  longint line;
  int agents[$];
  int keys[$];
  int key;
  longint start;
  longint results_before;
  int window;
  real rate;
  mesh_quiet_knobs();
  mesh_depth = 31;
  data_delay_max = 0;
  memory.ready_rate = 1000;
  window = 5000;
  line = fresh_line();
  for (int a = 0; a < 64 && a < NUM_AGENTS_TB; a++) agents.push_back(a);
  amo_run(agents[0], 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, 128'd1, '0, key);
  foreach (agents[i]) keys.push_back(-1);

  start = now;
  results_before = 0;
  while (now - start < window + 500) begin
    if (now - start == 500) results_before = amo_results;
    foreach (agents[i])
      if (keys[i] < 0 || reqs[keys[i]].phase == RQ_DONE)
        keys[i] = issue_atomic(agents[i], 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, 128'd1);
    @(negedge clk);
  end
  rate = real'(amo_results - results_before) / real'(window);
  if (perf_target_applies()) perf("amo_rate", rate, ">=", 0.5, rate >= 0.5);
  else perf_info("amo_rate", rate, ">=", 0.5);
  foreach (keys[i]) wait_done(keys[i]);
endtask

// RANDOM
task automatic test_amo_random();
  mesh_defaults();
  set_pool_random(24, 6);
  weight_atomic = 30;
  random_traffic(10000);

  // the same mix under backpressure
  for (int c = 0; c < 4; c++) delay_max[c] = 12;
  withhold_rate = 40;
  withhold_max = 150;
  send_gap_rate = 300;
  answer_delay = 20;
  data_delay_max = 30;
  memory.random_latency = 1;
  memory.ready_rate = 300;
  memory.r_gap_rate = 300;
  memory.b_delay_max = 300;
  random_traffic(10000);
endtask

// TEST SELECTION
task automatic run_test_amo(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_amo_ops": test_amo_ops();
    "top_amo_miss_flows": test_amo_miss_flows();
    "top_amo_own_copy": test_amo_own_copy();
    "top_amo_recall": test_amo_recall();
    "top_amo_replace": test_amo_replace();
    "top_amo_errors": test_amo_errors();
    "top_amo_reset": test_amo_reset();
    "top_amo_victim_broadcast": test_amo_victim_broadcast();
    "top_amo_dirty_owner": test_amo_dirty_owner();
    "top_amo_same_word": test_amo_same_word();
    "top_amo_throughput": test_amo_throughput();
    "top_amo_random": test_amo_random();
    "top_atomic_error": test_atomic_error();
    "top_amo_chained": test_amo_chained();
    "top_amo_victim_queued": test_amo_victim_queued();
    "top_amo_replace_held": test_amo_replace_held();
    "top_amo_replace_race": test_amo_replace_race();
    "top_amo_recall_queued": test_amo_recall_queued();
    "top_amo_issue_tie": test_amo_issue_tie();
    default: found = 1'b0;
  endcase
endtask
