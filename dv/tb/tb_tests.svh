// TEST HELPERS
int seed;
longint watch_line;  // line whose first ARVALID is timed
longint watch_ar;
int upgrade_keys[$];
int retries_seen;
int case_set;  // next set for a directed case, so cases never share a set

task automatic wait_cycles(int count);
  repeat (count) @(negedge clk);
endtask

task automatic reset_pulse(int cycles);
  @(negedge clk);
  rst = 1'b1;
  apb_idle();
  repeat (cycles) @(negedge clk);
  rst = 1'b0;
endtask

// reset and wait for the request credits
task automatic do_reset();
  longint start;
  reset_pulse(4);
  start = now;
  while (tb_credit_pulses[OUT_REQ] < 8 && now - start < NUM_SETS + 200) @(negedge clk);
  if (tb_credit_pulses[OUT_REQ] < 8)
    fail($sformatf("only %0d request credits %0d cycles after reset", tb_credit_pulses[OUT_REQ], now - start));
  if (tb_credit_pulses[OUT_RSP] != 8 || tb_credit_pulses[OUT_DAT] != 8)
    fail($sformatf("%0d response and %0d data credits after reset, expected 8 each", tb_credit_pulses[OUT_RSP],
                   tb_credit_pulses[OUT_DAT]));
endtask

task automatic wait_done(int key, int limit = 50000);
  /*verilator no_inline_task*/
  longint start;
  start = now;
  while (reqs[key].phase != RQ_DONE && now - start < limit && !test_over) @(negedge clk);
  if (reqs[key].phase != RQ_DONE)
    fail($sformatf("request %0d of agent %0d line %h not done after %0d cycles", reqs[key].op, reqs[key].agent,
                   reqs[key].line, limit));
endtask

task automatic drain(int limit = 200000);
  /*verilator no_inline_task*/
  longint start;
  traffic_on = 0;
  start = now;
  while (!(open_requests_fast() == 0 && mesh_idle() && data_wait.size() == 0 && memory.idle()) &&
         now - start < limit && !test_over)
    @(negedge clk);
  if (open_requests_fast() != 0 || !mesh_idle()) begin
    fail($sformatf("%0d requests still open %0d cycles after traffic stopped", open_requests_fast(), limit));
    report_open(10);
  end
  wait_cycles(20);
endtask

task automatic run(int agent, int op, longint line, output int key);
  /*verilator no_inline_task*/
  key = issue(agent, op, line);
  wait_done(key);
endtask

function automatic longint fresh_line();
  longint line;
  line = make_line(longint'($urandom_range(32'hfff_ffff, 1)), case_set);
  case_set = (case_set + 1) % NUM_SETS;
  return line;
endfunction

function automatic longint line_in_set(int set);
  return make_line(longint'($urandom_range(32'hfff_ffff, 1)), set);
endfunction

function automatic int other_agent(int a, int b = -1, int c = -1);
  int x;
  do x = $urandom_range(NUM_CA - 1, 0); while (x == a || x == b || x == c);
  return x;
endfunction

function automatic int io_agent();
  return NUM_CA + $urandom_range(NUM_IO - 1, 0);
endfunction

// owner in E, or in M after a store
task automatic make_owner(int agent, longint line, bit dirty);
  /*verilator no_inline_task*/
  int key;
  run(agent, REQ_READ_UNIQUE, line, key);
  if (dirty) do_store(agent, line);
endtask

// count sharers in S, the first two through forwarding
task automatic make_sharers(longint line, int count, output int agents[$]);
  int key;
  int a;
  agents.delete();
  for (int i = 0; i < count; i++) begin
    do a = $urandom_range(NUM_CA - 1, 0); while (a inside {agents});
    agents.push_back(a);
    run(a, REQ_READ_SHARED, line, key);
  end
endtask

// expected outcome from the model, checked against what the ports showed
task automatic flow(int agent, int op, longint line, string label, bit [63:0] mask = '1);
  /*verilator no_inline_task*/
  int grant, snoop, count, reply;
  int key;
  req_t r;
  cline_t c;
  ref_predict(line, agent, op, grant, snoop, count, reply);
  if (reply == REPLY_MEMORY && (ref_error(line) & 3)) grant = LST_I;
  snoop_type_count[line] = 0;
  key = issue(agent, op, line, -1, mask, random_line());
  wait_done(key);
  wait_cycles(30);
  r = reqs[key];
  c = get_line(agent, line);
  if (r.snoops != count) fail($sformatf("%s: %0d snoops, expected %0d", label, r.snoops, count));
  if (count > 0 && snoop_type_count[line] != (1 << snoop))
    fail($sformatf("%s: snoop types %b, expected type %0d", label, snoop_type_count[line], snoop));
  case (reply)
    REPLY_MEMORY: if (!r.got_data || r.rforwarded) fail($sformatf("%s: expected CompData from the home", label));
    REPLY_FORWARD: if (!r.got_data || !r.rforwarded) fail($sformatf("%s: expected CompData from the owner", label));
    REPLY_COMP_DBID: if (r.wb_reply != 2) fail($sformatf("%s: expected CompDBIDResp", label));
    default: if (!r.got_comp || r.got_data) fail($sformatf("%s: expected Comp without data", label));
  endcase
  if (grant >= 0 && agent < NUM_CA && op != REQ_READ_ONCE && c.state != grant)
    fail($sformatf("%s: agent %0d ends in %0d, expected %0d", label, agent, c.state, grant));
  if (op == REQ_READ_ONCE && r.rstate != LST_I && r.rstatus == STS_OK)
    fail($sformatf("%s: ReadOnce granted %0d", label, r.rstate));
  if (reply == REPLY_MEMORY && r.got_data && r.rstatus != ((ref_error(line) & 3) ? STS_DATA_ERR : STS_OK))
    fail($sformatf("%s: CompData status %0d", label, r.rstatus));
  $display("  case %s: snoops %0d reply %0d state %0d", label, r.snoops, reply, c.state);
endtask

// END OF TEST
task automatic finish_test();
  int bad;
  drain();
  amo_recall_all();
  bad = copies_check();
  if (bad) fail($sformatf("%0d agent copies differ from the model", bad));
  bad = memory.check_memory();
  if (bad) fail($sformatf("%0d memory lines differ from the model", bad));
  $display("requests %0d, loads checked %0d, grant checks %0d, memory reads %0d writes %0d", requests_done,
           loads_checked, qos_checks, memory.ar_count, memory.aw_count);
`ifndef GATE_LEVEL
  $display("RREADY stall cycles %0d, atomic operand beats beside a valid R beat %0d", dut.rready_check.stalls,
           dut.rready_check.operands_beside_r);
`endif
  end_test();
endtask

function automatic void set_pool_random(int lines, int sets);
  int base;
  pool.delete();
  base = $urandom_range(NUM_SETS - 1, 0);
  for (int i = 0; i < lines; i++) pool.push_back(line_in_set((base + i % sets) % NUM_SETS));
endfunction

task automatic random_traffic(int cycles);
  traffic_on = 1;
  wait_cycles(cycles);
  traffic_on = 0;
endtask

// DIRECTED TESTS
task automatic test_smoke();
  int key;
  int a, b, io;
  longint line;
  bit [APB_DATA_W-1:0] rdata;
  bit slverr;
  apb_access(0, 12'h000, '0, rdata, slverr);
  if (slverr !== 1'b0 || rdata !== MKH_ID_RESET) fail($sformatf("ID read %h, PSLVERR %b", rdata, slverr));
  apb_check_unmapped(1, 12'h0FC);
  mesh_quiet_knobs();
  a = other_agent(-1);
  b = other_agent(a);
  io = io_agent();
  line = fresh_line();
  flow(a, REQ_READ_SHARED, line, "ReadShared miss");
  flow(b, REQ_READ_SHARED, line, "ReadShared owned");
  flow(b, REQ_UPGRADE, line, "Upgrade pointer S");
  do_store(b, line);
  flow(io, REQ_READ_ONCE, line, "ReadOnce owned dirty");
  flow(b, REQ_WRITE_BACK, line, "WriteBack owner");
  flow(io, REQ_WRITE_PARTIAL, line, "WritePartial no entry", random_mask());
  flow(a, REQ_READ_UNIQUE, line, "ReadUnique miss");
  flow(a, REQ_EVICT, line, "Evict owner");
  mesh_defaults();
  set_pool_random(16, 4);
  random_traffic(2000);
endtask

// each request kind against each directory state
task automatic test_flows();
  longint line;
  int sharers[$];
  int r, io, owner;
  string state_name[5] = '{"none", "pointer S", "counted S", "owner E", "owner M"};
  mesh_quiet_knobs();
  for (int state = 0; state < 5; state++) begin
    for (int op = 0; op <= REQ_WRITE_PARTIAL; op++) begin
      if (op == REQ_UPGRADE && !(state inside {1, 2})) continue;
      if (op == REQ_WRITE_BACK && state != 4) continue;
      if (op == REQ_EVICT && (state == 0 || state == 4)) continue;
      line = fresh_line();
      owner = $urandom_range(NUM_CA - 1, 0);
      sharers.delete();
      case (state)
        1: make_sharers(line, NUM_PTRS > 1 ? 2 : 1, sharers);
        2: make_sharers(line, NUM_PTRS + 1, sharers);
        3: make_owner(owner, line, 0);
        4: make_owner(owner, line, 1);
        default: ;
      endcase
      if (state == 1 && sharers.size() == 1) begin
        // a single reader holds E, so a second one makes the pointer list
        r = other_agent(sharers[0]);
        flow(r, REQ_READ_SHARED, line, "setup second sharer");
        sharers.push_back(r);
      end
      io = io_agent();
      case (op)
        REQ_READ_ONCE, REQ_WRITE_PARTIAL: r = io;
        REQ_UPGRADE, REQ_EVICT: r = state inside {1, 2} ? sharers[0] : owner;
        REQ_WRITE_BACK: r = owner;
        default: r = other_agent(owner, sharers.size() > 0 ? sharers[0] : -1);
      endcase
      if ((op == REQ_READ_SHARED || op == REQ_READ_UNIQUE) && r inside {sharers}) continue;
      flow(r, op, line, $sformatf("%s on %s", op_name(op), state_name[state]), random_mask());
    end
  end
endtask

function automatic string op_name(int op);
  case (op)
    REQ_READ_SHARED: return "ReadShared";
    REQ_READ_UNIQUE: return "ReadUnique";
    REQ_UPGRADE: return "Upgrade";
    REQ_WRITE_BACK: return "WriteBack";
    REQ_EVICT: return "Evict";
    REQ_READ_ONCE: return "ReadOnce";
    REQ_WRITE_PARTIAL: return "WritePartial";
    REQ_ATOMIC_ALU: return "AtomicAlu";
    REQ_ATOMIC_CAS: return "AtomicCas";
    default: return "opcode";
  endcase
endfunction

// issue two requests in consecutive cycles, the first reaching the home first
task automatic issue_pair(int agent_a, int op_a, longint line_a, int agent_b, int op_b, longint line_b, int gap_cycles,
                          output int key_a, output int key_b, input bit [63:0] mask = '1);
  key_a = issue(agent_a, op_a, line_a, -1, mask, random_line());
  wait_cycles(gap_cycles);
  key_b = issue(agent_b, op_b, line_b, -1, mask, random_line());
  wait_done(key_a);
  wait_done(key_b);
  wait_cycles(30);
endtask

// the owner evicts while a forward snoop is on its way, and declines or forwards
task automatic test_fwd_not_forwarded();
  int a, r, ka, kr;
  longint line;
  int ops[3] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE};
  mesh_quiet_knobs();
  for (int forward = 0; forward < 2; forward++) begin
    decline_rate = forward ? 0 : 1000;
    foreach (ops[i]) begin
      line = fresh_line();
      a = other_agent(-1);
      r = ops[i] == REQ_READ_ONCE ? io_agent() : other_agent(a);
      make_owner(a, line, 0);
      // the snoop is held in the mesh until the Evict is out, and the Comp longer still
      hold_crossing(1);
      issue_pair(r, ops[i], line, a, REQ_EVICT, line, 12, kr, ka);
      hold_crossing(0);
      if (reqs[kr].rforwarded != forward)
        fail($sformatf("%s with an evicting owner that %s: CompData came from the %s", op_name(ops[i]),
                       forward ? "forwards" : "declines", reqs[kr].rforwarded ? "owner" : "home"));
      if (reqs[kr].snoops != 1) fail($sformatf("%s: %0d snoops, expected 1", op_name(ops[i]), reqs[kr].snoops));
      flow(other_agent(a, r), REQ_READ_UNIQUE, line, $sformatf("ReadUnique after %s fallback", op_name(ops[i])));
    end
  end
endtask

// an Evict that arrives after a ReadShared of the same line is served after it
task automatic test_evict_order();
  int a, r, ka, kr;
  longint line;
  mesh_quiet_knobs();
  decline_rate = 1000;
  for (int gap_cycles = 1; gap_cycles <= 4; gap_cycles++) begin
    line = fresh_line();
    a = other_agent(-1);
    r = other_agent(a);
    make_owner(a, line, 0);
    issue_pair(r, REQ_READ_SHARED, line, a, REQ_EVICT, line, gap_cycles, kr, ka);
    // The ReadShared snoops the owner and ends in S (the evicting owner declines,
    // so the home falls back to memory), or, when it waited in the line's chain
    // and the Evict passed it, it is served from memory with E. Nothing else.
    if (reqs[kr].snoops == 1) begin
      if (reqs[kr].rstate != LST_S)
        fail($sformatf("snooped ReadShared (gap %0d) ended with state %0d, forwarded %0d, expected S",
                       gap_cycles, reqs[kr].rstate, reqs[kr].rforwarded));
    end else if (reqs[kr].snoops == 0) begin
      if (reqs[kr].rforwarded || reqs[kr].rstate != LST_E)
        fail($sformatf("ReadShared passed by the Evict (gap %0d) ended with state %0d, forwarded %0d, expected E from memory",
                       gap_cycles, reqs[kr].rstate, reqs[kr].rforwarded));
    end else begin
      fail($sformatf("ReadShared sent in cycle %0d, owner's Evict in cycle %0d: %0d snoops",
                     reqs[kr].first_send - reset_end, reqs[ka].first_send - reset_end, reqs[kr].snoops));
    end
  end
endtask

// an Evict crossing a snoop, with the snoop first and with the Comp first
task automatic test_evict_cross_snoop();
  int a, b, c, ka, kb;
  longint line;
  int sharers[$];
  mesh_quiet_knobs();
  for (int order = 0; order < 2; order++) begin
    for (int forward = 0; forward < 2; forward++) begin
      decline_rate = forward ? 0 : 1000;
      line = fresh_line();
      a = other_agent(-1);
      b = other_agent(a);
      make_owner(a, line, 0);
      hold_crossing(order ? 2 : 1);
      issue_pair(b, REQ_READ_SHARED, line, a, REQ_EVICT, line, 12, kb, ka);
      hold_crossing(0);
      flow(other_agent(a, b), REQ_READ_UNIQUE, line, $sformatf("ReadUnique after crossing, order %0d", order));

      line = fresh_line();
      make_sharers(line, 2, sharers);
      c = other_agent(sharers[0], sharers[1]);
      hold_crossing(order ? 2 : 1);
      issue_pair(c, REQ_READ_UNIQUE, line, sharers[0], REQ_EVICT, line, 12, kb, ka);
      hold_crossing(0);
      flow(sharers[1], REQ_READ_SHARED, line, $sformatf("ReadShared after sharer crossing, order %0d", order));
    end
  end
endtask

// Mode 1 delivers snoops 30 cycles late and Comps 80 cycles late, so an Evict sent 12 cycles
// after the request is outstanding when the snoop arrives. Mode 2 delivers snoops 80 cycles
// late, so the Evict's Comp arrives first. Mode 0 restores the quiet mesh.
function automatic void hold_crossing(int mode);
  delay_min[IN_SNP] = mode == 1 ? 30 : mode == 2 ? 80 : 0;
  delay_max[IN_SNP] = delay_min[IN_SNP];
  delay_min[IN_RSP] = mode == 1 ? 80 : 0;
  delay_max[IN_RSP] = delay_min[IN_RSP];
endfunction

// a WriteBack that meets SnpFwdShared gets the fix-up pass
task automatic test_evicting_fixup();
  int a, b, ka, kb;
  longint line;
  mesh_quiet_knobs();
  repeat (4) begin
    line = fresh_line();
    a = other_agent(-1);
    b = other_agent(a);
    make_owner(a, line, 1);
    issue_pair(b, REQ_READ_SHARED, line, a, REQ_WRITE_BACK, line, 1, kb, ka);
    if (reqs[ka].wb_reply != 1) fail("WriteBack crossing SnpFwdShared did not get Comp");
    flow(other_agent(a, b), REQ_READ_UNIQUE, line, "ReadUnique after the fix-up");
  end
endtask

// a WriteBack crossing each snoop type
task automatic test_writeback_cross_snoop();
  int a, r, ka, kr;
  longint line;
  int ops[4] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_WRITE_PARTIAL};
  int replies[4] = '{1, 1, 2, 1};
  mesh_quiet_knobs();
  foreach (ops[i]) begin
    for (int mask_kind = 0; mask_kind < 2; mask_kind++) begin
      line = fresh_line();
      a = other_agent(-1);
      r = ops[i] >= REQ_READ_ONCE ? io_agent() : other_agent(a);
      make_owner(a, line, 1);
      issue_pair(r, ops[i], line, a, REQ_WRITE_BACK, line, 1, kr, ka, mask_kind ? random_mask() : '1);
      if (reqs[ka].wb_reply != replies[i])
        fail($sformatf("WriteBack crossing %s got reply %0d, expected %0d", op_name(ops[i]), reqs[ka].wb_reply,
                       replies[i]));
      flow(other_agent(a, r), REQ_READ_SHARED, line, $sformatf("ReadShared after WriteBack crossed %s",
                                                               op_name(ops[i])));
    end
  end
endtask

// an Upgrade whose copy is invalidated while it waits
task automatic test_upgrade_lost_copy();
  int sharers[$];
  int ka, kb;
  longint line;
  int first_ops[3] = '{REQ_READ_UNIQUE, REQ_UPGRADE, REQ_WRITE_PARTIAL};
  mesh_quiet_knobs();
  foreach (first_ops[i]) begin
    line = fresh_line();
    make_sharers(line, 2, sharers);
    issue_pair(first_ops[i] == REQ_WRITE_PARTIAL ? io_agent() : sharers[1], first_ops[i], line, sharers[0],
               REQ_UPGRADE, line, 1, kb, ka);
    if (!reqs[ka].got_data) fail($sformatf("Upgrade that lost its copy to %s was answered without data",
                                           op_name(first_ops[i])));
    if (get_line(sharers[0], line).state != LST_E && get_line(sharers[0], line).state != LST_M)
      fail("Upgrade that lost its copy does not end in E or M");
  end
endtask

// a partial write against a clean and a dirty owner, in both data orders
task automatic test_partial_write_owner();
  int a, io, ka, kw;
  longint line;
  mesh_quiet_knobs();
  for (int owner_kind = 0; owner_kind < 3; owner_kind++) begin
    for (int order = 0; order < 2; order++) begin
      for (int full = 0; full < 2; full++) begin
        line = fresh_line();
        a = other_agent(-1);
        io = io_agent();
        make_owner(a, line, owner_kind == 1);
        // order 0 sends the write data first, order 1 the owner's answer first
        data_delay_min = order ? 60 : 0;
        data_delay_max = order ? 60 : 0;
        answer_delay = order ? 0 : 60;
        if (owner_kind == 2) begin
          decline_rate = 1000;
          hold_crossing(1);
          issue_pair(io, REQ_WRITE_PARTIAL, line, a, REQ_EVICT, line, 12, kw, ka, full ? '1 : random_mask());
          hold_crossing(0);
        end else begin
          kw = issue(io, REQ_WRITE_PARTIAL, line, -1, full ? '1 : random_mask(), random_line());
          wait_done(kw);
          wait_cycles(30);
        end
        if (reqs[kw].snoops != 1) fail($sformatf("WritePartial against an owner sent %0d snoops", reqs[kw].snoops));
        answer_delay = 0;
        flow(other_agent(a), REQ_READ_SHARED, line, $sformatf("ReadShared after WritePartial, owner %0d order %0d",
                                                              owner_kind, order));
      end
    end
  end
  data_delay_min = 0;
  data_delay_max = 0;
endtask

// reads and writes of one line meeting at the memory port
task automatic test_mem_same_line();
  int a, b, c, io, key;
  int keys[$];
  longint line;
  mesh_quiet_knobs();
  memory.b_delay_min = 30;
  memory.b_delay_max = 200;
  repeat (12) begin
    line = fresh_line();
    a = other_agent(-1);
    b = other_agent(a);
    c = other_agent(a, b);
    io = io_agent();
    make_owner(a, line, 1);
    keys.delete();
    keys.push_back(issue(b, REQ_READ_SHARED, line));
    keys.push_back(issue(io, REQ_READ_ONCE, line));
    wait_cycles(2);
    // with one I/O agent its ReadOnce must end before its WritePartial
    if (NUM_IO == 1) wait_done(keys[1]);
    keys.push_back(issue(io == NUM_CA ? NUM_CA + NUM_IO - 1 : NUM_CA, REQ_WRITE_PARTIAL, line, -1, random_mask(),
                         random_line()));
    keys.push_back(issue(c, REQ_READ_SHARED, line));
    foreach (keys[i]) wait_done(keys[i]);
    key = issue(io, REQ_WRITE_PARTIAL, line, -1, random_mask(), random_line());
    keys.delete();
    keys.push_back(issue(a, REQ_READ_UNIQUE, line));
    wait_done(key);
    wait_done(keys[0]);
    do_store(a, line);
    run(a, REQ_WRITE_BACK, line, key);
    run(b, REQ_READ_SHARED, line, key);
  end
endtask

// retries and grants in both classes, with trackers held by a slow memory
task automatic test_retry_qos();
  int keys[$];
  int agent;
  memory.read_latency = 300;
  mesh_defaults();
  for (int round = 0; round < 3; round++) begin
    keys.delete();
    for (int i = 0; i < 3 * NUM_TRK; i++) begin
      agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
      if (agent < NUM_CA) keys.push_back(issue(agent, REQ_READ_SHARED, fresh_line(), $urandom_range(1, 0)));
      else keys.push_back(issue(agent, REQ_READ_ONCE, fresh_line(), $urandom_range(1, 0)));
      if (i % 8 == 7) wait_cycles(1);
    end
    foreach (keys[i]) wait_done(keys[i], 400000);
  end
  if (qos_checks == 0) fail("no CreditGrant was seen");
  memory.read_latency = 40;
endtask

// requests the home must refuse with STS_REQ_ERR
task automatic refuse(int agent, int op, longint line);
  int key;
  longint reads;
  int snoops;
  reads = memory.ar_count + memory.aw_count;
  snoops = flits_seen[IN_SNP];
  key = issue(agent, op, line, -1, '1, '0, 1);
  wait_done(key);
  wait_cycles(20);
  if (memory.ar_count + memory.aw_count != reads || flits_seen[IN_SNP] != snoops)
    fail($sformatf("refused %s of agent %0d caused memory or snoop traffic", op_name(op), agent));
endtask

function automatic longint outside_line();
  longint line;
  line = fresh_line();
  return line ^ longint'($urandom_range(15, 1));
endfunction

task automatic test_addr_outside();
  mesh_quiet_knobs();
  for (int op = REQ_READ_SHARED; op <= REQ_EVICT; op++) refuse(other_agent(-1), op, outside_line());
  refuse(io_agent(), REQ_READ_ONCE, outside_line());
  refuse(io_agent(), REQ_WRITE_PARTIAL, outside_line());
  refuse(other_agent(-1), REQ_ATOMIC_ALU, outside_line());
  refuse(io_agent(), REQ_ATOMIC_CAS, outside_line());
endtask

task automatic test_bad_opcode();
  mesh_quiet_knobs();
  refuse(other_agent(-1), REQ_READ_ONCE, fresh_line());
  refuse(other_agent(-1), REQ_WRITE_PARTIAL, fresh_line());
  for (int op = REQ_READ_SHARED; op <= REQ_EVICT; op++) refuse(io_agent(), op, fresh_line());
  for (int op = REQ_WRITE_STASH + 1; op < 16; op++) begin
    refuse(other_agent(-1), op, fresh_line());
    refuse(io_agent(), op, fresh_line());
  end
endtask

// SLVERR and DECERR on reads
task automatic test_axi_read_errors();
  longint line;
  int a;
  mesh_quiet_knobs();
  for (int kind = 0; kind < 2; kind++) begin
    for (int op = 0; op < 3; op++) begin
      line = fresh_line();
      ref_set_error(line, kind ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
      a = op == 2 ? io_agent() : other_agent(-1);
      flow(a, op == 2 ? REQ_READ_ONCE : op, line, $sformatf("%s with read error %0d", op_name(op == 2 ? 5 : op),
                                                            kind));
      flow(other_agent(a), REQ_READ_SHARED, line, "ReadShared of the same line, error again");
      ref_set_error(line, 0);
      flow(other_agent(a), REQ_READ_UNIQUE, line, "ReadUnique once the error is gone");
    end
  end
endtask

// SLVERR and DECERR on writes; the line's memory is undefined afterwards
task automatic test_axi_write_errors();
  longint line;
  int a, b, io, key;
  mesh_quiet_knobs();
  for (int kind = 0; kind < 2; kind++) begin
    for (int source = 0; source < 3; source++) begin
      line = fresh_line();
      ref_set_error(line, kind ? REF_ERR_WR_DECERR : REF_ERR_WR_SLVERR);
      a = other_agent(-1);
      b = other_agent(a);
      io = io_agent();
      make_owner(a, line, 1);
      case (source)
        0: run(a, REQ_WRITE_BACK, line, key);
        1: run(b, REQ_READ_SHARED, line, key);
        default: run(io, REQ_WRITE_PARTIAL, line, key);
      endcase
      wait_cycles(300);
      run(other_agent(a, b), REQ_READ_UNIQUE, line, key);
    end
  end
  if (memory.write_errors == 0) fail("no write error was returned");
endtask

// SUPPORT FOR THE STRESS TESTS
// fill one set with lines owned in E, one per agent
task automatic fill_set(int set, int count, output longint filled[$], output int owners[$]);
  int key;
  int agent;
  filled.delete();
  owners.delete();
  for (int i = 0; i < count; i++) begin
    filled.push_back(line_in_set(set));
    agent = i % NUM_CA;
    owners.push_back(agent);
    key = issue(agent, REQ_READ_SHARED, filled[i]);
  end
  wait_quiet();
endtask

task automatic wait_quiet(int limit = 200000);
  /*verilator no_inline_task*/
  longint start;
  start = now;
  while (!(open_requests_fast() == 0 && mesh_idle() && data_wait.size() == 0) && now - start < limit && !test_over)
    @(negedge clk);
  if (open_requests_fast() != 0) fail($sformatf("%0d requests still open after %0d cycles", open_requests_fast(),
                                                limit));
endtask

// DR-2: Evicts in the same set right behind a replacing miss
task automatic test_evict_behind_replacing_miss();
  longint filled[$];
  int owners[$];
  int set;
  int key;
  mesh_quiet_knobs();
  for (int offset = 0; offset < 10; offset++) begin
    set = $urandom_range(NUM_SETS - 1, 0);
    fill_set(set, NUM_WAYS, filled, owners);
    key = issue(NUM_CA - 1 - offset % 2, REQ_READ_SHARED, line_in_set(set));
    wait_cycles(offset);
    foreach (filled[i])
      if (get_line(owners[i], filled[i]).state != LST_I && get_line(owners[i], filled[i]).busy_txn < 0)
        void'(issue(owners[i], REQ_EVICT, filled[i]));
    wait_quiet();
  end
endtask

// DR-5: ReadUnique then ReadShared of a line without an entry
task automatic test_ru_then_rs_new_line();
  int a, b, ka, kb;
  longint line;
  mesh_quiet_knobs();
  for (int gap_cycles = 0; gap_cycles < 12; gap_cycles++) begin
    line = fresh_line();
    a = other_agent(-1);
    b = other_agent(a);
    issue_pair(a, REQ_READ_UNIQUE, line, b, REQ_READ_SHARED, line, gap_cycles, ka, kb);
    if (!reqs[kb].rforwarded) fail($sformatf("ReadShared behind a ReadUnique by %0d cycles was not forwarded",
                                             gap_cycles));
  end
endtask

// DR-7: broadcast victims under heavy pointer invalidation traffic
task automatic test_broadcast_starvation();
  int set;
  int sharers[$];
  longint counted[$];
  int key;
  mesh_quiet_knobs();
  trace_on = 1;
  set = $urandom_range(NUM_SETS - 1, 0);
  for (int i = 0; i < NUM_WAYS; i++) begin
    counted.push_back(line_in_set(set));
    make_sharers(counted[i], NUM_PTRS + 1, sharers);
  end
  // pointer traffic elsewhere, then misses that victimize the counted entries
  set_pool_random(64, 16);
  weight_upgrade = 40;
  weight_read_shared = 40;
  traffic_rate = 900;
  traffic_on = 1;
  wait_cycles(200);
  for (int i = 0; i < 2 * NUM_WAYS; i++) key = issue(i % NUM_CA, REQ_READ_SHARED, line_in_set(set));
  wait_cycles(3000);
  traffic_on = 0;
  wait_quiet();
  check_broadcast_durations();
  trace_on = 0;
endtask

// every broadcast job ends its snoops within 2 J Nb Tc + 1 of its first one
function automatic void check_broadcast_durations();
  longint first[longint];
  longint last[longint];
  int count[longint];
  longint job;
  int jobs;
  int overlap;
  longint limit;
  foreach (snoop_trace[i]) begin
    job = (snoop_trace[i].line << 8) | longint'(snoop_trace[i].htxn);
    if (!count.exists(job)) begin
      count[job] = 0;
      first[job] = snoop_trace[i].stamp;
    end
    count[job]++;
    last[job] = snoop_trace[i].stamp;
  end
  jobs = 0;
  foreach (count[j]) begin
    if (count[j] <= NUM_PTRS + 1) continue;
    jobs++;
    overlap = 0;
    foreach (count[k])
      if (count[k] > NUM_PTRS + 1 && first[k] <= last[j] && last[k] >= first[j]) overlap++;
    limit = 2 * longint'(overlap) * NUM_CA * mesh_tc() + 1;
    if (last[j] - first[j] > limit)
      fail($sformatf("broadcast of line %h took %0d cycles for its snoops, bound %0d with %0d jobs", j >> 8,
                     last[j] - first[j], limit, overlap));
  end
  $display("broadcast jobs checked: %0d", jobs);
  if (jobs == 0) fail("no broadcast job was seen");
endfunction

// DR-8: long B delays with write errors
task automatic test_axi_b_delay_errors();
  mesh_defaults();
  memory.b_delay_min = 100;
  memory.b_delay_max = 800;
  set_pool_random(48, 24);
  for (int i = 0; i < 8; i++) ref_set_error(pool[i], i % 2 ? REF_ERR_WR_DECERR : REF_ERR_WR_SLVERR);
  weight_store = 40;
  weight_write_back = 40;
  io_write_rate = 800;
  random_traffic(15000);
  if (memory.write_errors == 0) fail("no write error was returned");
endtask

// Evict completions under response backpressure
task automatic test_evict_comp_backpressure();
  longint held_lines[$];
  int holders[$];
  int key;
  mesh_quiet_knobs();
  for (int i = 0; i < 4 * ECOMP_DEPTH; i++) begin
    held_lines.push_back(fresh_line());
    holders.push_back(i % NUM_CA);
    key = issue(holders[i], REQ_READ_SHARED, held_lines[i]);
  end
  wait_quiet();
  for (int round = 0; round < 2; round++) begin
    withhold_mask = 1 << IN_RSP;
    withhold_rate = 1000;
    withhold_max = 400;
    foreach (held_lines[i])
      if (get_line(holders[i], held_lines[i]).state != LST_I) void'(issue(holders[i], REQ_EVICT, held_lines[i]));
    wait_cycles(600);
    withhold_rate = 0;
    wait_quiet();
    foreach (held_lines[i]) key = issue(holders[i], REQ_READ_SHARED, held_lines[i]);
    wait_quiet();
  end
  withhold_mask = 7;
endtask

// an Upgrade that lost its copy meets a memory read error
task automatic test_upgrade_read_error();
  int sharers[$];
  int ka, kb;
  longint line;
  mesh_quiet_knobs();
  for (int kind = 0; kind < 2; kind++) begin
    line = fresh_line();
    make_sharers(line, 2, sharers);
    ref_set_error(line, kind ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
    issue_pair(io_agent(), REQ_WRITE_PARTIAL, line, sharers[0], REQ_UPGRADE, line, 1, kb, ka, random_mask());
    if (!reqs[ka].got_data || reqs[ka].rstatus != STS_DATA_ERR)
      fail("Upgrade that lost its copy did not get CompData with STS_DATA_ERR");
    if (get_line(sharers[0], line).state != LST_I) fail("agent kept a copy after STS_DATA_ERR");
    ref_set_error(line, 0);
    flow(sharers[1], REQ_READ_UNIQUE, line, "ReadUnique after the removal pass");
  end
endtask

// DR victim reservation: a stream of misses to one full set
task automatic test_victim_reservation();
  longint filled[$];
  int owners[$];
  int set;
  int key;
  longint worst;
  mesh_quiet_knobs();
  set = $urandom_range(NUM_SETS - 1, 0);
  fill_set(set, NUM_WAYS, filled, owners);
  worst = 0;
  for (int i = 0; i < 40 * NUM_WAYS; i++) begin
    key = issue(i % NUM_CA, REQ_READ_SHARED, line_in_set(set));
    if (i % 4 == 3) wait_cycles(2);
  end
  wait_quiet();
  foreach (reqs[k])
    if (reqs[k].phase == RQ_DONE && reqs[k].done_cycle - reqs[k].first_send > worst)
      worst = reqs[k].done_cycle - reqs[k].first_send;
  $display("longest miss: %0d cycles, bound %0d", worst, bound_request(0));
  if (worst > bound_request(0)) fail("a miss exceeded the completion bound");
endtask

// PERFORMANCE
task automatic test_latency();
  int a, b, key;
  longint line;
  longint first_ar;
  longint latency;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  wait_cycles(20);

  line = fresh_line();
  a = other_agent(-1);
  watch_line = line;
  watch_ar = 0;
  key = issue(a, REQ_READ_SHARED, line);
  wait_done(key);
  latency = watch_ar - reqs[key].first_send;
  perf("read_miss_to_arvalid", real'(latency), "<=", 8.0, latency <= 8);

  b = other_agent(a);
  do_store(a, line);
  wait_quiet();
  wait_cycles(20);
  first_snp_stamp = 0;
  key = issue(b, REQ_READ_SHARED, line);
  wait_done(key);
  latency = first_snp_stamp - reqs[key].first_send;
  perf("dirty_read_to_fwd_snoop", real'(latency), "<=", 6.0, latency <= 6);
endtask

// Sampled at the falling edge, so the count does not depend on which edge block runs first.
always @(negedge clk)
  if (!rst && m_axi_arvalid && watch_ar == 0 && longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]) == watch_line)
    watch_ar = now;

// The throughput targets are stated for the default sizes. At the minimum corner the directory
// holds too few lines and MAX_RD is too small to reach them, so the figure is printed as
// information there.
function automatic bit perf_target_applies();
  return NUM_TRK >= 64 && MAX_RD >= 48 && NUM_SETS * NUM_WAYS >= 16384;
endfunction

function automatic void perf(string name, real value, string op, real target, bit pass);
  $display("PERF %s %0.3f target %s %0.3f %s", name, value, op, target, pass ? "PASS" : "FAIL");
  if (!pass) fail($sformatf("%s is %0.3f, target %s %0.3f", name, value, op, target));
endfunction

function automatic void perf_info(string name, real value, string op, real target);
  $display("PERF_INFO %s %0.3f target %s %0.3f not applicable at this parameter set", name, value, op, target);
endfunction

// an equal mix of clean Evicts and Upgrades that all hit
task automatic test_dir_accept();
  int window;
  int lines_needed;
  longint pair_lines[$];
  int upgrader[$];
  int next_upgrade;
  int next_evict;
  int key;
  longint start;
  longint sent_before;
  int retries_before;
  real rate;
  int accepted;
  mesh_quiet_knobs();
  mesh_depth = 31;
  memory.ready_rate = 1000;
  window = 20000;
  lines_needed = perf_target_applies() ? window * 6 / 10 : NUM_SETS * NUM_WAYS / 2;

  // each line gets two sharers in pointer mode, spread over the sets
  for (int i = 0; i < lines_needed; i++) begin
    pair_lines.push_back(make_line(longint'(i / NUM_SETS + 1), (i + case_set) % NUM_SETS));
    upgrader.push_back(i % NUM_CA);
    key = issue(i % NUM_CA, REQ_READ_SHARED, pair_lines[i]);
    key = issue((i + 1) % NUM_CA, REQ_READ_SHARED, pair_lines[i]);
    if (i % 16 == 15) wait_cycles(24);
    while (open_requests_fast() > 2 * NUM_TRK) @(negedge clk);
  end
  wait_quiet();

  // one request per cycle, Upgrades and Evicts of upgraded lines in turn
  next_upgrade = 0;
  next_evict = 0;
  start = now;
  sent_before = tb_flits_sent[OUT_REQ];
  retries_before = retries_seen;
  while (now - start < window && next_upgrade < pair_lines.size()) begin
    if (out_total[OUT_REQ] < 4) begin
      if (next_evict < next_upgrade && reqs[upgrade_keys[next_evict]].phase == RQ_DONE &&
          (next_upgrade % 2 == 1 || next_upgrade >= pair_lines.size())) begin
        key = issue(upgrader[next_evict], REQ_EVICT, pair_lines[next_evict]);
        next_evict++;
      end else begin
        upgrade_keys.push_back(issue(upgrader[next_upgrade], REQ_UPGRADE, pair_lines[next_upgrade]));
        next_upgrade++;
      end
    end
    @(negedge clk);
  end
  accepted = int'(tb_flits_sent[OUT_REQ] - sent_before) - (retries_seen - retries_before);
  rate = real'(accepted) / real'(now - start);
  if (perf_target_applies()) perf("dir_accept", rate, ">=", 0.9, rate >= 0.9);
  else perf_info("dir_accept", rate, ">=", 0.9);
  wait_quiet();
endtask
always @(posedge clk)
  if (!rst && m_rsp_valid && m_rsp_flit[RSPO_OP_LSB+:RSPO_OP_W] == RSPO_RETRY) retries_seen++;

// random read misses against a 40-cycle memory
task automatic test_axi_r_busy();
  int window;
  longint start;
  longint beats_before;
  real busy;
  int agent;
  mesh_quiet_knobs();
  mesh_depth = 31;
  memory.ready_rate = 1000;
  memory.read_latency = 40;
  memory.interleave = 0;
  window = 10000;
  start = now;
  while (now - start < window + 2000) begin
    if (now - start == 2000) beats_before = memory.r_beats;
    if (out_total[OUT_REQ] < 4) begin
      agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
      if (outstanding[agent] < 8) void'(issue(agent, agent < NUM_CA ? REQ_READ_SHARED : REQ_READ_ONCE,
                                              make_line(longint'($urandom_range(32'hfff_ffff, 1)),
                                                        $urandom_range(NUM_SETS - 1, 0))));
    end
    @(negedge clk);
  end
  busy = 100.0 * real'(memory.r_beats - beats_before) / real'(window);
  if (perf_target_applies()) perf("axi_r_busy", busy, ">=", 90.0, busy >= 90.0);
  else perf_info("axi_r_busy", busy, ">=", 90.0);
  wait_quiet();
endtask

// RESET TESTS
task automatic test_reset_only();
  bit [APB_DATA_W-1:0] rdata;
  bit slverr;
  wait_cycles(200);
  if (flits_seen[IN_SNP] + flits_seen[IN_RSP] + flits_seen[IN_DAT] != 0) fail("home sent flits with no request");
  if (memory.ar_count + memory.aw_count != 0) fail("home used the memory with no request");
  apb_access(0, 12'h004, '0, rdata, slverr);
  if (slverr !== 1'b0 || rdata[8:0] !== 9'(NUM_CA) || rdata[20:16] !== 5'(NUM_IO) || rdata[27:24] !== 4'(NUM_PTRS))
    fail($sformatf("PARAM0 read %h, PSLVERR %b", rdata, slverr));
  do_reset();
  wait_cycles(100);
  if (tb_credit_pulses[OUT_REQ] != 8) fail($sformatf("%0d request credits after the second reset",
                                                     tb_credit_pulses[OUT_REQ]));
endtask

task automatic resync_model();
  longint line;
  bit [511:0] value;
  ref_drop_all_holders();
  for (int i = 0; i < ref_line_count(); i++) begin
    line = ref_line_at(i);
    value = memory.read_line(line);
    ref_resync(line, value);
  end
  requests_issued = 0;
  requests_done = 0;
  clear_monitors();
endtask

task automatic test_reset_mid_traffic();
  mesh_defaults();
  set_pool_random(32, 8);
  for (int round = 0; round < 3; round++) begin
    random_traffic(1500 + 500 * round);
    // the whole fabric is reset with the slice
    reset_pulse(3 + round);
    resync_model();
    do_reset();
    random_traffic(1000);
    drain();
  end
endtask

// the first request and the first APB access as soon as the slice allows them
task automatic test_reset_first_cycle();
  bit [APB_DATA_W-1:0] rdata;
  bit slverr;
  int key;
  longint line;
  mesh_quiet_knobs();
  for (int round = 0; round < 2; round++) begin
    line = fresh_line();
    reset_pulse(2);
    apb_access(round, 12'h008, $urandom(), rdata, slverr);
    if (slverr !== 1'b0) fail("APB access in cycle 0 ended with PSLVERR");
    if (round == 0 && rdata[7:0] !== 8'(NUM_TRK)) fail($sformatf("PARAM1 read in cycle 0 gave %h", rdata));
    key = issue(other_agent(-1), round ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
    wait_done(key, NUM_SETS + 2000);
    if (reqs[key].first_send - reset_end > NUM_SETS + 9)
      fail($sformatf("first request sent in cycle %0d", reqs[key].first_send - reset_end));
    resync_model();
  end
endtask

// RANDOM TESTS
task automatic test_random_mix();
  weight_atomic = 1;
  test_random(64, 16, 20000);
endtask

task automatic test_random(int lines, int sets, int cycles);
  mesh_defaults();
  set_pool_random(lines, sets);
  random_traffic(cycles);
endtask

// few lines shared by many agents, so entries overflow and return
task automatic overflow_mix();
  mesh_defaults();
  set_pool_random(6, 3);
  weight_read_shared = 60;
  weight_read_unique = 5;
  weight_upgrade = 10;
  weight_evict = 25;
  weight_store = 10;
  weight_atomic = 3;
  max_outstanding = 2;
endtask

task automatic test_random_overflow();
  overflow_mix();
  random_traffic(20000);
endtask

task automatic set_overflow_mode(int mode);
  apb_set_field(MKH_FEATURE_CTRL, MKH_FEATURE_CTRL_OVERFLOW_MODE_MASK, MKH_FEATURE_CTRL_OVERFLOW_MODE_SHIFT, mode);
endtask

task automatic test_random_coarse();
  set_overflow_mode(1);
  test_random_mix();
endtask

task automatic test_random_overflow_coarse();
  set_overflow_mode(1);
  overflow_mix();
  random_traffic(20000);
  if (ref_dir_stat(1) == 0) fail("no entry overflowed to coarse S");
endtask

// The mode flips at random times in mid-traffic, so some writes fall while overflowing
// adds wait in their line's chain.
task automatic test_random_mode_toggle();
  longint stop;
  int writes;
  overflow_mix();
  traffic_on = 1;
  stop = now + 30000;
  writes = 0;
  while (now < stop && !test_over) begin
    wait_cycles($urandom_range(1200, 20));
    set_overflow_mode($urandom_range(3, 0) == 0 ? overflow_mode : 1 - overflow_mode);
    writes++;
  end
  traffic_on = 0;
  $display("overflow mode writes %0d, overflows to counted %0d coarse %0d either %0d", writes, ref_dir_stat(0),
           ref_dir_stat(1), ref_dir_stat(2));
  if (ref_dir_stat(0) == 0 || ref_dir_stat(1) == 0) fail("overflows did not reach both kinds");
endtask

task automatic test_random_errors();
  mesh_defaults();
  set_pool_random(40, 10);
  ref_set_error(pool[0], REF_ERR_RD_SLVERR);
  ref_set_error(pool[1], REF_ERR_RD_DECERR);
  ref_set_error(pool[2], REF_ERR_WR_SLVERR);
  ref_set_error(pool[3], REF_ERR_WR_DECERR);
  weight_atomic = 2;
  random_traffic(15000);
endtask

task automatic test_random_backpressure();
  mesh_defaults();
  for (int c = 0; c < 4; c++) delay_max[c] = 12;
  withhold_rate = 40;
  withhold_max = 150;
  mesh_depth = 2;
  send_gap_rate = 300;
  answer_delay = 20;
  data_delay_max = 30;
  memory.random_latency = 1;
  memory.ready_rate = 300;
  memory.r_gap_rate = 300;
  memory.b_delay_max = 300;
  weight_atomic = 2;
  set_pool_random(32, 8);
  random_traffic(15000);
endtask

// WRITE DATA WITH A LATE SECOND BEAT
int gap_writer[int];  // agents whose WriteData is held between its beats
longint gap_start[int];  // cycle beat 0 of a held write was on the port
int gap_others[int];  // data flits of other agents inside the open gap
int gap_kinds[4];  // those flits by opcode and beat
int gaps_closed;
longint gap_shortest;
longint gap_longest;
longint evicting_data_stamp[int];  // last SnpRespData beat 1 with evicting set, per agent
longint victim_dirty_answers;  // SnpRespData beats answering a victim tracker

always @(negedge clk)
  if (!rst && s_dat_valid) data_port_flit(int'(s_dat_flit[DATI_OP_LSB+:DATI_OP_W]),
                                          int'(s_dat_flit[DATI_SRC_LSB+:AGENT_W]),
                                          int'(s_dat_flit[DATI_HTXN_LSB+:TRK_W]), int'(s_dat_flit[DATI_BEAT_LSB]),
                                          int'(s_dat_flit[DATI_EVICTING_LSB]));

function automatic void data_port_flit(int op, int src, int htxn, int beat, int evicting);
  longint gap;
  if (op == DATI_SNP_RESP && beat == 1 && evicting) evicting_data_stamp[src] = now;
  if (op == DATI_SNP_RESP && beat == 1 && htxn >= NUM_TRK - 2) victim_dirty_answers++;
  if (gap_writer.exists(src) && op == DATI_WRITE) begin
    if (beat == 0) begin
      gap_start[src] = now;
      gap_others[src] = 0;
    end else if (gap_start.exists(src)) begin
      gap = now - gap_start[src];
      if (gap < 50) fail($sformatf("beat 1 of agent %0d left %0d cycles after beat 0, the test needs 50", src, gap));
      if (gap_others[src] < 2)
        fail($sformatf("only %0d data flits of other agents inside the %0d-cycle gap of agent %0d",
                       gap_others[src], gap, src));
      gap_shortest = gaps_closed == 0 || gap < gap_shortest ? gap : gap_shortest;
      gap_longest = gap > gap_longest ? gap : gap_longest;
      gaps_closed++;
      gap_start.delete(src);
      gap_writer.delete(src);
    end
    return;
  end
  if (gap_start.num() > 0) gap_kinds[2*op+beat]++;
  foreach (gap_start[a]) gap_others[a]++;
endfunction

// WriteBacks and WritePartials whose second beat comes 60 to 200 cycles late
task automatic test_write_beat_gap();
  int expected_gaps;
  mesh_quiet_knobs();
  beat_gap_max = 200;
  expected_gaps = 0;
  gaps_closed = 0;
  for (int round = 0; round < 8; round++) beat_gap_round(round, expected_gaps);
  $display("held writes %0d, gaps %0d to %0d cycles, inside them WriteData %0d/%0d SnpRespData %0d/%0d (beat 0/1)",
           gaps_closed, gap_shortest, gap_longest, gap_kinds[0], gap_kinds[1], gap_kinds[2], gap_kinds[3]);
  if (gaps_closed != expected_gaps) fail($sformatf("%0d of %0d held writes sent beat 1", gaps_closed, expected_gaps));
  foreach (gap_kinds[i])
    if (gap_kinds[i] == 0)
      fail($sformatf("no %s beat %0d reached the home inside a gap", i < 2 ? "WriteData" : "SnpRespData", i % 2));
endtask

task automatic beat_gap_round(int round, inout int expected_gaps);
  longint targets[$];
  int writers[$];
  int write_keys[$];
  int busy_keys[$];
  longint busy_lines[$];
  int busy_owners[$];
  int used[$];
  int partials;
  int io, owner, agent, key;
  longint line;
  bit [63:0] mask;

  // dirty owners for the WriteBacks
  for (int i = 0; i < 2; i++) begin
    writers.push_back(agent_outside(used));
    used.push_back(writers[i]);
    targets.push_back(fresh_line());
    make_owner(writers[i], targets[i], 1);
  end

  // with one I/O agent, it writes with a gap every other round and gives background writes in between
  partials = NUM_IO > 1 ? 2 : 1 - round % 2;
  for (int i = 0; i < partials; i++) begin
    io = NUM_CA + (2 * round + i) % NUM_IO;
    writers.push_back(io);
    targets.push_back(fresh_line());
    if ((round / 2 + i) % 2) begin
      owner = agent_outside(used);
      used.push_back(owner);
      make_owner(owner, targets[$], 1);
    end
  end

  // lines in M whose owners answer or write back inside the gaps
  for (int i = 0; i < 8; i++) begin
    busy_owners.push_back(agent_outside(used));
    busy_lines.push_back(fresh_line());
    make_owner(busy_owners[i], busy_lines[i], 1);
  end
  wait_quiet();

  // held writes, all in flight at once
  foreach (writers[i]) begin
    mask = writers[i] < NUM_CA || (round / 2 + i) % 2 == 0 ? '1 : random_mask();
    key = issue(writers[i], writers[i] < NUM_CA ? REQ_WRITE_BACK : REQ_WRITE_PARTIAL, targets[i], -1, mask,
                random_line());
    reqs[key].beat_gap = $urandom_range(200, 60);
    gap_writer[writers[i]] = 1;
    write_keys.push_back(key);
    expected_gaps++;
  end

  // data from other agents while the second beats wait
  foreach (busy_lines[i]) begin
    wait_cycles($urandom_range(16, 6));
    io = -1;
    for (int k = NUM_CA; k < NUM_AGENTS_TB; k++) if (!(k inside {writers})) io = k;
    case (i % 3)
      0: key = issue(agent_outside({busy_owners[i]}), REQ_READ_SHARED, busy_lines[i]);
      1:
      if (io >= 0) key = issue(io, REQ_WRITE_PARTIAL, busy_lines[i], -1, random_mask(), random_line());
      else key = issue(agent_outside({busy_owners[i]}), REQ_READ_UNIQUE, busy_lines[i]);
      default: key = issue(busy_owners[i], REQ_WRITE_BACK, busy_lines[i]);
    endcase
    busy_keys.push_back(key);
  end
  foreach (write_keys[i]) wait_done(write_keys[i]);
  foreach (busy_keys[i]) wait_done(busy_keys[i]);
  wait_quiet();

  // a read from another agent, then memory
  foreach (targets[i]) begin
    line = targets[i];
    agent = agent_outside(used);
    flow(agent, REQ_READ_SHARED, line, $sformatf("ReadShared after held %s", op_name(reqs[write_keys[i]].op)));
    while (!memory.idle()) @(negedge clk);
    if (ref_check_memory(line, memory.read_line(line)) != 0)
      fail($sformatf("memory of line %h after the held %s of agent %0d", line, op_name(reqs[write_keys[i]].op),
                     writers[i]));
    if (reqs[write_keys[i]].op == REQ_WRITE_BACK && reqs[write_keys[i]].wb_reply != 2)
      fail($sformatf("held WriteBack of agent %0d got reply %0d", writers[i], reqs[write_keys[i]].wb_reply));
  end
endtask

// FIX-UP WITH ONE POINTER
// Variants: 0 C reads unique, 1 B evicts first, 2 D joins behind the WriteBack, 3 D joins ahead
// of it, 4 D joins and B evicts, 5 D joins and evicts.
task automatic test_fixup_single_pointer();
  mesh_quiet_knobs();
  trace_on = 1;
  for (int variant = 0; variant < 6; variant++) repeat (3) fixup_case(variant);
  trace_on = 0;
endtask

task automatic fixup_case(int variant);
  int a, b, c, d, ka, kb, kd, key;
  int to_b, to_d, to_other;
  longint line;
  string label;
  label = $sformatf("fix-up variant %0d", variant);
  line = fresh_line();
  a = other_agent(-1);
  b = other_agent(a);
  d = other_agent(a, b);
  c = other_agent(a, b, d);
  make_owner(a, line, 1);
  wait_quiet();

  // snoops reach A late, so D's request is in the home before A answers
  delay_min[IN_SNP] = 30;
  delay_max[IN_SNP] = 30;
  kb = issue(b, REQ_READ_SHARED, line);
  if (variant == 3) kd = issue(d, REQ_READ_SHARED, line);
  ka = issue(a, REQ_WRITE_BACK, line);
  if (variant inside {2, 4, 5}) begin
    wait_cycles($urandom_range(12, 1));
    kd = issue(d, REQ_READ_SHARED, line);
  end
  wait_done(kb);
  wait_done(ka);
  if (variant >= 2) wait_done(kd);
  delay_min[IN_SNP] = 0;
  delay_max[IN_SNP] = 0;
  wait_quiet();

  if (reqs[ka].wb_reply != 1) fail($sformatf("%s: WriteBack crossing SnpFwdShared got reply %0d", label,
                                             reqs[ka].wb_reply));
  if (!reqs[kb].rforwarded || reqs[kb].rstate != LST_S)
    fail($sformatf("%s: ReadShared got state %0d, forwarded %0d, expected S from the owner", label, reqs[kb].rstate,
                   reqs[kb].rforwarded));
  if (!evicting_data_stamp.exists(a) || evicting_data_stamp[a] < reqs[kb].first_send)
    fail($sformatf("%s: no SnpRespData with evicting set came from agent %0d", label, a));
  else if (variant >= 2 && reqs[kd].first_send >= evicting_data_stamp[a])
    fail($sformatf("%s: D's ReadShared was sent in cycle %0d, after A's answer in cycle %0d", label,
                   reqs[kd].first_send - reset_end, evicting_data_stamp[a] - reset_end));
  if (variant >= 2 && (reqs[kd].rforwarded || reqs[kd].rstate != LST_S))
    fail($sformatf("%s: D's ReadShared got state %0d, forwarded %0d, expected S from memory", label,
                   reqs[kd].rstate, reqs[kd].rforwarded));

  if (variant inside {1, 4}) run(b, REQ_EVICT, line, key);
  if (variant == 5) run(d, REQ_EVICT, line, key);

  // C's ReadUnique, with each snoop it causes counted per agent
  snoop_trace.delete();
  flow(c, REQ_READ_UNIQUE, line, label);
  to_b = 0;
  to_d = 0;
  to_other = 0;
  foreach (snoop_trace[i]) begin
    if (snoop_trace[i].line != line) continue;
    if (snoop_trace[i].op != SNP_INV)
      fail($sformatf("%s: snoop type %0d to agent %0d", label, snoop_trace[i].op, snoop_trace[i].tgt));
    if (snoop_trace[i].tgt == b) to_b++;
    else if (snoop_trace[i].tgt == d) to_d++;
    else to_other++;
  end
  case (variant)
    0, 2, 3, 5: if (to_b != 1) fail($sformatf("%s: B got %0d snoops, expected exactly 1", label, to_b));
    1: if (to_b + to_d + to_other != 0) fail($sformatf("%s: %0d snoops after the only sharer evicted", label,
                                                       to_b + to_d + to_other));
    default: if (to_b > 1) fail($sformatf("%s: B got %0d snoops", label, to_b));
  endcase
  if (variant inside {2, 3, 4} && to_d != 1) fail($sformatf("%s: D got %0d snoops, expected exactly 1", label, to_d));
  if (variant == 5 && to_d > 1) fail($sformatf("%s: D got %0d snoops", label, to_d));
  if (get_line(b, line).state != LST_I) fail($sformatf("%s: B ends in state %0d", label, get_line(b, line).state));
  if (get_line(d, line).state != LST_I) fail($sformatf("%s: D ends in state %0d", label, get_line(d, line).state));
  if (get_line(c, line).state != LST_E) fail($sformatf("%s: C ends in state %0d", label, get_line(c, line).state));
endtask

// MEMORY PORT ORDER ON FEW LINES
int count_overlaps;
longint read_behind_write;  // read request entering the home while a write of its line waits for B
longint write_behind_access;  // write request entering while a read or write of its line is open
longint read_beside_read;  // AR for a line that already has a read open

// Sampled on the falling edge, where the ports show what the next rising edge takes and the
// memory model still holds the accesses open before it.
always @(negedge clk)
  if (!rst && count_overlaps) begin
    if (s_req_valid) count_request_overlap(int'(s_req_flit[REQ_OP_LSB+:REQ_OP_W]),
                                           longint'(s_req_flit[REQ_ADDR_LSB+OFFSET_W+:LINE_W]));
    if (m_axi_arvalid && m_axi_arready && memory.read_open.exists(longint'(m_axi_araddr[ADDR_W-1:OFFSET_W])))
      read_beside_read++;
  end

function automatic void count_request_overlap(int op, longint line);
  if (op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_READ_ONCE} && memory.write_open.exists(line))
    read_behind_write++;
  if (op inside {REQ_WRITE_BACK, REQ_WRITE_PARTIAL} &&
      (memory.write_open.exists(line) || memory.read_open.exists(line)))
    write_behind_access++;
endfunction

function automatic int idle_agent(longint line, int used[$]);
  int a;
  cline_t c;
  for (int tries = 0; tries < 4 * NUM_CA; tries++) begin
    a = $urandom_range(NUM_CA - 1, 0);
    c = get_line(a, line);
    if (!(a inside {used}) && c.state == LST_I && c.busy_txn < 0 && !c.evict_out && !c.wb_out) return a;
  end
  return -1;
endfunction

// dirty lines written back, replaced and read again while the writes wait for B
task automatic test_mem_line_order();
  int set;
  int keys[$];
  int used[$];
  longint misses[$];
  longint line;
  int a;
  mesh_defaults();
  memory.random_latency = 1;
  memory.read_latency_min = 1;
  memory.read_latency_max = 160;
  memory.b_delay_min = 60;
  memory.b_delay_max = 500;
  memory.ready_rate = 600;
  set = case_set;
  pool.delete();
  for (int i = 0; i < NUM_WAYS + 4; i++) pool.push_back(line_in_set(set));
  count_overlaps = 1;

  // bursts on four lines at a time
  for (int burst = 0; burst < 16; burst++) begin
    keys.delete();
    for (int i = 0; i < 4; i++) begin
      line = pool[(4 * burst + i) % pool.size()];
      used.delete();
      a = idle_agent(line, used);
      if (a < 0) continue;
      keys.push_back(issue(a, REQ_READ_UNIQUE, line));
    end
    foreach (keys[i]) wait_done(keys[i]);
    keys.delete();
    for (int i = 0; i < 4; i++) begin
      line = pool[(4 * burst + i) % pool.size()];
      used.delete();
      for (int k = 0; k < NUM_CA; k++)
        if (get_line(k, line).state == LST_E || get_line(k, line).state == LST_M) begin
          do_store(k, line);
          if (get_line(k, line).busy_txn < 0) keys.push_back(issue(k, REQ_WRITE_BACK, line));
          used.push_back(k);
        end
      wait_cycles($urandom_range(3, 0));
      a = idle_agent(line, used);
      if (a >= 0) begin
        keys.push_back(issue(a, REQ_READ_SHARED, line));
        used.push_back(a);
      end
      keys.push_back(issue(NUM_CA + $urandom_range(NUM_IO - 1, 0), REQ_WRITE_PARTIAL, line, -1,
                           $urandom_range(1, 0) ? '1 : random_mask(), random_line()));
      a = idle_agent(line, used);
      if (a >= 0) keys.push_back(issue(a, REQ_READ_UNIQUE, line));
    end
    // misses on new lines of the set replace the dirty entries, and are dirty themselves
    misses.delete();
    for (int i = 0; i < 4; i++) begin
      misses.push_back(line_in_set(set));
      keys.push_back(issue(i % NUM_CA, REQ_READ_UNIQUE, misses[i]));
    end
    foreach (keys[i]) wait_done(keys[i], 200000);
    foreach (misses[i]) if (get_line(i % NUM_CA, misses[i]).state == LST_E) do_store(i % NUM_CA, misses[i]);
  end
  wait_quiet();

  // random traffic on the same lines
  weight_load = 5;
  weight_store = 30;
  weight_read_shared = 30;
  weight_read_unique = 25;
  weight_upgrade = 5;
  weight_evict = 5;
  weight_write_back = 30;
  io_write_rate = 600;
  full_mask_rate = 300;
  max_outstanding = 2;
  traffic_rate = 600;
  random_traffic(40000);
  wait_quiet();
  count_overlaps = 0;

  $display("same-line overlaps: read behind write %0d, write behind access %0d, read beside read %0d",
           read_behind_write, write_behind_access, read_beside_read);
  $display("dirty victim answers %0d, memory reads %0d writes %0d", victim_dirty_answers, memory.ar_count,
           memory.aw_count);
  if (read_behind_write < 40) fail($sformatf("%0d reads entered behind a write of their line, at least 40 needed",
                                             read_behind_write));
  if (write_behind_access < 40) fail($sformatf("%0d writes entered behind an access of their line, at least 40 needed",
                                               write_behind_access));
  if (victim_dirty_answers < 10) fail($sformatf("%0d dirty victim answers, at least 10 needed", victim_dirty_answers));
endtask

// TEST SELECTION
task automatic run_test();
  /*verilator no_inline_task*/
  case (test_name)
    "top_smoke": test_smoke();
    "top_flows": test_flows();
    "top_random": test_random_mix();
    "top_random_contention": begin
      weight_atomic = 2;
      test_random(NUM_WAYS + 3, 2, 20000);
    end
    "top_random_overflow": test_random_overflow();
    "top_random_coarse": test_random_coarse();
    "top_random_overflow_coarse": test_random_overflow_coarse();
    "top_random_mode_toggle": test_random_mode_toggle();
    "top_random_errors": test_random_errors();
    "top_random_backpressure": test_random_backpressure();
    "top_fwd_not_forwarded": test_fwd_not_forwarded();
    "top_evict_cross_snoop": test_evict_cross_snoop();
    "top_evict_order": test_evict_order();
    "top_evicting_fixup": test_evicting_fixup();
    "top_writeback_cross_snoop": test_writeback_cross_snoop();
    "top_upgrade_lost_copy": test_upgrade_lost_copy();
    "top_partial_write_owner": test_partial_write_owner();
    "top_mem_same_line": test_mem_same_line();
    "top_retry_qos": test_retry_qos();
    "top_addr_outside": test_addr_outside();
    "top_bad_opcode": test_bad_opcode();
    "top_axi_read_errors": test_axi_read_errors();
    "top_axi_write_errors": test_axi_write_errors();
    "top_evict_behind_replacing_miss": test_evict_behind_replacing_miss();
    "top_ru_then_rs_new_line": test_ru_then_rs_new_line();
    "top_broadcast_starvation": test_broadcast_starvation();
    "top_axi_b_delay_errors": test_axi_b_delay_errors();
    "top_evict_comp_backpressure": test_evict_comp_backpressure();
    "top_upgrade_read_error": test_upgrade_read_error();
    "top_victim_reservation": test_victim_reservation();
    "top_latency": test_latency();
    "top_dir_accept": test_dir_accept();
    "top_axi_r_busy": test_axi_r_busy();
    "top_reset_only": test_reset_only();
    "top_reset_mid_traffic": test_reset_mid_traffic();
    "top_reset_first_cycle": test_reset_first_cycle();
    "top_random_init": test_random(32, 8, 5000);
    "top_write_beat_gap": test_write_beat_gap();
    "top_fixup_single_pointer": test_fixup_single_pointer();
    "top_mem_line_order": test_mem_line_order();
    "top_amo_miss_stream": test_amo_miss_stream();
    "top_amo_copy_behind_queue": test_amo_copy_behind_queue();
    "top_amo_apb_gates": test_amo_apb_gates();
    "top_set_head_release_window": test_set_head_release_window();
    "top_set_queue_readonce_victim": test_set_queue_readonce_victim();
    "top_stash_victim_turn": test_stash_victim_turn();
    "top_coarse_overflow": test_coarse_overflow();
    "top_coarse_invalidate": test_coarse_invalidate();
    "top_coarse_nonmember_read": test_coarse_nonmember_read();
    "top_coarse_victim_sharer": test_coarse_victim_sharer();
    "top_coarse_mode_chain": test_coarse_mode_chain();
    "top_coarse_fifth_sharer": test_coarse_fifth_sharer();
    "top_coarse_evict_cross": test_coarse_evict_cross();
    "top_coarse_victim_amo": test_coarse_victim_amo();
    "top_coarse_stash": test_coarse_stash();
    "top_coarse_flush_scrub": test_coarse_flush_scrub();
    "top_coarse_ecc": test_coarse_ecc();
    "top_coarse_mode_toggle_directed": test_coarse_mode_toggle_directed();
    "top_coarse_reset": test_coarse_reset();
    "top_coarse_snoop_cost": test_coarse_snoop_cost();
    "top_coarse_evicting_e_victim": test_coarse_evicting_e_victim();
    "top_coarse_writeback_snooped_victim": test_coarse_writeback_snooped_victim();
    "top_coarse_evict_cross_upgrade": test_coarse_evict_cross_upgrade();
    default: begin
      bit found;
      run_test_amo(test_name, found);
      if (!found) run_test_amo2(test_name, found);
      if (!found) run_test_amo3(test_name, found);
      if (!found) run_test_amo4(test_name, found);
      if (!found) run_test_amo_fill_err(test_name, found);
      if (!found) run_test_amo_err_slot(test_name, found);
      if (!found) run_test_ras(test_name, found);
      if (!found) run_test_ras2(test_name, found);
      if (!found) run_test_corner(test_name, found);
      if (!found) run_test_bounds(test_name, found);
      if (!found) run_test_stash(test_name, found);
      if (!found) run_test_wp_order(test_name, found);
      if (!found) run_test_capacity(test_name, found);
      if (!found) fail($sformatf("no test named %s", test_name));
    end
  endcase
endtask

initial begin
  now = 0;
  errors = 0;
  test_over = 0;
  rst = 1'b1;
  if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
  seed = 1;
  max_errors = 50;
  void'($value$plusargs("max_errors=%d", max_errors));
  show_admission = $test$plusargs("show_admission");
  void'($value$plusargs("watch=%h", watched_line));
  if ($test$plusargs("model_verbose")) ref_set_verbose(1);
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  slice_id = 4'($urandom_range(15, 0));
  case_set = $urandom_range(NUM_SETS - 1, 0);
  apb_idle();
  mesh_defaults();
  traffic_defaults();
  clear_monitors();
  watchdog_limit = 2000000;
  progress_limit = 100000;
  ref_init(NUM_CA, NUM_PTRS, seed);
  if (ref_selftest() != 0) fail("atomic self-test of the reference model");
  $display("test %s, slice %0d, NUM_CA %0d NUM_IO %0d NUM_PTRS %0d NUM_TRK %0d NUM_SETS %0d NUM_WAYS %0d MAX_RD %0d",
           test_name, slice_id, NUM_CA, NUM_IO, NUM_PTRS, NUM_TRK, NUM_SETS, NUM_WAYS, MAX_RD);
  do_reset();
  run_test();
  finish_test();
end
