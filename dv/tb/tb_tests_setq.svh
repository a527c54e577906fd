// Set queue cases from the set queue model.

// HELD COMPACKS
// A held agent's responses stay in its mesh queue until released. Only holders
// that send nothing else may be held, because a held snoop answer would stall too.
localparam longint SETQ_HELD_DUE = 64'h3fff_ffff_ffff_ffff;

function automatic void hold_responses(int agent);
  out_last_due[agent*3+OUT_RSP] = SETQ_HELD_DUE;
endfunction

function automatic void release_responses(int agent);
  int index;
  index = agent * 3 + OUT_RSP;
  for (int i = 0; i < out_queue[index].size(); i++) if (out_queue[index][i].due > now) out_queue[index][i].due = now;
  out_last_due[index] = now;
endfunction

// ReadUniques to new lines of a set, each from its own agent, whose CompAcks are held
task automatic hold_ways(int set, int count, int avoid[$], output longint held[$], output int holders[$]);
  int used[$];
  int key;
  held.delete();
  holders.delete();
  used = avoid;
  for (int i = 0; i < count; i++) begin
    holders.push_back(agent_outside(used));
    used.push_back(holders[i]);
    held.push_back(line_in_set(set));
    hold_responses(holders[i]);
    key = issue(holders[i], REQ_READ_UNIQUE, held[i]);
    wait_done(key);
  end
endtask

// CompAcks at the port while a held set is released
bit setq_acks_on;
int setq_acks;
longint setq_first_ack;
longint setq_last_ack;

always @(posedge clk)
  if (!rst && setq_acks_on && s_rsp_valid && s_rsp_flit[RSPI_OP_LSB+:RSPI_OP_W] == RSPI_COMP_ACK) begin
    if (setq_acks == 0) setq_first_ack = now;
    setq_last_ack = now;
    setq_acks++;
  end

// RELEASES WHILE THE HEAD'S REPLAY IS IN FLIGHT
// The window between the replay's D1 and D4 cannot be seen at the ports, so the
// release is swept over the cycles after the ReadShared's request flit. The
// CompAcks share one response channel and leave one per cycle.
function automatic int setq_delay_last();
  return 30 + NUM_WAYS;
endfunction

task automatic test_set_head_release_window();
  longint held[$];
  int holders[$];
  int avoid[$];
  int set, reader, later, key, grant, snoop, count, reply;
  longint line, released, limit, spent, longest, shortest, read_after;
  mesh_quiet_knobs();
  limit = bound_queue_head() + bound_x();
  longest = 0;
  shortest = -1;
  for (int delay = 0; delay <= setq_delay_last() && !test_over; delay++) begin
    set = line_set(fresh_line());
    reader = other_agent(-1);
    later = other_agent(reader);
    avoid.delete();
    avoid.push_back(reader);
    avoid.push_back(later);
    hold_ways(set, NUM_WAYS, avoid, held, holders);
    wait_cycles(20);

    // miss on the held set, then the releases
    line = line_in_set(set);
    ref_predict(line, reader, REQ_READ_SHARED, grant, snoop, count, reply);
    watch_line = line;
    watch_ar = 0;
    setq_acks = 0;
    setq_acks_on = 1'b1;
    key = issue(reader, REQ_READ_SHARED, line);
    while (reqs[key].first_send == 0 && !test_over) @(negedge clk);
    repeat (delay) @(negedge clk);
    foreach (holders[i]) release_responses(holders[i]);
    released = now;

    wait_done(key, limit + 1000);
    if (reqs[key].phase != RQ_DONE) begin
      fail($sformatf("release %0d cycles after the request flit: the ReadShared miss on the held set never completed",
                     delay));
      report_open(10);
      end_test();
    end
    setq_acks_on = 1'b0;
    spent = reqs[key].done_cycle - released;

    // the miss must have waited for the held ways
    if (setq_acks != NUM_WAYS)
      fail($sformatf("release delay %0d: %0d CompAcks seen before the ReadShared completed, %0d held", delay,
                     setq_acks, NUM_WAYS));
    if (watch_ar == 0) fail($sformatf("release delay %0d: the ReadShared miss read no memory", delay));
    else if (watch_ar <= setq_first_ack)
      fail($sformatf("release delay %0d: the ReadShared miss read memory in cycle %0d, before the first CompAck in %0d",
                     delay, watch_ar - reset_end, setq_first_ack - reset_end));
    read_after = watch_ar - setq_first_ack;
    $display("  release delay %0d: CompAcks %0d to %0d cycles after the request flit, read %0d cycles after the first",
             delay, setq_first_ack - reqs[key].first_send, setq_last_ack - reqs[key].first_send, read_after);
    if (spent > limit)
      fail($sformatf("release %0d cycles after the request flit: ReadShared done %0d cycles after the release, bound %0d",
                     delay, spent, limit));
    if (reqs[key].snoops != count) fail($sformatf("release delay %0d: %0d snoops, expected %0d", delay,
                                                  reqs[key].snoops, count));
    if (!reqs[key].got_data || reqs[key].rforwarded)
      fail($sformatf("release delay %0d: expected CompData from the home", delay));
    if (grant >= 0 && reqs[key].rstate != grant)
      fail($sformatf("release delay %0d: granted %0d, expected %0d", delay, reqs[key].rstate, grant));
    longest = max_long(longest, spent);
    if (shortest < 0 || spent < shortest) shortest = spent;

    // a later miss in the set
    flow(later, REQ_READ_SHARED, line_in_set(set), $sformatf("later miss, release delay %0d", delay));
    wait_quiet();
  end
  $display("held set released 0 to %0d cycles after the request flit: ReadShared done %0d to %0d cycles after the release, bound %0d",
           setq_delay_last(), shortest, longest, limit);
endtask

// READONCE IN A SET QUEUE WHOSE ENTRY A VICTIM TAKES
// Holder 0 keeps L3 and the others the rest of the set. Misses on L1 and L0 queue,
// and a ReadOnce of L3 waits behind holder 0. Holder 0 is let go first, so L1 can
// only replace L3, and the ReadOnce of L3 meets the victim. A ReadOnce of L1 then
// queues behind L0. Once L1 has completed its way is held no longer, so L0 may
// replace L1 while holders 1 to 3 are still held, and both ReadOnces then miss.
localparam int SETQ_ONCE_ROUNDS = 16;
localparam int SETQ_ONCE_HOLD = 300;  // cycles between the two releases, far above a victim's life

// The first read of each line counts, because a ReadOnce that misses later reads it again.
longint setq_ar[longint];
bit setq_ar_on;
wire [ADDR_W-OFFSET_W-1:0] setq_ar_line = m_axi_araddr[ADDR_W-1:OFFSET_W];

always @(posedge clk)
  if (!rst && setq_ar_on && m_axi_arvalid && m_axi_arready && !setq_ar.exists(longint'(setq_ar_line)))
    setq_ar[longint'(setq_ar_line)] = now;

task automatic test_set_queue_readonce_victim();
  longint held[$];
  int holders[$];
  int avoid[$];
  int set, agent_one, agent_zero, once_three, once_one;
  longint line_one, line_zero, let_go;
  int snoop_base[$];
  int key_one, key_zero, key_three, key_once_one;
  mesh_quiet_knobs();
  for (int round = 0; round < SETQ_ONCE_ROUNDS && !test_over; round++) begin
    set = line_set(fresh_line());
    agent_one = other_agent(-1);
    agent_zero = other_agent(agent_one);
    avoid.delete();
    avoid.push_back(agent_one);
    avoid.push_back(agent_zero);
    hold_ways(set, NUM_WAYS, avoid, held, holders);
    snoop_base.delete();
    foreach (held[i]) snoop_base.push_back(snoops_of(held[i]));
    line_one = line_in_set(set);
    line_zero = line_in_set(set);
    setq_ar.delete();
    setq_ar_on = 1'b1;

    // two misses in the queue, then the ReadOnce of L3 behind its holder
    key_one = issue(agent_one, REQ_READ_SHARED, line_one);
    wait_cycles(20);
    key_zero = issue(agent_zero, REQ_READ_SHARED, line_zero);
    wait_cycles(20);
    once_three = io_agent();
    key_three = issue(once_three, REQ_READ_ONCE, held[0]);
    while (reqs[key_three].first_send == 0 && !test_over) @(negedge clk);
    wait_cycles(round);

    // L3 freed, L1 replaces it, then a ReadOnce of L1
    release_responses(holders[0]);
    let_go = now;
    $display("  round %0d: L1 sent %0d, L0 sent %0d, ReadOnce of L3 sent %0d, L3 holder let go %0d", round,
             reqs[key_one].first_send - reset_end, reqs[key_zero].first_send - reset_end,
             reqs[key_three].first_send - reset_end, now - reset_end);
    wait_done(key_one);
    once_one = io_agent();
    key_once_one = issue(once_one, REQ_READ_ONCE, line_one);
    wait_cycles(SETQ_ONCE_HOLD);

    // held lines are never snooped, so no victim takes their ways
    for (int i = 1; i < holders.size(); i++)
      if (snoops_of(held[i]) != snoop_base[i]) begin
        $display("  round %0d: holder %0d line %h, %0d snoops, CompAck still held %0d", round, i, held[i],
                 snoops_of(held[i]) - snoop_base[i], out_queue[holders[i]*3+OUT_RSP].size());
        fail($sformatf("round %0d: holder %0d was snooped while its CompAck was held", round, i));
      end
    for (int i = 1; i < holders.size(); i++) release_responses(holders[i]);

    wait_done(key_zero);
    wait_done(key_three);
    wait_done(key_once_one);
    wait_quiet();
    setq_ar_on = 1'b0;
    if (!setq_ar.exists(line_one) || !setq_ar.exists(line_zero))
      fail($sformatf("round %0d: a miss of the queue read no memory", round));
    else begin
      if (setq_ar[line_one] <= let_go)
        fail($sformatf("round %0d: the miss on L1 read memory in cycle %0d, before L3's CompAck was let go in %0d",
                       round, setq_ar[line_one] - reset_end, let_go - reset_end));
      if (setq_ar[line_zero] <= setq_ar[line_one])
        fail($sformatf("round %0d: the miss on L0 read memory in cycle %0d, before the miss on L1 ahead of it in %0d",
                       round, setq_ar[line_zero] - reset_end, setq_ar[line_one] - reset_end));
      // L1 holds the only way that freed until it completes
      if (setq_ar[line_zero] <= reqs[key_one].done_cycle)
        fail($sformatf("round %0d: the miss on L0 read memory in cycle %0d, before L1 completed in %0d", round,
                       setq_ar[line_zero] - reset_end, reqs[key_one].done_cycle - reset_end));
    end
    if (!reqs[key_three].got_data || reqs[key_once_one].rstate != LST_I || reqs[key_three].rstate != LST_I)
      fail($sformatf("round %0d: ReadOnce replies %0d state %0d and %0d", round, reqs[key_three].got_data,
                     reqs[key_three].rstate, reqs[key_once_one].rstate));
    $display("  round %0d: L1 read %0d, L0 read %0d, ReadOnce of L3 done %0d, ReadOnce of L1 done %0d, L3 %s", round,
             setq_ar[line_one] - reset_end, setq_ar.exists(line_zero) ? setq_ar[line_zero] - reset_end : -1,
             reqs[key_three].done_cycle - reset_end, reqs[key_once_one].done_cycle - reset_end,
             setq_ar.exists(held[0]) ? "read from memory" : "not read");

    // a later miss in the set, and L3 read back
    flow(agent_zero, REQ_READ_SHARED, line_in_set(set), $sformatf("later miss, round %0d", round));
    flow(other_agent(agent_zero, holders[0]), REQ_READ_SHARED, held[0], $sformatf("ReadShared of L3, round %0d",
                                                                                   round));
  end
endtask
