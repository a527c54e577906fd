// Far-atomic tests of the replacement choice and of the issue stage's error replies.

// ENGINE WATCH
// Replacement ops that name the watched line, replacements taken, and for the error
// pairs the cycles in which error atomics became ready and in which results left.
longint pass_line;
int pass_hold_key = -1;  // counts run while this request is open
int pass_names;
int pass_refused;
int pass_taken;
bit pair_watch;
longint pair_ready[$];  // cycle an error atomic became ready
bit pair_result[longint];  // cycles with an atomic result
bit [NUM_TRK-1:0] pair_err_last;

`ifndef GATE_LEVEL
always @(posedge clk)
  if (!rst && pass_hold_key >= 0 && reqs.exists(pass_hold_key) && reqs[pass_hold_key].phase != RQ_DONE) begin
    if (dut.u_amo.m_eop_valid && dut.u_amo.m_eop_ready && dut.u_amo.m_eop_line == pass_line) pass_names++;
    if (dut.u_amo.res_valid && dut.u_amo.res_kind == DOP_REPLACE && dut.res_bounce && dut.u_amo.m_eop_line ==
        pass_line)
      pass_refused++;
    if (dut.u_amo.res_valid && dut.u_amo.res_kind == DOP_REPLACE && !dut.res_bounce) pass_taken++;
  end

always @(posedge clk)
  if (!rst) begin
    if (pair_watch) begin
      for (int t = 0; t < NUM_TRK; t++) if (dut.u_amo.iss_err[t] && !pair_err_last[t]) pair_ready.push_back(now);
      if (dut.u_amo.xres_valid) pair_result[now] = 1'b1;
    end
    pair_err_last <= dut.u_amo.iss_err;
  end
`endif

// HELD LEAST RECENTLY USED LINE
// The home buffer is full and its least recently used line has no atomic queued.
// The line's entry is then held while atomics on new lines wait for home buffer
// lines, in one of three ways:
//   0  a WritePartial whose data is held back for long
//   1  a ReadShared that recalls the line
//   2  misses in the line's set, one of which victimizes it
// A refused replacement must not come back to the held line while other lines can
// go, so every waiting atomic completes before a long hold ends, the held line is
// named at most once more than the replacements taken while its hold lasts, and
// each atomic stays within the request completion bound.
localparam int PASS_HOLD = 3000;  // WritePartial data delay of mode 0

int pass_hits[3];  // rounds of each mode in which the held line was refused

task automatic test_amo_replace_pass();
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  pass_hits = '{0, 0, 0};
  for (int round = 0; round < 2; round++) replace_pass_round(0, round, 0);
  for (int gap = 28; gap <= 50; gap += 2)
    for (int mode = 1; mode < 3; mode++) replace_pass_round(mode, gap, gap);
  $display("  rounds with the held line refused: %0d, %0d and %0d in modes 0 to 2", pass_hits[0], pass_hits[1],
           pass_hits[2]);
  for (int mode = 0; mode < 3; mode++)
    if (pass_hits[mode] == 0) fail($sformatf("the held line was never refused in mode %0d, so the case was missed",
                                             mode));
endtask

task automatic replace_pass_round(int mode, int round, int start_gap);
  longint line;
  longint lines[$];
  longint fresh[$];
  int keys[$];
  int misses[$];
  int key_hold;
  int waiting;
  int key;
  longint latency;
  longint limit;
  string label;
  label = $sformatf("mode %0d round %0d", mode, round);
  waiting = (NUM_TRK >= 32) ? 6 : 3;

  // the line is filled first, so it is the least recently used one
  line = fresh_line();
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  for (int i = 0; i < HOME_BUFFER_LINES - 1; i++) lines.push_back(fresh_line());
  amo_fill_lines(lines);
  wait_quiet();
  wait_cycles(20);

`ifdef GATE_LEVEL
  fail("the replacement ops are not visible in a netlist run");
`else
  pass_line = line;
  pass_names = 0;
  pass_refused = 0;
  pass_taken = 0;

  // Mode 0 holds the entry first. Modes 1 and 2 start their hold at a swept time after
  // the fills, around the first replacement.
  if (mode == 0) begin
    key_hold = issue(io_agent(), REQ_WRITE_PARTIAL, line, -1, random_mask(), random_line());
    reqs[key_hold].data_delay = PASS_HOLD;
    pass_hold_key = key_hold;
    wait_cycles(30);
  end
  for (int i = 0; i < waiting; i++) begin
    fresh.push_back(fresh_line());
    keys.push_back(issue_atomic(amo_free_agent(fresh[i]), 0, amo_addr(fresh[i], AMO_SIZE_32), AMO_ADD, AMO_SIZE_32,
                                -1, random_operand()));
  end
  wait_cycles(start_gap);
  if (mode == 1) key_hold = issue(amo_free_agent(line, 0), REQ_READ_SHARED, line);
  if (mode == 2) begin
    for (int i = 0; i < NUM_WAYS + 1; i++)
      misses.push_back(issue(other_agent(-1), REQ_READ_UNIQUE, line_in_set(line_set(line))));
    key_hold = misses[$];
  end
  pass_hold_key = key_hold;

  foreach (keys[i]) wait_done(keys[i], PASS_HOLD * 4);
  wait_done(key_hold, PASS_HOLD * 4);
  foreach (misses[i]) wait_done(misses[i]);

  $display("  %s: held line named %0d times, refused %0d times, %0d replacements taken while held", label, pass_names,
           pass_refused, pass_taken);
  foreach (keys[i]) begin
    key = keys[i];
    latency = reqs[key].done_cycle - reqs[key].first_send;
    limit = bound_request(reqs[key].retries);
    $display("    atomic %0d done after %0d cycles, bound %0d", i, latency, limit);
    if (!reqs[key].got_data || reqs[key].rstatus != STS_OK)
      fail($sformatf("%s: atomic %0d ended with status %0d", label, i, reqs[key].rstatus));
    if (latency > limit) fail($sformatf("%s: atomic %0d took %0d cycles, bound %0d", label, i, latency, limit));
    if (mode == 0 && reqs[key].done_cycle > reqs[key_hold].done_cycle)
      fail($sformatf("%s: atomic %0d completed in cycle %0d, after the held WritePartial in cycle %0d", label, i,
                     reqs[key].done_cycle - reset_end, reqs[key_hold].done_cycle - reset_end));
  end
  if (pass_names > pass_taken + 1)
    fail($sformatf("%s: the held line was named for replacement %0d times while its entry was held, with %0d taken",
                   label, pass_names, pass_taken));
  if (pass_refused > 0) pass_hits[mode]++;
  pass_line = -1;
  pass_hold_key = -1;
  wait_quiet();
`endif
endtask

// ERROR REPLIES IN A STREAM OF RESULTS
// A resident line has a head atomic whose operand is held back and a queue of
// atomics behind it, so the queue issues one per cycle once the head's operand is
// in, and results leave every cycle. Two atomics whose fills fail, on two other
// lines, get their operands in at nearly the same time. The operand delays are
// swept so that some rounds have both error atomics ready within three cycles while
// results leave every cycle. Every error atomic must get its error reply.
localparam int PAIR_DELAY = 300;  // operand delay of the head atomic

task automatic test_amo_error_pair();
  longint line;
  int queue_length;
  int hits;
  int rounds;
  int key;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  queue_length = NUM_AGENTS_TB - 1;
  if (queue_length > NUM_TRK - 8) queue_length = NUM_TRK - 8;
  if (queue_length > 12) queue_length = 12;
  line = fresh_line();
  amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
  hits = 0;
  rounds = 0;
  for (int offset = -4; offset < queue_length; offset++)
    for (int gap = 0; gap < 4; gap++) begin
      error_pair_round(line, queue_length, offset, gap, hits);
      rounds++;
      if (test_over) return;
    end
  $display("  %0d of %0d rounds had two error atomics ready within three cycles amid results", hits, rounds);
  if (hits < 3) fail($sformatf("only %0d rounds reached two error atomics ready amid results, at least 3 needed",
                               hits));
endtask

task automatic error_pair_round(longint line, int queue_length, int offset, int gap, inout int hits);
  longint errors_lines[2];
  int keys_error[2];
  int keys_queue[$];
  int agents[$];
  int key_head;
  int agent;
  longint first;
  longint last;
  bit flowing;
  string label;
  label = $sformatf("offset %0d gap %0d", offset, gap);
  for (int e = 0; e < 2; e++) begin
    errors_lines[e] = fresh_line();
    ref_set_error(errors_lines[e], e ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
  end
  pair_ready.delete();
  pair_result.delete();

`ifdef GATE_LEVEL
  fail("the issue requests are not visible in a netlist run");
`else
  pair_watch = 1'b1;
  agent = amo_free_agent(line);
  agents.push_back(agent);
  key_head = issue_atomic(agent, 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1, random_operand());
  reqs[key_head].data_delay = PAIR_DELAY;
  for (int i = 0; i < queue_length; i++) begin
    agent = idle_agent_outside(line, agents, 1'b1);
    if (agent < 0) break;
    agents.push_back(agent);
    keys_queue.push_back(issue_atomic(agent, 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, -1,
                                      random_operand()));
    reqs[keys_queue[i]].data_delay = 0;
  end
  for (int e = 0; e < 2; e++) begin
    keys_error[e] = issue_atomic(amo_free_agent(errors_lines[e]), 0, amo_addr(errors_lines[e], AMO_SIZE_64), AMO_XOR,
                                 AMO_SIZE_64, -1, random_operand());
    reqs[keys_error[e]].data_delay = PAIR_DELAY + offset + (e ? gap : 0);
  end

  wait_done(key_head, 5000);
  foreach (keys_queue[i]) wait_done(keys_queue[i], 5000);
  for (int e = 0; e < 2; e++) begin
    wait_done(keys_error[e], 5000);
    if (reqs[keys_error[e]].phase == RQ_DONE && reqs[keys_error[e]].rstatus != STS_DATA_ERR)
      fail($sformatf("%s: error atomic %0d ended with status %0d", label, e, reqs[keys_error[e]].rstatus));
    ref_set_home_owned(errors_lines[e], 0);
    ref_set_error(errors_lines[e], 0);
  end
  pair_watch = 1'b0;

  // both error atomics ready within three cycles, and a result in each cycle around
  if (pair_ready.size() == 2) begin
    first = pair_ready[0] < pair_ready[1] ? pair_ready[0] : pair_ready[1];
    last = pair_ready[0] < pair_ready[1] ? pair_ready[1] : pair_ready[0];
    flowing = 1'b1;
    for (longint c = first - 2; c <= last + 3; c++) if (!pair_result.exists(c)) flowing = 1'b0;
    if (last - first <= 3 && flowing) hits++;
  end
  wait_quiet();
`endif
endtask

// TEST SELECTION
task automatic run_test_amo3(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_amo_replace_pass": test_amo_replace_pass();
    "top_amo_error_pair": test_amo_error_pair();
    default: found = 1'b0;
  endcase
endtask
