// Directed tests of the coarse-vector overflow mode.

// GROUP GEOMETRY
// Taken from the rule of the specification, apart from the RTL's own parameters.
int group_shift;
int group_count;
int groups_used;
int sharer_width;

function automatic void coarse_geometry();
  int ptr_w, cnt_w;
  ptr_w = $clog2(NUM_CA);
  cnt_w = $clog2(NUM_CA + 1);
  sharer_width = NUM_PTRS * (ptr_w + 1);
  if (sharer_width < cnt_w + 2) sharer_width = cnt_w + 2;
  group_count = 1;
  while (2 * group_count <= sharer_width - cnt_w && 2 * group_count <= (1 << ptr_w)) group_count *= 2;
  group_shift = ptr_w - $clog2(group_count);
  groups_used = ((NUM_CA - 1) >> group_shift) + 1;
endfunction

function automatic int group_of(int agent);
  return agent >> group_shift;
endfunction

function automatic bit [63:0] groups_of(int agents[$]);
  bit [63:0] groups;
  groups = '0;
  foreach (agents[i]) groups[group_of(agents[i])] = 1'b1;
  return groups;
endfunction

function automatic int clear_groups(bit [63:0] groups);
  int count;
  count = 0;
  for (int g = 0; g < groups_used; g++) if (!groups[g]) count++;
  return count;
endfunction

// caching agents of the set groups in ascending order, without the one left out
function automatic void group_members(bit [63:0] groups, int excluded, output int list[$]);
  list.delete();
  for (int a = 0; a < NUM_CA; a++) if (groups[group_of(a)] && a != excluded) list.push_back(a);
endfunction

function automatic void everyone_but(int excluded, output int list[$]);
  list.delete();
  for (int a = 0; a < NUM_CA; a++) if (a != excluded) list.push_back(a);
endfunction

// AGENT CHOICE
int no_agents[$];  // stays empty

function automatic int pick_in_group(int g, int used[$]);
  int free[$];
  for (int a = g << group_shift; a < ((g + 1) << group_shift) && a < NUM_CA; a++)
    if (!(a inside {used})) free.push_back(a);
  if (free.size() == 0) return -1;
  return free[$urandom_range(free.size() - 1, 0)];
endfunction

// an agent of a set group that is not in the list
function automatic int pick_set(bit [63:0] groups, int used[$]);
  int free[$];
  for (int a = 0; a < NUM_CA; a++) if (groups[group_of(a)] && !(a inside {used})) free.push_back(a);
  if (free.size() == 0) return -1;
  return free[$urandom_range(free.size() - 1, 0)];
endfunction

// an agent of a clear group
function automatic int pick_clear(bit [63:0] groups, int used[$]);
  int free[$];
  for (int a = 0; a < NUM_CA; a++) if (!groups[group_of(a)] && !(a inside {used})) free.push_back(a);
  if (free.size() == 0) return -1;
  return free[$urandom_range(free.size() - 1, 0)];
endfunction

// count agents packed into as few groups as possible, from a random group or the one given
function automatic void pick_clustered(int count, int used[$], output int picked[$], input int first_group = -1);
  int needed, g, a;
  int taken[$];
  needed = (count + (1 << group_shift) - 1) >> group_shift;
  g = first_group >= 0 ? first_group : $urandom_range(groups_used > needed ? groups_used - needed : 0, 0);
  picked.delete();
  taken = used;
  while (picked.size() < count && g < groups_used) begin
    a = pick_in_group(g, taken);
    if (a < 0) g++;
    else begin
      picked.push_back(a);
      taken.push_back(a);
    end
  end
  if (picked.size() < count) fail($sformatf("testbench found only %0d of %0d agents for a cluster", picked.size(),
                                            count));
endfunction

function automatic void remove_agent(inout int list[$], input int agent);
  for (int i = list.size() - 1; i >= 0; i--) if (list[i] == agent) list.delete(i);
endfunction

function automatic void holders_of(longint line, output int list[$]);
  list.delete();
  for (int a = 0; a < NUM_CA; a++) if (get_line(a, line).state != LST_I) list.push_back(a);
endfunction

function automatic string agent_list(int agents[$]);
  string text;
  if (agents.size() == 0) return "none";
  text = "";
  foreach (agents[i]) if (i < 12) text = {text, i > 0 ? " " : "", $sformatf("%0d", agents[i])};
  if (agents.size() > 12) text = {text, $sformatf(" and %0d more", agents.size() - 12)};
  return text;
endfunction

// MODE REGISTER
longint mode_setup;  // first cycle of PSEL of the last mode write
longint mode_taken;  // its access cycle with PREADY high

task automatic write_overflow_mode(bit mode);
  bit [31:0] value;
  apb_read(MKH_FEATURE_CTRL, value);
  value = (value & ~MKH_FEATURE_CTRL_OVERFLOW_MODE_MASK) |
      field(mode, MKH_FEATURE_CTRL_OVERFLOW_MODE_MASK, MKH_FEATURE_CTRL_OVERFLOW_MODE_SHIFT);
  mode_setup = now;
  apb_write(MKH_FEATURE_CTRL, value);
  mode_taken = now - 1;
  apb_expect(MKH_FEATURE_CTRL, value, $sformatf("FEATURE_CTRL after writing OVERFLOW_MODE %0d", mode));
endtask

// FIRST ANSWER AT THE PORTS
// The first flit that answers a watched request: a forward snoop naming it, a response or
// CompData to it. AR names only the tracker, so reads of one watched line are kept apart.
bit answer_watch;
longint port_answer[int];
longint read_watch_line = -1;
longint read_watch_cycles[$];

function automatic void note_answer(int agent, int txn);
  int key;
  key = req_key(agent, txn);
  if (reqs.exists(key) && reqs[key].phase == RQ_SENT && !port_answer.exists(key)) port_answer[key] = now;
endfunction

always @(negedge clk)
  if (!rst && answer_watch) begin
    if (m_snp_valid === 1'b1 && m_snp_flit[SNP_OP_LSB+:SNP_OP_W] inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE})
      note_answer(int'(m_snp_flit[SNP_FWD_ID_LSB+:AGENT_W]), int'(m_snp_flit[SNP_FWD_TXN_LSB+:TXN_W]));
    if (m_rsp_valid === 1'b1 && m_rsp_flit[RSPO_OP_LSB+:RSPO_OP_W] != RSPO_GRANT)
      note_answer(int'(m_rsp_flit[RSPO_TGT_LSB+:AGENT_W]), int'(m_rsp_flit[RSPO_TXN_LSB+:TXN_W]));
    if (m_dat_valid === 1'b1) note_answer(int'(m_dat_flit[DATO_TGT_LSB+:AGENT_W]), int'(m_dat_flit[DATO_TXN_LSB+:TXN_W]));
    if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 &&
        longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]) == read_watch_line)
      read_watch_cycles.push_back(now);
  end

// SNOOP SETS
function automatic void snoops_since(longint line, longint from, output int targets[$], output int kinds,
                                     input int htxn = -1, input int op = -1);
  targets.delete();
  kinds = 0;
  foreach (snoop_trace[i])
    if (snoop_trace[i].line == line && snoop_trace[i].stamp >= from && (htxn < 0 || snoop_trace[i].htxn == htxn) &&
        (op < 0 || snoop_trace[i].op == op)) begin
      targets.push_back(snoop_trace[i].tgt);
      kinds |= 1 << snoop_trace[i].op;
    end
endfunction

function automatic bit same_agents(int seen[$], int expected[$], bit ordered);
  int sorted_seen[$];
  if (seen.size() != expected.size()) return 0;
  sorted_seen = seen;
  if (!ordered) sorted_seen.sort();
  foreach (expected[i]) if (sorted_seen[i] != expected[i]) return 0;
  return 1;
endfunction

// Every expected agent exactly once and nobody else. Group and broadcast jobs also go in
// ascending agent order, pointer lists in slot order.
function automatic void check_snoop_set(string label, int seen[$], int expected[$], bit ordered = 1);
  int missing[$];
  int extra[$];
  int sorted_expected[$];
  sorted_expected = expected;
  sorted_expected.sort();
  if (same_agents(seen, sorted_expected, ordered)) return;
  foreach (sorted_expected[i]) if (!(sorted_expected[i] inside {seen})) missing.push_back(sorted_expected[i]);
  foreach (seen[i]) if (!(seen[i] inside {sorted_expected})) extra.push_back(seen[i]);
  fail($sformatf("%s: %0d snoops, expected %0d; not snooped: %s; snooped in excess: %s%s", label, seen.size(),
                 sorted_expected.size(), agent_list(missing), agent_list(extra),
                 missing.size() == 0 && extra.size() == 0 ? "; an agent twice or out of ascending order" : ""));
endfunction

function automatic void check_kinds(string label, int seen[$], int kinds, int expected_kinds);
  if (seen.size() > 0 && kinds != expected_kinds)
    fail($sformatf("%s: snoop types %b, expected %b", label, kinds, expected_kinds));
endfunction

// REPLY CHECKS
function automatic void expect_data(int key, int state, bit forwarded, string label);
  req_t r;
  r = reqs[key];
  if (r.phase != RQ_DONE || !r.got_data || r.rstatus != STS_OK || r.rstate != state || r.rforwarded != forwarded)
    fail($sformatf("%s: %s of agent %0d ended in phase %0d with data %0d state %0d status %0d forwarded %0d, expected CompData %s %s",
                   label, request_name(r.op), r.agent, r.phase, r.got_data, r.rstate, r.rstatus, r.rforwarded,
                   state == LST_E ? "E" : state == LST_S ? "S" : "I", forwarded ? "from the owner" : "from the home"));
endfunction

task automatic read_expect(int agent, longint line, int state, bit forwarded, int snoops, string label);
  /*verilator no_inline_task*/
  int key;
  run(agent, REQ_READ_SHARED, line, key);
  expect_data(key, state, forwarded, label);
  if (reqs[key].snoops != snoops)
    fail($sformatf("%s: ReadShared of agent %0d saw %0d snoops of the line, expected %0d", label, agent,
                   reqs[key].snoops, snoops));
endtask

task automatic evict_expect(int agent, longint line, string label);
  int key;
  run(agent, REQ_EVICT, line, key);
  if (!reqs[key].got_comp || reqs[key].got_data) fail($sformatf("%s: Evict of agent %0d got no Comp", label, agent));
endtask

function automatic void expect_invalid(longint line, int agents[$], string label);
  foreach (agents[i])
    if (get_line(agents[i], line).state != LST_I)
      fail($sformatf("%s: agent %0d still holds the line in state %0d", label, agents[i],
                     get_line(agents[i], line).state));
endfunction

// the entry names one owner: a reader is forwarded by it and snoops nobody else
task automatic expect_owner(longint line, int owner, string label);
  int reader;
  reader = agent_outside({owner});
  read_expect(reader, line, LST_S, 1, 1, {label, ", read from the new owner"});
endtask

// the line has no entry: a reader gets E from memory with no snoop
task automatic expect_free(longint line, int used[$], string label);
  read_expect(agent_outside(used), line, LST_E, 0, 0, {label, ", read of a line without an entry"});
endtask

// BUILDING ENTRIES
// Readers in turn. On a line without an entry the first one gets E and the second is
// forwarded by it, on an owned line the first one is forwarded, and every later one gets S
// from memory with no snoop.
task automatic share_in_order(longint line, int agents[$], string label, bit owned = 0);
  /*verilator no_inline_task*/
  int key;
  bit forward;
  foreach (agents[i]) begin
    forward = owned ? i == 0 : i == 1;
    run(agents[i], REQ_READ_SHARED, line, key);
    expect_data(key, !owned && i == 0 ? LST_E : LST_S, forward, $sformatf("%s, reader %0d", label, i));
    if (reqs[key].snoops != forward)
      fail($sformatf("%s, reader %0d: %0d snoops of the line, expected %0d", label, i, reqs[key].snoops, forward));
  end
endtask

// NUM_PTRS+1 clustered readers overflow a new line
task automatic build_overflow(longint line, string label, output int sharers[$], output bit [63:0] groups,
                              input int used[$] = no_agents, input int first_group = -1, input int extra = 0);
  pick_clustered(NUM_PTRS + 1 + extra, used, sharers, first_group);
  share_in_order(line, sharers, label);
  groups = groups_of(sharers);
endtask

// one more reader, from a new group while two clear groups are left, else from a set group
task automatic add_reader(longint line, inout int sharers[$], inout bit [63:0] groups, input string label);
  int a;
  a = clear_groups(groups) >= 2 ? pick_clear(groups, sharers) : pick_set(groups, sharers);
  if (a < 0) a = agent_outside(sharers);
  read_expect(a, line, LST_S, 0, 0, {label, ", reader added to the overflowed entry"});
  sharers.push_back(a);
  groups[group_of(a)] = 1'b1;
endtask

function automatic void expected_set(bit coarse, bit [63:0] groups, int excluded, output int list[$]);
  if (coarse) group_members(groups, excluded, list);
  else everyone_but(excluded, list);
endfunction

// INVALIDATIONS
// Random traffic may run on other lines, so the line is taken as settled once it has seen
// no snoop for 64 cycles and no request of the testbench is open on it.
task automatic settle_line(longint line);
  /*verilator no_inline_task*/
  int count, still;
  if (!traffic_on) wait_quiet();
  still = 0;
  while (still < 64 && !test_over) begin
    count = snoops_of(line);
    @(negedge clk);
    still = snoops_of(line) == count && !line_busy(line) ? still + 1 : 0;
  end
endtask

function automatic bit line_busy(longint line);
  cline_t c;
  for (int a = 0; a < NUM_AGENTS_TB; a++) begin
    c = get_line(a, line);
    if (c.busy_txn >= 0 || c.evict_out || c.wb_out) return 1;
  end
  return 0;
endfunction

// The request runs alone, so every snoop of its line since it was issued is its own.
task automatic invalidate(int agent, int op, longint line, int expected[$], string label, output int key,
                          input bit [63:0] mask = '1);
  /*verilator no_inline_task*/
  longint from;
  int seen[$];
  int kinds;
  snoop_trace.delete();
  from = now;
  key = issue(agent, op, line, -1, mask, random_line());
  wait_done(key);
  settle_line(line);
  snoops_since(line, from, seen, kinds);
  check_snoop_set(label, seen, expected);
  check_kinds(label, seen, kinds, 1 << SNP_INV);
  $display("  case %s: %0d snoops, from agent %0d to %0d", label, seen.size(), seen.size() ? seen[0] : -1,
           seen.size() ? seen[$] : -1);
endtask

task automatic invalidate_atomic(int agent, bit cas, longint line, int expected[$], string label, output int key);
  longint from;
  longint addr;
  int size;
  int seen[$];
  int kinds;
  snoop_trace.delete();
  from = now;
  size = cas ? AMO_SIZE_128 : AMO_SIZE_64;
  addr = amo_addr(line, size);
  key = issue_atomic(agent, cas, addr, cas ? AMO_SWAP : AMO_ADD, size, -1, random_operand(), amo_now(addr, size));
  wait_done(key);
  settle_line(line);
  if (!reqs[key].got_data || reqs[key].rstatus != STS_OK) fail($sformatf("%s: atomic without a result", label));
  snoops_since(line, from, seen, kinds);
  check_snoop_set(label, seen, expected);
  check_kinds(label, seen, kinds, 1 << SNP_INV);
  $display("  case %s: %0d snoops", label, seen.size());
endtask

// START OF A TEST
task automatic coarse_start();
  coarse_geometry();
  mesh_quiet_knobs();
  trace_on = 1;
  apb_expect(MKH_PARAM0, field(group_count, MKH_PARAM0_GROUPS_MASK, MKH_PARAM0_GROUPS_SHIFT) |
             field(group_shift, MKH_PARAM0_GROUP_SHIFT_MASK, MKH_PARAM0_GROUP_SHIFT_SHIFT), "PARAM0 group fields",
             MKH_PARAM0_GROUPS_MASK | MKH_PARAM0_GROUP_SHIFT_MASK);
  apb_expect(MKH_FEATURE_CTRL, MKH_FEATURE_CTRL_RESET, "FEATURE_CTRL after reset");
  $display("%0d groups of %0d agents, %0d used, sharer field %0d bits", group_count, 1 << group_shift, groups_used,
           sharer_width);
endtask

// OVERFLOW, EVICTS AND THE FREE
task automatic test_coarse_overflow();
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int expected[$];
  bit [63:0] groups;
  int requester, key, pick, last, reader;
  string label;
  coarse_start();
  for (int mode = 0; mode < 2; mode++) begin
    write_overflow_mode(mode);

    // overflow, an add, then an invalidation from a non-holder of a set group
    label = $sformatf("mode %0d overflow", mode);
    line = fresh_line();
    build_overflow(line, label, sharers, groups);
    add_reader(line, sharers, groups, label);
    requester = pick_set(groups, sharers);
    if (requester < 0) requester = agent_outside(sharers);
    expected_set(mode, groups, requester, expected);
    invalidate(requester, REQ_READ_UNIQUE, line, expected, {label, ", ReadUnique"}, key);
    expect_data(key, LST_E, 0, {label, ", ReadUnique"});
    expect_invalid(line, sharers, label);
    expect_owner(line, requester, label);

    // the highest groups, invalidated from outside them
    label = $sformatf("mode %0d overflow in the top groups", mode);
    line = fresh_line();
    build_overflow(line, label, sharers, groups, no_agents, groups_used - 1 - NUM_PTRS / (1 << group_shift));
    requester = pick_clear(groups, sharers);
    if (requester < 0) requester = agent_outside(sharers);
    expected_set(mode, groups, requester, expected);
    invalidate(requester, REQ_READ_UNIQUE, line, expected, {label, ", ReadUnique"}, key);
    expect_invalid(line, sharers, label);

    // Evicts down to one holder, a reader, the last two Evicts and the free, with group 0
    // set, whose bit sits next to the count
    label = $sformatf("mode %0d Evicts to zero", mode);
    line = fresh_line();
    build_overflow(line, label, sharers, groups, no_agents, 0);
    add_reader(line, sharers, groups, label);
    while (sharers.size() > 1) begin
      pick = $urandom_range(sharers.size() - 1, 0);
      evict_expect(sharers[pick], line, label);
      sharers.delete(pick);
    end
    reader = agent_outside(sharers);
    read_expect(reader, line, LST_S, 0, 0, {label, ", reader with one holder left"});
    last = sharers[0];
    evict_expect(last, line, label);
    evict_expect(reader, line, label);
    expect_free(line, {last, reader}, label);
  end
endtask

// EVERY INVALIDATING REQUEST
task automatic test_coarse_invalidate();
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int expected[$];
  int used[$];
  bit [63:0] groups;
  int requester, key, target, io, kinds;
  int seen[$];
  longint from;
  stash_expect_t e;
  string label;
  coarse_start();
  write_overflow_mode(1);
  for (int kind = 0; kind < 9; kind++) begin
    line = fresh_line();
    label = $sformatf("coarse case %0d", kind);
    build_overflow(line, label, sharers, groups);
    io = io_agent();
    case (kind)
      0, 1: begin
        requester = kind == 0 ? pick_set(groups, sharers) : pick_clear(groups, sharers);
        if (requester < 0) requester = agent_outside(sharers);
        label = $sformatf("ReadUnique from agent %0d, %s group", requester, groups[group_of(requester)] ? "a set" :
                          "a clear");
        group_members(groups, requester, expected);
        invalidate(requester, REQ_READ_UNIQUE, line, expected, label, key);
        expect_data(key, LST_E, 0, label);
        expect_invalid(line, sharers, label);
        expect_owner(line, requester, label);
      end
      2: begin
        requester = sharers[$urandom_range(sharers.size() - 1, 0)];
        label = $sformatf("Upgrade from holder %0d", requester);
        group_members(groups, requester, expected);
        invalidate(requester, REQ_UPGRADE, line, expected, label, key);
        // no listed-agent rule reads a group bit, so the Upgrade is served with data
        expect_data(key, LST_E, 0, label);
        used = sharers;
        remove_agent(used, requester);
        expect_invalid(line, used, label);
        expect_owner(line, requester, label);
      end
      3: begin
        label = $sformatf("WritePartial from agent %0d", io);
        group_members(groups, -1, expected);
        invalidate(io, REQ_WRITE_PARTIAL, line, expected, label, key, partial_mask());
        if (!reqs[key].got_comp) fail($sformatf("%s: no Comp", label));
        expect_invalid(line, sharers, label);
        expect_free(line, sharers, label);
      end
      4, 5, 6, 7: begin
        // the target holds the line, is a non-holder in a set group, or sits in a clear group
        case (kind)
          4: target = sharers[$urandom_range(sharers.size() - 1, 0)];
          5: target = pick_set(groups, sharers);
          default: target = pick_clear(groups, sharers);
        endcase
        if (target < 0) target = agent_outside(sharers);
        label = $sformatf("WriteStash to agent %0d (%s), %s", target, target inside {sharers} ? "holder" :
                          groups[group_of(target)] ? "set group" : "clear group", kind % 2 ? "decline" : "accept");
        stash_knobs(kind % 2 == 0);
        stash_expect(io, line, target, kind >= 6 ? '1 : partial_mask(), random_line(), kind % 2 == 0, e);
        e.snoops = -1;
        snoop_trace.delete();
        from = now;
        stash_start(e);
        stash_finish(e);
        stash_check(e, label);
        snoops_since(line, from, seen, kinds, -1, SNP_INV);
        group_members(groups, -1, expected);
        check_snoop_set({label, ", invalidation"}, seen, expected);
        snoops_since(line, from, seen, kinds);
        if (kinds != (1 << SNP_INV | 1 << SNP_STASH)) fail($sformatf("%s: snoop types %b", label, kinds));
        used = sharers;
        if (kind % 2 == 0) remove_agent(used, target);
        expect_invalid(line, used, label);
        $display("  case %s: %0d invalidations", label, expected.size());
        stash_read_back(e, label);
        stash_accept_rate = 500;
        stash_force_decline = 0;
      end
      default: begin
        // atomics leave out nobody, their own caching agent included
        requester = pick_set(groups, sharers);
        if (requester < 0) requester = io;
        label = $sformatf("AtomicAlu from agent %0d", requester);
        group_members(groups, -1, expected);
        invalidate_atomic(requester, 0, line, expected, label, key);
        expect_invalid(line, sharers, label);
        line = fresh_line();
        build_overflow(line, label, sharers, groups);
        label = $sformatf("AtomicCas from agent %0d", io);
        group_members(groups, -1, expected);
        invalidate_atomic(io, 1, line, expected, label, key);
        expect_invalid(line, sharers, label);
      end
    endcase
  end
endtask

// CV-1: A NON-HOLDER OF A SET GROUP READS
task automatic test_coarse_nonmember_read();
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int expected[$];
  int extra[$];
  bit [63:0] groups;
  int reader, writer, key, owner, other;
  string label;
  coarse_start();
  write_overflow_mode(1);
  for (int round = 0; round < 4; round++) begin
    line = fresh_line();
    label = $sformatf("round %0d", round);
    build_overflow(line, label, sharers, groups);
    reader = round % 2 == 0 ? pick_set(groups, sharers) : pick_clear(groups, sharers);
    if (reader < 0) begin
      fail($sformatf("%s: no reader outside the holders at this size", label));
      continue;
    end
    label = $sformatf("reader %0d in a %s group, %s", reader, groups[group_of(reader)] ? "set" : "clear",
                      round < 2 ? "ReadUnique" : "WritePartial");
    read_expect(reader, line, LST_S, 0, 0, {label, ", the read"});
    groups[group_of(reader)] = 1'b1;

    // the first holders leave, the reader alone holds the line
    foreach (sharers[i]) evict_expect(sharers[i], line, label);

    if (round < 2) begin
      writer = agent_outside({sharers, reader});
      group_members(groups, writer, expected);
      invalidate(writer, REQ_READ_UNIQUE, line, expected, label, key);
      expect_data(key, LST_E, 0, label);
      expect_invalid(line, {reader}, label);
      expect_owner(line, writer, label);
    end else begin
      group_members(groups, -1, expected);
      invalidate(io_agent(), REQ_WRITE_PARTIAL, line, expected, label, key, partial_mask());
      expect_invalid(line, {reader}, label);
      expect_free(line, {reader}, label);
    end
  end

  // A owns, C of another group is forwarded, B of A's group adds, A and C evict, and C's
  // ReadUnique must still find B
  line = fresh_line();
  label = "owner, forwarded reader of another group, add in the owner's group";
  owner = pick_in_group(0, no_agents);
  reader = pick_in_group(0, {owner});
  other = pick_clear(groups_of({owner}), {owner, reader});
  if (reader < 0 || other < 0) begin
    fail($sformatf("%s: groups of %0d agents cannot hold it", label, 1 << group_shift));
    return;
  end
  share_in_order(line, {owner, other}, label);
  sharers = {owner, other};
  if (NUM_PTRS > 1) begin
    pick_clustered(NUM_PTRS - 1, {owner, reader, other}, extra, group_of(other));
    foreach (extra[i]) read_expect(extra[i], line, LST_S, 0, 0, {label, ", reader to the overflow"});
    sharers = {sharers, extra};
  end
  groups = groups_of(sharers);
  read_expect(reader, line, LST_S, 0, 0, {label, ", B's read"});
  foreach (sharers[i]) evict_expect(sharers[i], line, label);
  group_members(groups, other, expected);
  invalidate(other, REQ_READ_UNIQUE, line, expected, label, key);
  expect_data(key, LST_E, 0, label);
  expect_invalid(line, {reader}, label);
  expect_owner(line, other, label);
endtask

// CV-2: A HOLDER'S MISS VICTIMIZES THE COARSE LINE
// The coarse line takes way 0 of an empty set and every other way is allocated after it, so
// the replacement bits name way 0 next. Group 0 is always set, so a job that leaves out
// agent 0 by a zero requester field shows too.
task automatic fill_after(longint line, output longint filled[$]);
  int key;
  filled.delete();
  for (int w = 1; w < NUM_WAYS; w++) begin
    filled.push_back(line_in_set(line_set(line)));
    run(other_agent(-1), REQ_READ_UNIQUE, filled[w-1], key);
  end
  wait_quiet();
  wait_cycles(20);
endtask

function automatic void check_victim(string label, longint line, longint from, longint filled[$],
                                     bit [63:0] groups);
  int seen[$];
  int expected[$];
  int kinds;
  int htxn;
  snoops_since(line, from, seen, kinds);
  if (seen.size() == 0) begin
    foreach (filled[i]) begin
      snoops_since(filled[i], from, seen, kinds);
      if (seen.size() > 0) fail($sformatf("%s: the miss replaced way %0d, the replacement bits name way 0", label, i + 1));
    end
  end
  snoops_since(line, from, seen, kinds);
  group_members(groups, -1, expected);
  check_snoop_set({label, ", back-invalidation"}, seen, expected);
  check_kinds(label, seen, kinds, 1 << SNP_INV);
  htxn = -1;
  foreach (snoop_trace[i])
    if (snoop_trace[i].line == line && snoop_trace[i].stamp >= from) begin
      if (snoop_trace[i].htxn < NUM_TRK - 2)
        fail($sformatf("%s: snoop to agent %0d from tracker %0d, not a victim tracker", label, snoop_trace[i].tgt,
                       snoop_trace[i].htxn));
      else if (htxn >= 0 && snoop_trace[i].htxn != htxn)
        fail($sformatf("%s: snoops from victim trackers %0d and %0d", label, htxn, snoop_trace[i].htxn));
      htxn = snoop_trace[i].htxn;
    end
  $display("  case %s: %0d back-invalidation snoops", label, seen.size());
endfunction

task automatic test_coarse_victim_sharer();
  /*verilator no_inline_task*/
  longint line, miss;
  longint filled[$];
  int sharers[$];
  bit [63:0] groups;
  int holder, key, reader;
  longint from;
  string label;
  coarse_start();
  write_overflow_mode(1);
  for (int round = 0; round < 3; round++) begin
    line = fresh_line();
    build_overflow(line, $sformatf("round %0d", round), sharers, groups, no_agents, 0);
    holder = sharers[$urandom_range(sharers.size() - 1, 0)];
    label = $sformatf("holder %0d misses with %s", holder, round == 0 ? "ReadShared" : round == 1 ? "ReadUnique" :
                      "AtomicAlu");
    fill_after(line, filled);
    snoop_trace.delete();
    from = now;
    miss = line_in_set(line_set(line));
    if (round < 2) begin
      key = issue(holder, round ? REQ_READ_UNIQUE : REQ_READ_SHARED, miss);
      wait_done(key);
      expect_data(key, LST_E, 0, {label, ", the miss"});
    end else begin
      key = issue_atomic(holder, 0, amo_addr(miss, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1, random_operand());
      wait_done(key);
      if (!reqs[key].got_data || reqs[key].rstatus != STS_OK) fail($sformatf("%s: the miss got no result", label));
    end
    settle_line(line);
    check_victim(label, line, from, filled, groups);
    if (get_line(holder, line).state != LST_I) fail($sformatf("%s: the holder kept the victim line", label));
    expect_invalid(line, sharers, label);
    reader = agent_outside(sharers);
    run(reader, REQ_READ_UNIQUE, line, key);
    expect_data(key, LST_E, 0, {label, ", ReadUnique of the victimized line"});
    if (reqs[key].snoops != 0) fail($sformatf("%s: ReadUnique of the victimized line snooped %0d agents", label,
                                              reqs[key].snoops));
  end
endtask

// CV-3: AN OVERFLOWING ADD HELD IN ITS CHAIN ACROSS A MODE WRITE
// The add waits behind a read that memory holds back, and the write lands while it waits.
// Lines overflowed before the write keep the old kind, and one overflowed by a request sent
// after the write's PREADY takes the new kind.
task automatic mode_chain_round(bit old_mode);
  /*verilator no_inline_task*/
  longint held, late, early;
  int held_holders[$];
  int late_sharers[$];
  int early_sharers[$];
  int used[$];
  int expected_old[$];
  int expected_new[$];
  int seen[$];
  bit [63:0] groups;
  int head, adder, late_adder, late_key, requester, key, head_key, kinds, match_mask;
  longint first_answer, from;
  string label;
  label = $sformatf("mode %0d to %0d", old_mode, !old_mode);
  write_overflow_mode(old_mode);
  held = fresh_line();
  late = fresh_line();
  early = fresh_line();

  // the line overflowed before the write, and the line that overflows after it
  pick_clustered(NUM_PTRS + 1, no_agents, early_sharers);
  share_in_order(early, early_sharers, {label, ", overflow before the write"});
  pick_clustered(NUM_PTRS + 1, no_agents, late_sharers);
  late_adder = late_sharers.pop_back();
  share_in_order(late, late_sharers, {label, ", line to overflow after the write"});

  // the held line: NUM_PTRS holders and a ReadOnce ahead, or with one pointer the first reader's miss ahead
  pick_clustered(NUM_PTRS + 1, no_agents, held_holders);
  adder = held_holders.pop_back();
  if (NUM_PTRS > 1) share_in_order(held, held_holders, {label, ", held line"});
  wait_quiet();
  memory.read_latency = 600;
  read_watch_line = held;
  read_watch_cycles.delete();
  port_answer.delete();
  answer_watch = 1;
  if (NUM_PTRS > 1) head = io_agent();
  else head = held_holders[0];
  head_key = issue(head, NUM_PTRS > 1 ? REQ_READ_ONCE : REQ_READ_SHARED, held);
  while (read_watch_cycles.size() == 0 && !test_over) @(negedge clk);
  key = issue(adder, REQ_READ_SHARED, held);
  wait_cycles(30);
  if (reqs[key].first_send == 0) fail($sformatf("%s: the overflowing ReadShared was not sent", label));
  // The late add is queued in the write's PREADY cycle, so its flit is on the port in the
  // first cycle that must see the new mode.
  fork
    write_overflow_mode(!old_mode);
    begin
      while (!(s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready === 1'b1) && !test_over) @(negedge clk);
      late_key = issue(late_adder, REQ_READ_SHARED, late);
    end
  join
  wait_done(late_key);
  expect_data(late_key, LST_S, NUM_PTRS == 1, {label, ", overflow after the write"});
  if (reqs[late_key].first_send != mode_taken + 1)
    fail($sformatf("%s: the late add left in cycle %0d, PREADY was high in cycle %0d", label,
                   reqs[late_key].first_send - reset_end, mode_taken - reset_end));
  wait_done(head_key);
  wait_done(key);
  wait_quiet();
  memory.read_latency = 40;
  answer_watch = 0;

  // the held add's first answer at the ports: a read of the line after its request, a forward
  // snoop naming it, or a reply to it
  first_answer = port_answer.exists(key) ? port_answer[key] : now;
  foreach (read_watch_cycles[i])
    if (read_watch_cycles[i] > reqs[key].first_send && read_watch_cycles[i] < first_answer)
      first_answer = read_watch_cycles[i];
  read_watch_line = -1;
  expect_data(key, LST_S, NUM_PTRS == 1, {label, ", held add"});
  held_holders.push_back(adder);
  $display("  %s: held add sent in cycle %0d, mode written in cycles %0d to %0d, first answer in cycle %0d",
           label, reqs[key].first_send - reset_end, mode_setup - reset_end, mode_taken - reset_end,
           first_answer - reset_end);

  // the held line: either kind while its add saw no answer before the write began
  used = held_holders;
  requester = pick_clear(groups_of(held_holders), used);
  if (requester < 0) requester = agent_outside(used);
  expected_set(old_mode, groups_of(held_holders), requester, expected_old);
  expected_set(!old_mode, groups_of(held_holders), requester, expected_new);
  snoop_trace.delete();
  from = now;
  run(requester, REQ_READ_UNIQUE, held, key);
  wait_quiet();
  expect_data(key, LST_E, 0, {label, ", ReadUnique of the held line"});
  snoops_since(held, from, seen, kinds);
  check_kinds(label, seen, kinds, 1 << SNP_INV);
  if (first_answer < mode_setup) begin
    check_snoop_set({label, ", held line answered before the write"}, seen, expected_old);
  end else begin
    match_mask = same_agents(seen, expected_old, 1) + 2 * same_agents(seen, expected_new, 1);
    if (match_mask == 0)
      fail($sformatf("%s: ReadUnique of the held line snooped %0d agents (%s), neither the %0d of mode %0d nor the %0d of mode %0d",
                     label, seen.size(), agent_list(seen), expected_old.size(), old_mode, expected_new.size(),
                     !old_mode));
    $display("  case %s: held line snooped as mode %s, %0d snoops", label, match_mask == 3 ? "either" : match_mask == 1 ?
             $sformatf("%0d", old_mode) : $sformatf("%0d", !old_mode), seen.size());
  end
  expect_invalid(held, held_holders, label);

  // the line overflowed before the write keeps its kind, the one after takes the new mode
  requester = pick_clear(groups_of(early_sharers), early_sharers);
  if (requester < 0) requester = agent_outside(early_sharers);
  expected_set(old_mode, groups_of(early_sharers), requester, expected_old);
  invalidate(requester, REQ_READ_UNIQUE, early, expected_old, {label, ", line overflowed before the write"}, key);
  late_sharers.push_back(late_adder);
  requester = pick_clear(groups_of(late_sharers), late_sharers);
  if (requester < 0) requester = agent_outside(late_sharers);
  expected_set(!old_mode, groups_of(late_sharers), requester, expected_new);
  invalidate(requester, REQ_READ_UNIQUE, late, expected_new, {label, ", line overflowed after the write"}, key);
endtask

task automatic test_coarse_mode_chain();
  /*verilator no_inline_task*/
  coarse_start();
  mode_chain_round(0);
  mode_chain_round(1);
endtask

// A NEW SHARER DURING A COARSE INVALIDATION
// Answers are slow, so readers arrive while the snoops go out and while answers are
// missing: one from a clear group, one holder already invalidated, one non-holder of a
// set group. A final ReadUnique shows what the entry holds.
task automatic fifth_sharer_coarse(bit upgrade);
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int readers[$];
  int reader_keys[$];
  int holders[$];
  int expected[$];
  int used[$];
  int seen[$];
  bit [63:0] groups;
  int requester, key, final_agent, final_key, kinds, base;
  longint from, last_snoop;
  string label;
  label = upgrade ? "Upgrade" : "ReadUnique";
  line = fresh_line();
  build_overflow(line, label, sharers, groups);
  requester = upgrade ? sharers[0] : pick_set(groups, sharers);
  if (requester < 0) requester = agent_outside(sharers);
  used = sharers;
  used.push_back(requester);
  readers.push_back(pick_clear(groups, used));
  if (readers[0] < 0) readers[0] = agent_outside(used);
  used.push_back(readers[0]);
  readers.push_back(sharers[1]);
  readers.push_back(pick_set(groups, used));
  if (readers[2] < 0) readers.delete(2);
  group_members(groups, requester, expected);

  snoop_trace.delete();
  from = now;
  answer_delay = 300;
  base = snoops_of(line);
  key = issue(requester, upgrade ? REQ_UPGRADE : REQ_READ_UNIQUE, line);
  wait_snoops(line, base + 1);
  reader_keys.push_back(issue(readers[0], REQ_READ_SHARED, line));
  while (get_line(readers[1], line).state != LST_I && !test_over) @(negedge clk);
  reader_keys.push_back(issue(readers[1], REQ_READ_SHARED, line));
  if (readers.size() > 2) begin
    wait_snoops(line, base + expected.size());
    reader_keys.push_back(issue(readers[2], REQ_READ_SHARED, line));
  end
  wait_done(key);
  answer_delay = 0;
  do_store(requester, line);
  foreach (reader_keys[i]) wait_done(reader_keys[i]);
  wait_quiet();

  snoops_since(line, from, seen, kinds, reqs[key].rhtxn);
  check_snoop_set({label, ", coarse invalidation"}, seen, expected);
  check_kinds(label, seen, kinds, 1 << SNP_INV);
  expect_data(key, LST_E, 0, label);
  last_snoop = 0;
  foreach (snoop_trace[i])
    if (snoop_trace[i].line == line && snoop_trace[i].htxn == reqs[key].rhtxn && snoop_trace[i].stamp <= reqs[key].done_cycle)
      last_snoop = snoop_trace[i].stamp;
  if (reqs[reader_keys[0]].first_send > last_snoop)
    fail($sformatf("%s: the first reader left in cycle %0d, after the last snoop in cycle %0d", label,
                   reqs[reader_keys[0]].first_send - reset_end, last_snoop - reset_end));
  foreach (reader_keys[i]) begin
    if (reqs[reader_keys[i]].first_send >= reqs[key].done_cycle)
      fail($sformatf("%s: reader %0d left after the invalidation ended", label, readers[i]));
    expect_data(reader_keys[i], LST_S, i == 0, $sformatf("%s, reader %0d", label, readers[i]));
  end

  // the entry: the requester and the readers, overflowed in mode 1 if they are too many
  holders = readers;
  holders.push_front(requester);
  final_agent = agent_outside(holders);
  if (holders.size() > NUM_PTRS) group_members(groups_of(holders), final_agent, expected);
  else expected = holders;
  snoop_trace.delete();
  from = now;
  run(final_agent, REQ_READ_UNIQUE, line, final_key);
  wait_quiet();
  snoops_since(line, from, seen, kinds);
  check_snoop_set({label, ", later ReadUnique"}, seen, expected, holders.size() > NUM_PTRS);
  expect_data(final_key, LST_E, 0, {label, ", later ReadUnique"});
  expect_invalid(line, holders, label);
  $display("  case %s: %0d snoops, readers %s, %0d holders after", label, seen.size(), agent_list(readers),
           holders.size());
endtask

task automatic test_coarse_fifth_sharer();
  /*verilator no_inline_task*/
  coarse_start();
  write_overflow_mode(1);
  fifth_sharer_coarse(0);
  fifth_sharer_coarse(1);
  fifth_sharer_coarse(0);
endtask

// A CLEAN EVICT CROSSING A COARSE SNOOP
// Order 0: the snoop reaches the holder while its Evict is outstanding. Order 1: the Evict's
// Comp comes first. Order 2: the Evict is sent ahead of the ReadUnique. The holder is
// snooped in every order, because a remove leaves the group bits alone.
task automatic test_coarse_evict_cross();
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int expected[$];
  int seen[$];
  bit [63:0] groups;
  int requester, holder, key_request, key_evict, kinds;
  longint from;
  string label;
  coarse_start();
  write_overflow_mode(1);
  for (int round = 0; round < 6; round++) begin
    line = fresh_line();
    label = $sformatf("Evict crossing, order %0d", round % 3);
    build_overflow(line, label, sharers, groups);
    holder = sharers[$urandom_range(sharers.size() - 1, 0)];
    requester = round < 3 ? pick_set(groups, sharers) : pick_clear(groups, sharers);
    if (requester < 0) requester = agent_outside(sharers);
    group_members(groups, requester, expected);
    snoop_trace.delete();
    from = now;
    if (round % 3 == 2) begin
      key_evict = issue(holder, REQ_EVICT, line);
      wait_cycles(2);
      key_request = issue(requester, REQ_READ_UNIQUE, line);
    end else begin
      hold_crossing(round % 3 + 1);
      key_request = issue(requester, REQ_READ_UNIQUE, line);
      wait_cycles(12);
      key_evict = issue(holder, REQ_EVICT, line);
    end
    wait_done(key_request);
    wait_done(key_evict);
    hold_crossing(0);
    wait_quiet();
    snoops_since(line, from, seen, kinds);
    check_snoop_set(label, seen, expected);
    check_kinds(label, seen, kinds, 1 << SNP_INV);
    if (!reqs[key_evict].got_comp) fail($sformatf("%s: the Evict got no Comp", label));
    expect_data(key_request, LST_E, 0, label);
    expect_invalid(line, sharers, label);
    expect_owner(line, requester, label);
    $display("  case %s: holder %0d, requester %0d, %0d snoops", label, holder, requester, seen.size());
  end
endtask

// VICTIMIZATION WHILE AN ATOMIC WAITS
// Rounds 0 and 1: the victim's answers are slow and the atomic arrives after its first snoop,
// so it waits for the victim and then finds no entry. Rounds 2 to 5: the miss and the atomic
// are sent close together in either order, and exactly one of them invalidates the line.
task automatic test_coarse_victim_amo();
  /*verilator no_inline_task*/
  longint line, miss;
  longint filled[$];
  int sharers[$];
  int expected[$];
  int seen[$];
  bit [63:0] groups;
  int atomic_agent, key_amo, key_miss, key, kinds, htxn, base, gap;
  longint from, addr, last_victim_snoop;
  string label;
  coarse_start();
  write_overflow_mode(1);
  for (int round = 0; round < 6; round++) begin
    line = fresh_line();
    build_overflow(line, $sformatf("round %0d", round), sharers, groups, no_agents, 0);
    atomic_agent = round % 2 ? io_agent() : pick_set(groups, sharers);
    if (atomic_agent < 0) atomic_agent = io_agent();
    label = $sformatf("round %0d, atomic from agent %0d", round, atomic_agent);
    fill_after(line, filled);
    miss = line_in_set(line_set(line));
    addr = amo_addr(line, AMO_SIZE_64);
    snoop_trace.delete();
    from = now;
    base = snoops_of(line);
    if (round < 2) begin
      answer_delay = 200;
      key_miss = issue(agent_outside(sharers), REQ_READ_SHARED, miss);
      wait_snoops(line, base + 1);
      key_amo = issue_atomic(atomic_agent, 0, addr, AMO_ADD, AMO_SIZE_64, -1, random_operand());
      while (reqs[key_amo].first_send == 0 && !test_over) @(negedge clk);
      answer_delay = 0;
    end else begin
      gap = round % 2;
      if (round < 4) begin
        key_miss = issue(agent_outside(sharers), REQ_READ_SHARED, miss);
        wait_cycles(gap);
        key_amo = issue_atomic(atomic_agent, 0, addr, AMO_ADD, AMO_SIZE_64, -1, random_operand());
      end else begin
        key_amo = issue_atomic(atomic_agent, 0, addr, AMO_ADD, AMO_SIZE_64, -1, random_operand());
        wait_cycles(gap);
        key_miss = issue(agent_outside(sharers), REQ_READ_SHARED, miss);
      end
    end
    wait_done(key_amo);
    wait_done(key_miss);
    settle_line(line);
    if (!reqs[key_amo].got_data || reqs[key_amo].rstatus != STS_OK) fail($sformatf("%s: atomic without a result",
                                                                                   label));

    // one invalidation of the line, by a single tracker, nobody left out
    snoops_since(line, from, seen, kinds);
    group_members(groups, -1, expected);
    check_snoop_set(label, seen, expected);
    check_kinds(label, seen, kinds, 1 << SNP_INV);
    htxn = -1;
    last_victim_snoop = 0;
    foreach (snoop_trace[i])
      if (snoop_trace[i].line == line && snoop_trace[i].stamp >= from) begin
        if (htxn >= 0 && snoop_trace[i].htxn != htxn)
          fail($sformatf("%s: snoops of the line from trackers %0d and %0d", label, htxn, snoop_trace[i].htxn));
        htxn = snoop_trace[i].htxn;
        last_victim_snoop = snoop_trace[i].stamp;
      end
    if (round < 2) begin
      if (htxn < NUM_TRK - 2) fail($sformatf("%s: the line was invalidated by tracker %0d, not by its victim", label,
                                             htxn));
      if (reqs[key_amo].first_send > last_victim_snoop + 200 || reqs[key_amo].done_cycle <= last_victim_snoop)
        fail($sformatf("%s: the atomic left in cycle %0d and ended in cycle %0d, the victim snooped until cycle %0d",
                       label, reqs[key_amo].first_send - reset_end, reqs[key_amo].done_cycle - reset_end,
                       last_victim_snoop - reset_end));
    end
    expect_invalid(line, sharers, label);
    $display("  case %s: invalidated by tracker %0d (%s)", label, htxn, htxn >= NUM_TRK - 2 ? "victim" : "atomic");

    // the line ends home owned, or written back if the victim took it after the atomic
    run(agent_outside(sharers), REQ_READ_SHARED, line, key);
    expect_data(key, LST_E, 0, {label, ", read after the atomic"});
    if (reqs[key].snoops != 0) fail($sformatf("%s: the read after the atomic snooped %0d agents", label,
                                              reqs[key].snoops));
  end
endtask

// WRITESTASH TO A COARSE ENTRY
task automatic test_coarse_stash();
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int expected[$];
  int seen[$];
  int used[$];
  bit [63:0] groups;
  int target, kinds, writer;
  bit accept;
  longint from;
  stash_expect_t e;
  string label;
  coarse_start();
  write_overflow_mode(1);
  for (int round = 0; round < 6; round++) begin
    line = fresh_line();
    build_overflow(line, $sformatf("round %0d", round), sharers, groups);
    accept = round < 3;
    case (round % 3)
      0: target = sharers[$urandom_range(sharers.size() - 1, 0)];
      1: target = pick_set(groups, sharers);
      default: target = pick_clear(groups, sharers);
    endcase
    if (target < 0) target = agent_outside(sharers);
    writer = io_agent();
    label = $sformatf("%s by agent %0d (%s)", accept ? "accept" : "decline", target, target inside {sharers} ?
                      "holder" : groups[group_of(target)] ? "set group" : "clear group");
    stash_knobs(accept);
    stash_expect(writer, line, target, round % 2 ? '1 : partial_mask(), random_line(), accept, e);
    e.snoops = -1;
    snoop_trace.delete();
    from = now;
    stash_start(e);
    stash_finish(e);
    stash_check(e, label);
    snoops_since(line, from, seen, kinds, -1, SNP_INV);
    group_members(groups, -1, expected);
    check_snoop_set({label, ", invalidation"}, seen, expected);
    snoops_since(line, from, seen, kinds, -1, SNP_STASH);
    if (seen.size() != 1 || seen[0] != target) fail($sformatf("%s: SnpStash to %s, expected agent %0d", label,
                                                               agent_list(seen), target));
    used = sharers;
    if (accept) remove_agent(used, target);
    expect_invalid(line, used, label);
    stash_read_back(e, label);
  end
  stash_accept_rate = 500;
  stash_force_decline = 0;
endtask

// FLUSH AND SCRUB WITH COARSE ENTRIES
// A correctable error is put into one coarse entry, and a scrub pass corrects it. The flush
// then back-invalidates every group member of each coarse entry, every caching agent of a
// counted one and the list of a pointer one.
task automatic flush_entry(longint line, int kind, bit [63:0] groups, int owner, inout longint lines[$],
                           inout int kinds[$], inout bit [63:0] line_groups[$], inout int owners[$]);
  lines.push_back(line);
  kinds.push_back(kind);
  line_groups.push_back(groups);
  owners.push_back(owner);
endtask

task automatic test_coarse_flush_scrub();
  /*verilator no_inline_task*/
  longint lines[$];
  int kinds[$];  // 0 coarse, 1 counted, 2 listed, 3 owned
  bit [63:0] line_groups[$];
  int owners[$];
  int sharers[$];
  int listed[$];
  int holders[$];
  int expected[$];
  int seen[$];
  bit [63:0] groups;
  int key, seen_kinds, requester, bit_index, scrubbed;
  longint from, line;
  bit [31:0] rdata;
  string label;
  string kind_names[4] = '{"coarse", "counted", "listed", "owned"};
  coarse_start();
  apb_write(MKH_IRQ_ENABLE, '0);

  // a counted entry, three coarse ones, and a listed or owned one
  write_overflow_mode(0);
  line = fresh_line();
  build_overflow(line, "counted", sharers, groups);
  flush_entry(line, 1, groups, -1, lines, kinds, line_groups, owners);
  write_overflow_mode(1);
  for (int i = 0; i < 3; i++) begin
    line = fresh_line();
    build_overflow(line, "coarse", sharers, groups, no_agents, -1, 1);
    flush_entry(line, 0, groups, -1, lines, kinds, line_groups, owners);
  end
  scrubbed = 3;
  line = fresh_line();
  pick_clustered(NUM_PTRS > 1 ? 2 : 1, no_agents, listed);
  share_in_order(line, listed, "listed");
  flush_entry(line, NUM_PTRS > 1 ? 2 : 3, '0, listed[0], lines, kinds, line_groups, owners);

  // a correctable error goes into the last coarse entry with the Evict of one holder
  wait_quiet();
  wait_cycles(64);
  bit_index = $clog2(NUM_CA + 1) + group_of(pick_set(line_groups[scrubbed], no_agents));
  apb_write(MKH_ERR_INJECT, inject_value(0, bit_index, 0));
  holders_of(lines[scrubbed], holders);
  evict_expect(holders[0], lines[scrubbed], "Evict carrying the injected error");
  wait_cycles(20);
  apb_read(MKH_ERR_INJECT, rdata);
  if (rdata & MKH_ERR_INJECT_ARM_MASK) fail("ARM still set after the Evict");
  expect_ecc(0, 0, "error in a coarse entry before any read");

  // one scrub pass over every set
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
  scrub_advance(NUM_SETS + 1, 200 * longint'(NUM_SETS), "scrub pass over coarse entries");
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_RESET & ~MKH_SCRUB_CTRL_ENABLE_MASK);
  expect_ecc(1, 0, "after the scrub pass");

  // a coarse entry after the scrub, invalidated by a ReadUnique, stays owned for the flush
  holders_of(lines[1], holders);
  requester = pick_set(line_groups[1], holders);
  if (requester < 0) requester = pick_clear(line_groups[1], holders);
  group_members(line_groups[1], requester, expected);
  invalidate(requester, REQ_READ_UNIQUE, lines[1], expected, "coarse entry after the scrub", key);
  expect_data(key, LST_E, 0, "coarse entry after the scrub");
  kinds[1] = 3;
  owners[1] = requester;

  // the flush
  snoop_trace.delete();
  from = now;
  apb_write(MKH_FLUSH_CTRL, MKH_FLUSH_CTRL_START_MASK);
  wait_flush_done(200 * NUM_SETS + 200000, "flush with coarse entries");
  apb_write(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK);
  wait_quiet();
  wait_memory_quiet();
  foreach (lines[i]) begin
    label = $sformatf("flush of the %s line %0d", kind_names[kinds[i]], i);
    snoops_since(lines[i], from, seen, seen_kinds);
    case (kinds[i])
      0: group_members(line_groups[i], -1, expected);
      1: everyone_but(-1, expected);
      2: expected = listed;
      default: expected = {owners[i]};
    endcase
    check_snoop_set(label, seen, expected, kinds[i] < 2);
    check_kinds(label, seen, seen_kinds, kinds[i] == 3 ? 1 << SNP_INV_DATA : 1 << SNP_INV);
    holders_of(lines[i], holders);
    if (holders.size() > 0) fail($sformatf("%s: agents %s still hold the line", label, agent_list(holders)));
    $display("  case %s: %0d snoops", label, seen.size());
  end
  foreach (lines[i]) expect_free(lines[i], no_agents, $sformatf("line %0d after the flush", i));
  expect_ecc(1, 0, "after the flush");
endtask

// ECC ERRORS IN A COARSE ENTRY
// The entry takes way 0 of an empty set, and the Evict of one holder writes it with the
// injection armed. A single flip is corrected for the next op. A double one makes the entry
// invalid, the holders' copies are then unknown to the directory, and the next ReadUnique
// is served as a miss.
function automatic int coarse_ecc_r();
  int entry_w;
  entry_w = 3 + (LINE_W - SLICE_W - $clog2(NUM_SETS)) + sharer_width;
  for (int r = 1; r < 16; r++) if ((1 << r) >= entry_w + r + 1) return r;
  return 16;
endfunction

task automatic test_coarse_ecc();
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int expected[$];
  bit [63:0] groups;
  int bit_a, bit_b, requester, key, cnt_w, clear;
  longint corrected, uncorrected;
  bit [31:0] rdata;
  inject_case_t c;
  string label;
  coarse_start();
  apb_write(MKH_IRQ_ENABLE, '0);
  write_overflow_mode(1);
  cnt_w = $clog2(NUM_CA + 1);
  corrected = 0;
  uncorrected = 0;
  for (int round = 0; round < 5; round++) begin
    line = fresh_line();
    build_overflow(line, $sformatf("round %0d", round), sharers, groups, no_agents, -1, 1);
    clear = pick_clear(groups, no_agents);
    case (round)
      0: bit_a = cnt_w + group_of(sharers[$]);
      1: bit_a = clear >= 0 ? cnt_w + group_of(clear) : cnt_w + group_of(sharers[0]);
      2: bit_a = $urandom_range(cnt_w - 1, 0);
      3: bit_a = cnt_w + group_of(sharers[0]);
      default: bit_a = $urandom_range(cnt_w - 1, 0);
    endcase
    bit_b = round == 3 ? (clear >= 0 ? cnt_w + group_of(clear) : bit_a + 1) : cnt_w + group_of(sharers[$]);
    if (bit_b == bit_a) bit_b = bit_a + 1;
    c = '{default: 0};
    c.line = line;
    c.set = line_set(line);
    c.way = 0;
    c.double_flip = round >= 3;
    c.bit_a = bit_a;
    c.bit_b = bit_b;
    c.syndrome = c.double_flip ? hamming_position(bit_a) ^ hamming_position(bit_b) :
        (1 << coarse_ecc_r()) | hamming_position(bit_a);
    label = $sformatf("%s flip at bit %0d%s of a coarse entry", c.double_flip ? "double" : "single", bit_a,
                      c.double_flip ? $sformatf(" and %0d", bit_b) : "");
    wait_quiet();
    wait_cycles(64);
    apb_write(MKH_ERR_INJECT, inject_value(c.double_flip, bit_a, bit_b));
    evict_expect(sharers[0], line, label);
    sharers.delete(0);
    wait_cycles(20);
    apb_read(MKH_ERR_INJECT, rdata);
    if (rdata & MKH_ERR_INJECT_ARM_MASK) fail($sformatf("%s: ARM still set after the Evict", label));
    expect_ecc(corrected, uncorrected, {label, ", before the entry is read"});

    requester = pick_set(groups, sharers);
    if (requester < 0) requester = agent_outside(sharers);
    if (c.double_flip) begin
      // coherence of the line is lost, so the testbench forgets the copies
      foreach (sharers[i]) set_state(sharers[i], line, LST_I);
      expected.delete();
      uncorrected++;
    end else begin
      group_members(groups, requester, expected);
      corrected++;
    end
    invalidate(requester, REQ_READ_UNIQUE, line, expected, label, key);
    expect_data(key, LST_E, 0, label);
    expect_ecc(corrected, uncorrected, label);
    apb_expect(c.double_flip ? MKH_ECC_UE_LOG : MKH_ECC_CE_LOG, ecc_log_value(c), {label, ", log"});
    expect_owner(line, requester, label);
    expect_ecc(corrected, uncorrected, {label, ", after the next use"});
  end
endtask

// OVERFLOW_MODE TOGGLED IN MID-TRAFFIC
// Random traffic runs on other sets. Each entry keeps its kind through the mode writes
// until an invalidation or a free rewrites it.
task automatic test_coarse_mode_toggle_directed();
  /*verilator no_inline_task*/
  longint counted, coarse, freed;
  int counted_sharers[$];
  int coarse_sharers[$];
  int freed_sharers[$];
  int readers[$];
  int expected[$];
  int avoid[$];
  bit [63:0] counted_groups, coarse_groups, freed_groups;
  int requester, coarse_owner, key, pick;
  coarse_start();
  counted = fresh_line();
  coarse = fresh_line();
  freed = fresh_line();
  avoid = {line_set(counted), line_set(coarse), line_set(freed)};
  set_pool_avoiding(24, 6, avoid);
  mesh_defaults();
  withhold_rate = 0;
  traffic_rate = 200;
  traffic_on = 1;

  write_overflow_mode(0);
  build_overflow(counted, "counted", counted_sharers, counted_groups);
  write_overflow_mode(1);
  build_overflow(coarse, "coarse", coarse_sharers, coarse_groups);
  build_overflow(freed, "coarse to be freed", freed_sharers, freed_groups);
  write_overflow_mode(0);
  add_reader(coarse, coarse_sharers, coarse_groups, "coarse in mode 0");
  add_reader(counted, counted_sharers, counted_groups, "counted in mode 0");
  write_overflow_mode(1);
  add_reader(counted, counted_sharers, counted_groups, "counted in mode 1");
  add_reader(coarse, coarse_sharers, coarse_groups, "coarse in mode 1");
  write_overflow_mode(0);

  // each kind kept until now
  coarse_owner = pick_clear(coarse_groups, coarse_sharers);
  if (coarse_owner < 0) coarse_owner = agent_outside(coarse_sharers);
  group_members(coarse_groups, coarse_owner, expected);
  invalidate(coarse_owner, REQ_READ_UNIQUE, coarse, expected, "coarse entry through four mode writes", key);
  requester = pick_clear(counted_groups, counted_sharers);
  if (requester < 0) requester = agent_outside(counted_sharers);
  everyone_but(requester, expected);
  invalidate(requester, REQ_READ_UNIQUE, counted, expected, "counted entry through four mode writes", key);

  // the invalidated coarse line, now owned, overflows again in mode 0
  pick_clustered(NUM_PTRS, {coarse_owner}, readers);
  share_in_order(coarse, readers, "owned line shared again in mode 0", 1);
  readers.push_back(coarse_owner);
  requester = agent_outside(readers);
  everyone_but(requester, expected);
  invalidate(requester, REQ_READ_UNIQUE, coarse, expected, "line overflowed again in mode 0", key);

  // the freed coarse line starts a new group vector in mode 1
  write_overflow_mode(1);
  while (freed_sharers.size() > 0) begin
    pick = $urandom_range(freed_sharers.size() - 1, 0);
    evict_expect(freed_sharers[pick], freed, "Evicts to zero");
    freed_sharers.delete(pick);
  end
  pick_clustered(NUM_PTRS + 1, no_agents, freed_sharers);
  share_in_order(freed, freed_sharers, "freed line shared again in mode 1");
  freed_groups = groups_of(freed_sharers);
  requester = pick_clear(freed_groups, freed_sharers);
  if (requester < 0) requester = agent_outside(freed_sharers);
  group_members(freed_groups, requester, expected);
  invalidate(requester, REQ_READ_UNIQUE, freed, expected, "freed line overflowed again in mode 1", key);
  traffic_on = 0;
  drain();
endtask

// RESET WITH COARSE ENTRIES
// A coarse invalidation and a WritePartial are in flight under traffic when the reset
// comes. The first request after it goes on the first request credit, its CompAck or data
// follow at once, and the mode written in cycle 0 or the reset value decides the next
// overflow.
task automatic test_coarse_reset();
  /*verilator no_inline_task*/
  longint first, second, line;
  int sharers[$];
  int second_sharers[$];
  int expected[$];
  bit [63:0] groups, second_groups;
  int key, requester, io;
  bit [31:0] value;
  string label;
  coarse_start();
  for (int round = 0; round < 2; round++) begin
    label = $sformatf("round %0d", round);
    mesh_defaults();
    withhold_rate = 0;
    set_pool_random(16, 4);
    write_overflow_mode(1);
    first = fresh_line();
    second = fresh_line();
    build_overflow(first, label, sharers, groups);
    build_overflow(second, label, second_sharers, second_groups);
    traffic_on = 1;
    wait_cycles(300);
    answer_delay = 200;
    requester = pick_set(groups, sharers);
    if (requester < 0) requester = agent_outside(sharers);
    key = issue(requester, REQ_READ_UNIQUE, first);
    key = issue(io_agent(), REQ_WRITE_PARTIAL, second, -1, partial_mask(), random_line());
    wait_snoops(first, snoops_of(first) + 1);
    wait_cycles($urandom_range(40, 5));
    traffic_on = 0;
    answer_delay = 0;
    mesh_quiet_knobs();

    reset_pulse(2 + round);
    resync_model();
    ras_monitor_reset();
      if (round == 0) begin
      mode_setup = now;
      apb_write(MKH_FEATURE_CTRL, MKH_FEATURE_CTRL_RESET | MKH_FEATURE_CTRL_OVERFLOW_MODE_MASK);
      mode_taken = now - 1;
    end else begin
      apb_read(MKH_FEATURE_CTRL, value);
      if (value !== MKH_FEATURE_CTRL_RESET) fail($sformatf("%s: FEATURE_CTRL read in cycle 0 gave %h", label, value));
    end

    // the first request on the first credit, on a line that was coarse before the reset
    if (round == 0) key = issue(sharers[0], REQ_READ_UNIQUE, first);
    else begin
      io = io_agent();
      data_delay_max = 0;
      key = issue(io, REQ_WRITE_PARTIAL, second, -1, partial_mask(), random_line());
    end
    wait_done(key, NUM_SETS + 2000);
    data_delay_max = 4;
    if (reqs[key].first_send - reset_end > NUM_SETS + 9)
      fail($sformatf("%s: first request sent in cycle %0d", label, reqs[key].first_send - reset_end));
    if (reqs[key].snoops != 0) fail($sformatf("%s: the first request after the reset snooped %0d agents", label,
                                              reqs[key].snoops));
    if (round == 0) expect_data(key, LST_E, 0, {label, ", ReadUnique on the first credit"});
    else if (!reqs[key].got_comp) fail($sformatf("%s: WritePartial on the first credit got no Comp", label));
    wait_quiet();

    // the next overflow takes the mode of cycle 0
    line = fresh_line();
    build_overflow(line, {label, ", overflow after the reset"}, sharers, groups);
    requester = pick_clear(groups, sharers);
    if (requester < 0) requester = agent_outside(sharers);
    expected_set(round == 0, groups, requester, expected);
    invalidate(requester, REQ_READ_UNIQUE, line, expected, $sformatf("%s, overflow after the reset in mode %0d",
                                                                    label, round == 0), key);
    mesh_defaults();
    withhold_rate = 0;
    random_traffic(600);
    drain();
  end
endtask

// SNOOP COST OF AN INVALIDATION
// A fresh entry overflows with one holder per group from group 0 up. A churned one then
// loses every holder but agent 0 and gains readers of group 0, so its holders sit in one
// group while its group bits still cover the first overflow. The last agent invalidates.
task automatic test_coarse_snoop_cost();
  /*verilator no_inline_task*/
  longint line;
  int sharers[$];
  int holders[$];
  int expected[$];
  int seen[$];
  bit [63:0] groups;
  int key, requester, kinds, readers;
  longint from, first_snoop, last_snoop;
  real snoops[2][2];
  real span[2][2];
  real latency[2][2];
  real needed[2][2];  // agents of the groups that hold the line when it is invalidated
  string entry_name[2] = '{"fresh  ", "churned"};
  coarse_start();
  for (int mode = 0; mode < 2; mode++) begin
    write_overflow_mode(mode);
    for (int churned = 0; churned < 2; churned++) begin
      snoops[mode][churned] = 0.0;
      span[mode][churned] = 0.0;
      latency[mode][churned] = 0.0;
      needed[mode][churned] = 0.0;
      for (int rep = 0; rep < 4; rep++) begin
        line = fresh_line();
        sharers.delete();
        for (int g = 0; g <= NUM_PTRS; g++) sharers.push_back(g << group_shift);
        share_in_order(line, sharers, $sformatf("mode %0d %s", mode, entry_name[churned]));
        groups = groups_of(sharers);
        holders = sharers;
        if (churned) begin
          for (int i = 1; i < sharers.size(); i++) evict_expect(sharers[i], line, "churn");
          holders = {sharers[0]};
          readers = (1 << group_shift) - 1 < NUM_PTRS ? (1 << group_shift) - 1 : NUM_PTRS;
          for (int a = 1; a <= readers; a++) begin
            read_expect(a, line, LST_S, 0, 0, "churn");
            holders.push_back(a);
          end
        end
        requester = NUM_CA - 1;
        expected_set(mode, groups, requester, expected);
        snoop_trace.delete();
        from = now;
        run(requester, REQ_READ_UNIQUE, line, key);
        wait_quiet();
        snoops_since(line, from, seen, kinds);
        check_snoop_set($sformatf("mode %0d %s entry", mode, entry_name[churned]), seen, expected);
        check_kinds("cost", seen, kinds, 1 << SNP_INV);
        expect_data(key, LST_E, 0, "cost");
        expect_invalid(line, holders, "cost");
        first_snoop = 0;
        last_snoop = 0;
        foreach (snoop_trace[i])
          if (snoop_trace[i].line == line && snoop_trace[i].stamp >= from) begin
            if (first_snoop == 0) first_snoop = snoop_trace[i].stamp;
            last_snoop = snoop_trace[i].stamp;
          end
        // nothing else competes for the snoop channel here, so clear groups must cost no cycle
        if (seen.size() > 0 && last_snoop - first_snoop + 1 != seen.size())
          fail($sformatf("mode %0d %s entry: %0d snoops took %0d cycles, one per cycle expected", mode,
                         entry_name[churned], seen.size(), last_snoop - first_snoop + 1));
        snoops[mode][churned] += real'(seen.size()) / 4.0;
        group_members(groups_of(holders), requester, expected);
        needed[mode][churned] += real'(expected.size()) / 4.0;
        span[mode][churned] += real'(last_snoop - first_snoop + 1) / 4.0;
        latency[mode][churned] += real'(reqs[key].done_cycle - reqs[key].first_send) / 4.0;
      end
    end
  end
  $display("coarse snoop cost at NUM_CA %0d, NUM_PTRS %0d, %0d groups of %0d agents", NUM_CA, NUM_PTRS, group_count,
           1 << group_shift);
  $display("  entry    mode  snoops  holders' groups  snoop cycles  request to data");
  for (int churned = 0; churned < 2; churned++)
    for (int mode = 0; mode < 2; mode++)
      $display("  %s  %4d  %6.1f  %15.1f  %12.1f  %15.1f", entry_name[churned], mode, snoops[mode][churned],
               needed[mode][churned], span[mode][churned], latency[mode][churned]);
  if (NUM_PTRS + 1 >= groups_used)
    $display("  At this size the first overflow sets every group, so a churned entry costs what a fresh one does.");
  $display("");
  for (int churned = 0; churned < 2; churned++)
    for (int mode = 0; mode < 2; mode++) begin
      perf_figure($sformatf("coarse_%s_mode%0d_snoops", churned ? "churned" : "fresh", mode), snoops[mode][churned],
                  "snoops per invalidation");
      perf_figure($sformatf("coarse_%s_mode%0d_cycles", churned ? "churned" : "fresh", mode), latency[mode][churned],
                  "cycles from the ReadUnique to its data");
    end
endtask
