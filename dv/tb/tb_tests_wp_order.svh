// STEPS OF A CASE
typedef struct {
  int agent;
  int op;
  longint line;
  bit [63:0] mask;
  bit [511:0] data;
  int target;  // of a WriteStash
  int slot;  // rank of its tracker among the slotted steps, -1 for any spare tracker
  int tracker;
  int key;
  bit [511:0] expected;  // line value a read must return
  longint dbid_stamp;
  longint comp_stamp;
} order_step_t;

localparam int ORDER_FILLERS_MIN = 5;
localparam int ORDER_FILLERS_MAX = 8;
localparam int ORDER_CREDITS_HELD = 1000000000;  // credit hold that the test ends itself
localparam longint ORDER_READ_HELD = 64'h7fff_ffff_ffff_ffff;

int order_drain_agent;
int order_cases;
int order_late;  // DBIDResps that left after the DBIDResp of a later request
int order_late_line;  // those behind a later write of their own line
int order_skipped;

// Slots of four writes in arrival order, 0 and 1 the two lowest write trackers and 2 and 3
// the two highest. No rotation of the index order in either direction gives the arrival
// order back.
function automatic int write_slot(int k);
  case (k)
    0: return 2;
    1: return 1;
    2: return 3;
    default: return 0;
  endcase
endfunction

function automatic bit is_write(int op);
  return op == REQ_WRITE_PARTIAL || op == REQ_WRITE_STASH;
endfunction

// Each pair of masks shares some bytes, and each mask has bytes the other lacks.
function automatic void crossing_masks(int count, output bit [63:0] masks[$]);
  bit ok;
  do begin
    masks.delete();
    for (int i = 0; i < count; i++) masks.push_back({$urandom(), $urandom()});
    ok = 1'b1;
    foreach (masks[i])
      foreach (masks[j])
        if (i < j && ((masks[i] & masks[j]) == '0 || (masks[i] & ~masks[j]) == '0 || (masks[j] & ~masks[i]) == '0))
          ok = 1'b0;
  end while (!ok);
endfunction

// every byte differs from the same byte of each earlier value
function automatic bit [511:0] distinct_bytes(bit [511:0] earlier[$]);
  bit [511:0] v;
  bit clash;
  for (int b = 0; b < 64; b++)
    do begin
      v[8*b+:8] = 8'($urandom());
      clash = 1'b0;
      foreach (earlier[i]) if (earlier[i][8*b+:8] == v[8*b+:8]) clash = 1'b1;
    end while (clash);
  return v;
endfunction

function automatic order_step_t order_write(int agent, int op, longint line, bit [63:0] mask, bit [511:0] data,
                                            int slot, int target = -1);
  order_step_t s;
  s = '{default: 0};
  s.agent = agent;
  s.op = op;
  s.line = line;
  s.mask = mask;
  s.data = data;
  s.slot = slot;
  s.target = op == REQ_WRITE_STASH ? target : -1;
  return s;
endfunction

function automatic order_step_t order_read(int agent, longint line);
  order_step_t s;
  s = '{default: 0};
  s.agent = agent;
  s.op = agent < NUM_CA ? REQ_READ_SHARED : REQ_READ_ONCE;
  s.line = line;
  s.mask = '1;
  s.slot = -1;
  s.target = -1;
  return s;
endfunction

function automatic int distinct_io(int used[$]);
  int a;
  do a = io_agent(); while (a inside {used});
  return a;
endfunction

function automatic int distinct_caching(int used[$]);
  int excluded[$];
  excluded = used;
  excluded.push_back(order_drain_agent);
  return agent_outside(excluded);
endfunction

// The blocker's two R beats go out ahead of every other read.
task automatic order_free_tracker(int blocker);
  longint script[$];
  script.push_back(reqs[blocker].line);
  script.push_back(reqs[blocker].line);
  memory.r_script = script;
  wait_done(blocker, 5000);
  wait_cycles(20);
endtask

task automatic order_wait_sent(int key);
  longint start;
  start = now;
  while (reqs[key].phase == RQ_QUEUED && now - start < 1000 && !test_over) @(negedge clk);
  if (reqs[key].phase == RQ_QUEUED) fail($sformatf("request of agent %0d line %h never left", reqs[key].agent,
                                                   reqs[key].line));
endtask

// CASE RUNNER
// A DBIDResp leaves its tracker at allocation through the trackers' round-robin response
// stage. The response credits are held, so the DBIDResps of the case queue up, and each
// request takes the one tracker that a released blocker leaves free. The response path
// was seen to hold four flits in arrival order behind the stage, so filler writes of lines
// of their own go first and take that room. Their trackers lie between the low and the
// high write slots, which keeps the stage's pointer between them when the writes meet.
//
// The plan gives the steps in arrival order. With line_order set some write must get its
// DBIDResp behind a later write of its own line, otherwise behind any later write.
task automatic order_case(string label, order_step_t plan[$], bit line_order);
  order_step_t steps[$];
  int blockers[$];
  int blocker_at[int];  // blocker key by tracker, for blockers whose read is at the memory
  int trackers[$];
  int chosen[$];
  int spare[$];
  int evicts[$];
  int fillers;
  int reads_expected;
  int spend;
  int key;
  int late;
  int late_line;
  int retries;
  bit behind;
  bit behind_line;
  longint drain_lines[$];
  longint script[$];
  longint dbid_order[$];
  bit [511:0] value[longint];
  string order_text;

  order_cases++;
  trace_on = 1;
  rsp_trace.delete();
  reads_expected = NUM_TRK - 2 < MAX_RD ? NUM_TRK - 2 : MAX_RD;
  fillers = reads_expected - plan.size();
  if (fillers > ORDER_FILLERS_MAX) fillers = ORDER_FILLERS_MAX;
  if (fillers < ORDER_FILLERS_MIN) begin
    fail($sformatf("%s: room for %0d fillers, %0d needed", label, fillers, ORDER_FILLERS_MIN));
    return;
  end

  // fillers first, then the plan with the write slots around them
  for (int f = 0; f < fillers; f++)
    steps.push_back(order_write(io_agent(), REQ_WRITE_PARTIAL, fresh_line(), partial_mask(), random_line(), 2 + f));
  foreach (plan[i]) begin
    steps.push_back(plan[i]);
    if (plan[i].slot >= 2) steps[steps.size()-1].slot = plan[i].slot + fillers;
  end

  // expected values in arrival order
  foreach (steps[i]) if (!value.exists(steps[i].line)) value[steps[i].line] = memory.read_line(steps[i].line);
  foreach (steps[i]) begin
    if (is_write(steps[i].op)) value[steps[i].line] = merge_bytes(value[steps[i].line], steps[i].mask, steps[i].data);
    else steps[i].expected = value[steps[i].line];
  end

  // lines whose Evicts spend the response credits that the home holds now
  spend = home_credits[IN_RSP];
  for (int i = 0; i < spend; i++) begin
    drain_lines.push_back(fresh_line());
    run(order_drain_agent, REQ_READ_UNIQUE, drain_lines[i], key);
  end

  // blockers on every request tracker
  memory.hold_reads = 1;
  for (int i = 0; i < NUM_TRK - 2; i++) blockers.push_back(issue(NUM_CA + i % NUM_IO, REQ_READ_ONCE, fresh_line(), 1));
  for (int wait_count = 0; wait_count < 5000 && memory.reads.size() < reads_expected; wait_count++) wait_cycles(1);
  wait_cycles(40);
  foreach (blockers[i])
    if (reqs[blockers[i]].phase != RQ_SENT)
      fail($sformatf("%s: blocker %0d of agent %0d is in phase %0d", label, i, reqs[blockers[i]].agent,
                     reqs[blockers[i]].phase));
  if (memory.reads.size() != reads_expected)
    fail($sformatf("%s: %0d blocker reads at the memory, expected %0d", label, memory.reads.size(), reads_expected));
  foreach (memory.reads[r])
    foreach (blockers[i])
      if (reqs[blockers[i]].line == memory.reads[r].line) blocker_at[memory.reads[r].id] = blockers[i];
  foreach (blocker_at[t]) trackers.push_back(t);

  // Response credits held. The Evicts' Comps take the credits the home still has.
  withhold_left[IN_RSP] = ORDER_CREDITS_HELD;
  wait_cycles(4);
  if (home_credits[IN_RSP] != spend)
    fail($sformatf("%s: home holds %0d response credits, %0d expected", label, home_credits[IN_RSP], spend));
  for (int i = 0; i < spend; i++) evicts.push_back(issue(order_drain_agent, REQ_EVICT, drain_lines[i], 1));
  foreach (evicts[i]) wait_done(evicts[i], 5000);
  wait_cycles(10);
  if (home_credits[IN_RSP] != 0)
    fail($sformatf("%s: home still holds %0d response credits", label, home_credits[IN_RSP]));

  // trackers of the steps, the slots spread over the known ones
  if (trackers.size() < steps.size()) begin
    fail($sformatf("%s: %0d trackers known, %0d needed", label, trackers.size(), steps.size()));
    return;
  end
  for (int j = 0; j < fillers + 4; j++) chosen.push_back(trackers[j*(trackers.size()-1)/(fillers+3)]);
  foreach (trackers[i]) if (!(trackers[i] inside {chosen})) spare.push_back(trackers[i]);
  foreach (steps[i]) steps[i].tracker = steps[i].slot >= 0 ? chosen[steps[i].slot] : spare.pop_front();

  // one tracker freed for each request
  foreach (steps[i]) begin
    order_free_tracker(blocker_at[steps[i].tracker]);
    if (steps[i].op == REQ_WRITE_STASH)
      steps[i].key = issue_stash(steps[i].agent, steps[i].line, steps[i].target, steps[i].mask, steps[i].data, 1);
    else steps[i].key = issue(steps[i].agent, steps[i].op, steps[i].line, 1, steps[i].mask, steps[i].data);
    order_wait_sent(steps[i].key);
    wait_cycles(12);
  end

  // release of the held reads and credits
  foreach (memory.reads[r])
    if (memory.reads[r].ready_cycle == ORDER_READ_HELD) begin
      script.push_back(memory.reads[r].line);
      script.push_back(memory.reads[r].line);
    end
  memory.hold_reads = 0;
  memory.r_script = script;
  withhold_left[IN_RSP] = 0;
  foreach (steps[i]) wait_done(steps[i].key, 20000);
  foreach (blockers[i]) wait_done(blockers[i], 20000);
  drain();
  trace_on = 0;

  // stamps on the response port
  retries = 0;
  foreach (rsp_trace[m]) begin
    if (rsp_trace[m].op == RSPO_RETRY) retries++;
    foreach (steps[i])
      if (req_key(rsp_trace[m].tgt, rsp_trace[m].txn) == steps[i].key &&
          rsp_trace[m].stamp >= reqs[steps[i].key].send_cycle) begin
        if (rsp_trace[m].op == RSPO_DBID) steps[i].dbid_stamp = rsp_trace[m].stamp;
        if (rsp_trace[m].op == RSPO_COMP) steps[i].comp_stamp = rsp_trace[m].stamp;
      end
  end
  if (retries > 0) fail($sformatf("%s: %0d RetryAcks, so a request missed its tracker", label, retries));

  // placement
  foreach (steps[i])
    if (reqs[steps[i].key].rhtxn != steps[i].tracker)
      fail($sformatf("%s: %s of agent %0d line %h on tracker %0d, placed for tracker %0d", label,
                     request_name(steps[i].op), steps[i].agent, steps[i].line, reqs[steps[i].key].rhtxn,
                     steps[i].tracker));

  // DBIDResp order against arrival order, the fillers left out
  late = 0;
  late_line = 0;
  foreach (steps[j]) begin
    if (j < fillers || !is_write(steps[j].op)) continue;
    if (steps[j].dbid_stamp == 0) fail($sformatf("%s: no DBIDResp seen for write %0d", label, j));
    behind = 1'b0;
    behind_line = 1'b0;
    for (int i = j + 1; i < steps.size(); i++)
      if (is_write(steps[i].op) && steps[i].dbid_stamp < steps[j].dbid_stamp) begin
        behind = 1'b1;
        if (steps[i].line == steps[j].line) behind_line = 1'b1;
      end
    late += behind;
    late_line += behind_line;
    dbid_order.push_back(steps[j].dbid_stamp * 256 + j);
  end
  dbid_order.sort();
  order_text = "";
  foreach (dbid_order[i])
    order_text = {order_text, $sformatf(" %0d(t%0d)", dbid_order[i] % 256, steps[dbid_order[i] % 256].tracker)};
  $display("  case %s: %0d fillers, DBIDResps of steps%s, %0d late, %0d behind a later write of their line", label,
           fillers, order_text, late, late_line);
  order_late += late;
  order_late_line += late_line;
  if (line_order && late_line == 0)
    fail($sformatf("%s: every line's DBIDResps left in request order, so the case lost its point", label));
  if (!line_order && late == 0)
    fail($sformatf("%s: the DBIDResps left in request order, so the case lost its point", label));

  // serialization in arrival order
  foreach (steps[j]) begin
    if (!is_write(steps[j].op)) continue;
    if (steps[j].comp_stamp == 0) fail($sformatf("%s: no Comp seen for write %0d", label, j));
    for (int i = 0; i < j; i++)
      if (is_write(steps[i].op) && steps[i].line == steps[j].line && steps[i].comp_stamp > steps[j].comp_stamp)
        fail($sformatf("%s: Comp of write %0d in cycle %0d, of the earlier write %0d in cycle %0d", label, j,
                       steps[j].comp_stamp - reset_end, i, steps[i].comp_stamp - reset_end));
    if (steps[j].op == REQ_WRITE_STASH &&
        (!reqs[steps[j].key].stash_seen || reqs[steps[j].key].stash_outcome != STASH_DECLINED))
      fail($sformatf("%s: WriteStash %0d offered %0d with outcome %0d, a declined offer expected", label, j,
                     reqs[steps[j].key].stash_seen, reqs[steps[j].key].stash_outcome));
  end
  foreach (steps[i])
    if (!is_write(steps[i].op) &&
        (reqs[steps[i].key].rstatus != STS_OK || reqs[steps[i].key].rdata != steps[i].expected))
      fail($sformatf("%s: %s %0d of line %h returned %h status %0d, the writes before it give %h", label,
                     request_name(steps[i].op), i, steps[i].line, reqs[steps[i].key].rdata,
                     reqs[steps[i].key].rstatus, steps[i].expected));
  foreach (value[line])
    if (memory.read_line(line) != value[line])
      fail($sformatf("%s: memory of line %h is %h, the writes in arrival order give %h", label, line,
                     memory.read_line(line), value[line]));
endtask

// CASES
// one I/O agent writes four lines, each followed by a ReadShared
task automatic order_one_writer(int round);
  order_step_t plan[$];
  longint line;
  int writer;
  int target;
  int reader;
  int used[$];
  bit [511:0] earlier[$];
  writer = io_agent();
  for (int k = 0; k < 4; k++) begin
    line = fresh_line();
    used.delete();
    target = distinct_caching(used);
    used.push_back(target);
    reader = distinct_caching(used);
    earlier.delete();
    earlier.push_back(memory.read_line(line));
    plan.push_back(order_write(writer, (k + round) % 2 ? REQ_WRITE_STASH : REQ_WRITE_PARTIAL, line, partial_mask(),
                               distinct_bytes(earlier), write_slot(k), target));
    plan.push_back(order_read(reader, line));
  end
  order_case($sformatf("one writer, four lines, round %0d", round), plan, 1'b0);
endtask

// Four I/O agents write one line, each write followed by a read. With six I/O agents or
// more, every other read is a ReadOnce.
task automatic order_one_line(int round, int op);
  order_step_t plan[$];
  longint line;
  int io_used[$];
  int ca_used[$];
  int reader;
  bit [63:0] masks[$];
  bit [511:0] earlier[$];
  line = fresh_line();
  crossing_masks(4, masks);
  earlier.push_back(memory.read_line(line));
  for (int k = 0; k < 4; k++) begin
    io_used.push_back(distinct_io(io_used));
    ca_used.push_back(distinct_caching(ca_used));
  end
  for (int k = 0; k < 4; k++) begin
    earlier.push_back(distinct_bytes(earlier));
    plan.push_back(order_write(io_used[k], op, line, masks[k], earlier[k+1], write_slot(k), ca_used[k]));
    if (k % 2 == 1 && NUM_IO >= 6) begin
      reader = distinct_io(io_used);
      io_used.push_back(reader);
    end else begin
      reader = distinct_caching(ca_used);
      ca_used.push_back(reader);
    end
    plan.push_back(order_read(reader, line));
  end
  order_case($sformatf("four writers, one line, %s, round %0d", request_name(op), round), plan, 1'b1);
endtask

// Two lines with two writers each, one I/O agent writing both. The pairs sit on either
// side of the fillers, so one pair is reversed whichever way the stage rotates.
task automatic order_line_pairs(int round);
  order_step_t plan[$];
  longint x, y;
  int first_writer, x_writer, y_writer;
  int first_op, second_op;
  int io_used[$];
  int ca_used[$];
  bit [63:0] x_masks[$];
  bit [63:0] y_masks[$];
  bit [511:0] x_bytes[$];
  bit [511:0] y_bytes[$];
  x = fresh_line();
  y = fresh_line();
  crossing_masks(2, x_masks);
  crossing_masks(2, y_masks);
  x_bytes.push_back(memory.read_line(x));
  y_bytes.push_back(memory.read_line(y));
  for (int k = 0; k < 2; k++) begin
    x_bytes.push_back(distinct_bytes(x_bytes));
    y_bytes.push_back(distinct_bytes(y_bytes));
  end
  first_writer = io_agent();
  io_used.push_back(first_writer);
  x_writer = distinct_io(io_used);
  io_used.push_back(x_writer);
  y_writer = distinct_io(io_used);
  for (int k = 0; k < 8; k++) ca_used.push_back(distinct_caching(ca_used));
  first_op = round % 2 ? REQ_WRITE_STASH : REQ_WRITE_PARTIAL;
  second_op = round % 2 ? REQ_WRITE_PARTIAL : REQ_WRITE_STASH;

  plan.push_back(order_write(first_writer, first_op, x, x_masks[0], x_bytes[1], 3, ca_used[0]));
  plan.push_back(order_read(ca_used[4], x));
  plan.push_back(order_write(first_writer, second_op, y, y_masks[0], y_bytes[1], 0, ca_used[1]));
  plan.push_back(order_read(ca_used[5], y));
  plan.push_back(order_write(x_writer, second_op, x, x_masks[1], x_bytes[2], 2, ca_used[2]));
  plan.push_back(order_read(ca_used[6], x));
  plan.push_back(order_write(y_writer, first_op, y, y_masks[1], y_bytes[2], 1, ca_used[3]));
  plan.push_back(order_read(ca_used[7], y));
  order_case($sformatf("two writers on each of two lines, round %0d", round), plan, 1'b1);
endtask

task automatic test_partial_dbid_order();
  mesh_quiet_knobs();
  data_delay_min = 0;
  data_delay_max = 0;
  stash_force_decline = 1;
  order_drain_agent = $urandom_range(NUM_CA - 1, 0);
  for (int round = 0; round < 2; round++) begin
    order_one_writer(round);
    if (NUM_IO >= 4 && NUM_CA >= 9) begin
      order_one_line(round, REQ_WRITE_PARTIAL);
      order_one_line(round, REQ_WRITE_STASH);
    end else order_skipped += 2;
    if (NUM_IO >= 3 && NUM_CA >= 9) order_line_pairs(round);
    else order_skipped++;
  end
  stash_force_decline = 0;
  $display("partial order: %0d cases, %0d skipped for want of agents", order_cases, order_skipped);
  $display("partial order: %0d DBIDResps out of request order, %0d behind a later write of their line", order_late,
           order_late_line);
endtask

task automatic run_test_wp_order(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_partial_dbid_order": test_partial_dbid_order();
    default: found = 1'b0;
  endcase
endtask
