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

// TEST SELECTION
task automatic run_test_bounds(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_amo_replace_order": test_amo_replace_order();
    default: found = 1'b0;
  endcase
endtask
