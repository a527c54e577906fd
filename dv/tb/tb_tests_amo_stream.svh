// Far-atomic fill streams, fills beside a queued line, and a short netlist run.

// PORT STAMPS
longint amo_result_stamp[int];  // atomic CompData on the home's port, by request key
longint fill_read_done[longint];  // last R beat of the newest read of each line
longint read_line_of_id[int];

// Sampled on the falling edge, so a stamp is the cycle in which the flit is on the port.
always @(negedge clk) begin
  if (rst) begin
    amo_result_stamp.delete();
    read_line_of_id.delete();
  end else begin
    stream_port_sample();
  end
end

function automatic void stream_port_sample();
  msg_t m;
  int key;
  if (m_dat_valid === 1'b1) begin
    m = unpack_dato(m_dat_flit);
    key = req_key(m.tgt, m.txn);
    if (reqs.exists(key) && is_atomic(reqs[key].op) && reqs[key].phase != RQ_DONE) amo_result_stamp[key] = now;
  end
  if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1)
    read_line_of_id[int'(m_axi_arid)] = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
  if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1 &&
      read_line_of_id.exists(int'(m_axi_rid)))
    fill_read_done[read_line_of_id[int'(m_axi_rid)]] = now;
endfunction

// HELPERS
function automatic void perf_figure(string name, real value, string unit);
  $display("PERF_INFO %s %0.3f %s, no target in the specification", name, value, unit);
endfunction

function automatic int stream_op();
  return $urandom_range(7, 0) == 0 ? -1 : $urandom_range(AMO_MAXU, 0);
endfunction

// one well-formed atomic of a random kind; CAS compares half the time against the model's value
function automatic int stream_atomic(int agent, longint line, int qos = -1, int op = -2);
  int cas;
  int size;
  longint addr;
  if (op == -2) op = stream_op();
  cas = op < 0;
  size = cas ? $urandom_range(2, 0) : $urandom_range(1, 0);
  addr = amo_addr(line, size);
  return issue_atomic(agent, cas, addr, cas ? 0 : op, size, qos, random_operand(),
                      $urandom_range(1, 0) ? amo_now(addr, size) : random_operand());
endfunction

// The result of an atomic that filled its line must follow the last beat of the fill read.
function automatic void check_after_fill(int key, string label);
  longint line;
  line = reqs[key].line;
  if (!amo_result_stamp.exists(key)) begin
    fail($sformatf("%s: no atomic result of agent %0d txn %0d was seen on the port", label, reqs[key].agent,
                   reqs[key].txn));
    return;
  end
  if (!fill_read_done.exists(line))
    fail($sformatf("%s: atomic on line %h completed without a memory read of the line", label, line));
  else if (amo_result_stamp[key] <= fill_read_done[line])
    fail($sformatf("%s: result of line %h in cycle %0d, its fill read ended in cycle %0d", label, line,
                   amo_result_stamp[key] - reset_end, fill_read_done[line] - reset_end));
endfunction

// MISS STREAM
// Each agent keeps one atomic in flight, every one to a line the slice has not seen, so every
// atomic fills from memory and, once the home buffer is full, replaces a line.
task automatic test_amo_miss_stream();
  int agents;
  int keys[$];
  longint lines_sent;
  longint reads_before;
  longint start;
  longint window_end;
  int warmup;
  int window;
  int measured;
  longint results_in_window;
  longint latency;
  longint latency_sum;
  longint latency_worst;
  mesh_quiet_knobs();
  mesh_depth = 31;
  data_delay_max = 0;
  memory.ready_rate = 1000;
  warmup = 1000;
  window = 5000;
  agents = NUM_AGENTS_TB < 64 ? NUM_AGENTS_TB : 64;
  for (int a = 0; a < agents; a++) keys.push_back(-1);
  reads_before = memory.ar_count;
  lines_sent = 0;
  measured = 0;
  results_in_window = 0;
  latency_sum = 0;
  latency_worst = 0;

  start = now + warmup;
  window_end = start + window;
  while (now < window_end && !test_over) begin
    foreach (keys[i]) begin
      if (keys[i] >= 0 && reqs[keys[i]].phase != RQ_DONE) continue;
      if (keys[i] >= 0) begin
        check_after_fill(keys[i], "miss stream");
        if (reqs[keys[i]].first_send >= start && amo_result_stamp.exists(keys[i])) begin
          latency = amo_result_stamp[keys[i]] - reqs[keys[i]].first_send;
          latency_sum += latency;
          if (latency > latency_worst) latency_worst = latency;
          measured++;
        end
        if (amo_result_stamp.exists(keys[i]) && amo_result_stamp[keys[i]] >= start) results_in_window++;
      end
      keys[i] = stream_atomic(i, fresh_line(), 1);
      lines_sent++;
    end
    @(negedge clk);
  end

  // atomics sent in the window that complete after it
  foreach (keys[i]) begin
    wait_done(keys[i]);
    check_after_fill(keys[i], "miss stream");
    if (!amo_result_stamp.exists(keys[i])) continue;
    if (amo_result_stamp[keys[i]] >= start && amo_result_stamp[keys[i]] < window_end) results_in_window++;
    if (reqs[keys[i]].first_send >= start) begin
      latency = amo_result_stamp[keys[i]] - reqs[keys[i]].first_send;
      latency_sum += latency;
      if (latency > latency_worst) latency_worst = latency;
      measured++;
    end
  end
  wait_quiet();
  if (memory.ar_count - reads_before != lines_sent)
    fail($sformatf("%0d memory reads for %0d atomics to new lines, one each expected", memory.ar_count - reads_before,
                   lines_sent));
  $display("  %0d agents, %0d atomics to new lines, %0d measured, %0d memory reads and %0d writes in all", agents,
           lines_sent, measured, memory.ar_count, memory.aw_count);
  if (measured == 0) fail("no atomic was sent and completed in the measured window");
  else begin
    perf_figure("amo_miss_fills", real'(results_in_window) / real'(window), "per cycle");
    perf_figure("amo_miss_latency_mean", real'(latency_sum) / real'(measured), "cycles");
    perf_figure("amo_miss_latency_worst", real'(latency_worst), "cycles");
  end
endtask

// FILLS BESIDE A QUEUED LINE
// A line gets a long queue of atomics whose operands come late, then a recall, then atomics
// to new lines. The new lines' fills have nothing to wait for on the queued line, so their
// results must be on the port before the queued line's last result. Rounds 0 to 3 queue on
// a resident line with the operands one after another, rounds 4 to 7 on a line still dirty
// at its owner, and rounds 8 to 11 on a resident line with every operand 300 cycles late.
// In rounds 12 to 15 misses in the line's set make a directory victim take the recall's place.
task automatic test_amo_copy_behind_queue();
  int recall_ops[4] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE, REQ_READ_SHARED};
  longint line;
  longint others[$];
  int queue_keys[$];
  int other_keys[$];
  int members[$];
  int queue_length;
  int other_count;
  int owner;
  int requester;
  int recall_op;
  int recall_key;
  int key;
  int agent;
  int mode;
  int misses;
  int miss_keys[$];
  longint recall_sent;
  longint last_queued;
  longint first_queued;
  longint last_other;
  longint last_read;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  data_delay_max = 0;
  queue_length = NUM_AGENTS_TB - 2 < 12 ? NUM_AGENTS_TB - 2 : 12;
  other_count = NUM_TRK - 4 - queue_length < 4 ? NUM_TRK - 4 - queue_length : 4;

  misses = NUM_WAYS + 2;
  for (int round = 0; round < 16; round++) begin
    mode = round / 4;
    recall_op = recall_ops[round%4];
    line = fresh_line();
    owner = other_agent(-1);
    make_owner(owner, line, 1);
    do_store(owner, line);
    if (mode == 3 && NUM_TRK - 3 - misses - other_count < 2) begin
      $display("  round %0d skipped: too few trackers for the misses beside the queue", round);
      continue;
    end
    if (mode != 1) begin
      amo_run(amo_free_agent(line), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
      if (reqs[key].snoops != 1 || snoop_type_count[line] != (1 << SNP_INV_DATA))
        fail($sformatf("round %0d: the fill from the dirty owner sent %0d snoops, types %b", round, reqs[key].snoops,
                       snoop_type_count[line]));
      wait_quiet();
      wait_cycles(20);
    end

    // the queue
    requester = recall_op == REQ_READ_ONCE ? io_agent() : other_agent(owner);
    members.delete();
    members.push_back(requester);
    members.push_back(owner);
    queue_keys.delete();
    for (int k = 0; k < (mode == 3 && NUM_TRK - 3 - misses - other_count < queue_length ?
                         NUM_TRK - 3 - misses - other_count : queue_length); k++) begin
      do agent = $urandom_range(NUM_AGENTS_TB - 1, 0); while (agent inside {members});
      members.push_back(agent);
      queue_keys.push_back(stream_atomic(agent, line, 1));
      reqs[queue_keys[k]].data_delay = mode == 2 ? 300 : 40 + 25 * k;
    end
    wait_cycles(queue_length + 4);
    miss_keys.delete();
    recall_key = -1;
    counted_line = line;
    counted_writes = 0;
    if (mode == 3) for (int i = 0; i < misses; i++)
      miss_keys.push_back(issue(other_agent(owner), REQ_READ_UNIQUE, line_in_set(line_set(line)), 1));
    else recall_key = issue(requester, recall_op, line, 1);

    // new lines behind the recall
    wait_cycles(5 + 10 * (round % 2));
    others.delete();
    other_keys.delete();
    for (int k = 0; k < other_count; k++) begin
      others.push_back(fresh_line());
      other_keys.push_back(stream_atomic(other_agent(-1), others[k], 1));
    end

    foreach (queue_keys[k]) wait_done(queue_keys[k]);
    foreach (other_keys[k]) wait_done(other_keys[k]);
    foreach (miss_keys[k]) wait_done(miss_keys[k]);
    if (recall_key >= 0) wait_done(recall_key);
    wait_quiet();

    // order at the port
    recall_sent = recall_key >= 0 ? reqs[recall_key].first_send : reqs[miss_keys[0]].first_send;
    first_queued = -1;
    last_queued = -1;
    foreach (queue_keys[k]) begin
      if (!amo_result_stamp.exists(queue_keys[k])) begin
        fail($sformatf("round %0d: no result of queued atomic %0d on the port", round, k));
        continue;
      end
      if (first_queued < 0 || amo_result_stamp[queue_keys[k]] < first_queued)
        first_queued = amo_result_stamp[queue_keys[k]];
      if (amo_result_stamp[queue_keys[k]] > last_queued) last_queued = amo_result_stamp[queue_keys[k]];
    end
    last_other = -1;
    last_read = -1;
    foreach (other_keys[k]) begin
      check_after_fill(other_keys[k], $sformatf("round %0d", round));
      if (amo_result_stamp.exists(other_keys[k]) && amo_result_stamp[other_keys[k]] > last_other)
        last_other = amo_result_stamp[other_keys[k]];
      if (fill_read_done.exists(others[k]) && fill_read_done[others[k]] > last_read)
        last_read = fill_read_done[others[k]];
    end
    $display("  round %0d, %s sent in cycle %0d: queued results %0d to %0d, new lines read by %0d, %s",
             round, mode == 3 ? "first miss" : $sformatf("%s recall", op_name(recall_op)), recall_sent - reset_end,
             first_queued - reset_end, last_queued - reset_end, last_read - reset_end,
             $sformatf("their results by %0d", last_other - reset_end));
    if (last_other < 0 || last_queued < 0 || last_other >= last_queued)
      fail($sformatf("round %0d: the last atomic on a new line has its result in cycle %0d, %s %0d (%s %0d)", round,
                     last_other - reset_end, "not before the queued line's last result in cycle",
                     last_queued - reset_end, "fill reads ended by cycle", last_read - reset_end));

    // the recall ends behind the queue with data from the home
    if (recall_key < 0) begin
      if (counted_writes == 0)
        fail($sformatf("round %0d: the misses never wrote line %h to memory, so no victim took it", round, line));
      counted_line = -1;
      foreach (others[k]) run(amo_free_agent(others[k], 0), REQ_READ_SHARED, others[k], key);
      wait_quiet();
      continue;
    end
    if (!reqs[recall_key].got_data || reqs[recall_key].rforwarded || reqs[recall_key].rstatus != STS_OK ||
        reqs[recall_key].rstate != (recall_op == REQ_READ_SHARED ? LST_E : recall_op == REQ_READ_UNIQUE ? LST_M :
                                    LST_I))
      fail($sformatf("round %0d: %s recall got data %0d forwarded %0d state %0d status %0d", round,
                     op_name(recall_op), reqs[recall_key].got_data, reqs[recall_key].rforwarded,
                     reqs[recall_key].rstate, reqs[recall_key].rstatus));
    if (reqs[recall_key].done_cycle <= last_queued)
      fail($sformatf("round %0d: the recall completed in cycle %0d, before the queued result in cycle %0d", round,
                     reqs[recall_key].done_cycle - reset_end, last_queued - reset_end));

    // the new lines leave the home buffer for the next round
    foreach (others[k]) run(amo_free_agent(others[k], 0), REQ_READ_SHARED, others[k], key);
    wait_quiet();
  end
endtask

// ATOMICS AND REGISTERS FOR A NETLIST RUN
// Port checks only, so it runs on the netlist as well.
task automatic test_amo_apb_gates();
  longint line_hit;
  longint line_owned;
  longint line_shared;
  longint line_error;
  longint addr;
  int sharers[$];
  int owner;
  int key;
  bit [31:0] rdata;
  bit [31:0] scrub_before;
  bit [127:0] value;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  build_reg_table();
  apb_write(MKH_IRQ_ENABLE, '0);

  // identification, parameters and clear logs
  apb_expect(MKH_ID, MKH_ID_RESET, "ID");
  apb_expect(MKH_PARAM0, param0_value(), "PARAM0");
  apb_expect(MKH_PARAM1, param1_value(), "PARAM1");
  apb_expect(MKH_STATUS, status_value(), "STATUS");
  apb_expect(MKH_SCRUB_STATUS, '0, "SCRUB_STATUS after reset");
  expect_ecc(0, 0, "after reset");
  check_axi_log("after reset");
  check_req_log("after reset");

  // fill from memory, hit, CAS that succeeds and one that fails
  line_hit = fresh_line();
  amo_flow(other_agent(-1), line_hit, "ADD fill from memory", 0, AMO_ADD, AMO_SIZE_64);
  amo_flow(io_agent(), line_hit, "SWAP on the resident line", 0, AMO_SWAP, AMO_SIZE_32);
  addr = amo_addr(line_hit, AMO_SIZE_128);
  value = amo_now(addr, AMO_SIZE_128);
  amo_run(amo_free_agent(line_hit), 1, addr, 0, AMO_SIZE_128, random_operand(), value, key);
  if (reqs[key].rdata[127:0] != value) fail($sformatf("CAS 128 returned %h, compare value %h", reqs[key].rdata[127:0],
                                                      value));
  value = amo_now(addr, AMO_SIZE_128);
  value[$urandom_range(127, 0)] ^= 1'b1;
  amo_run(amo_free_agent(line_hit), 1, addr, 0, AMO_SIZE_128, random_operand(), value, key);

  // fill from a dirty owner and from memory behind sharers
  line_owned = fresh_line();
  owner = other_agent(-1);
  make_owner(owner, line_owned, 1);
  do_store(owner, line_owned);
  amo_flow(other_agent(owner), line_owned, "MAXU on a dirty owner's line", 0, AMO_MAXU, AMO_SIZE_64);
  line_shared = fresh_line();
  make_sharers(line_shared, NUM_PTRS > 1 ? 2 : 1, sharers);
  amo_flow(io_agent(), line_shared, "MIN on a shared line", 0, AMO_MIN, AMO_SIZE_32);

  // a failed fill and a refused atomic, seen in the logs and counts
  line_error = fresh_line();
  ref_set_error(line_error, REF_ERR_RD_SLVERR);
  amo_run(amo_free_agent(line_error), 0, amo_addr(line_error, AMO_SIZE_64), AMO_XOR, AMO_SIZE_64, random_operand(), '0,
          key);
  if (reqs[key].rstatus != STS_DATA_ERR) fail($sformatf("atomic on a failing fill got status %0d", reqs[key].rstatus));
  ref_set_home_owned(line_error, 0);
  ref_set_error(line_error, 0);
  refuse_and_check(other_agent(-1), REQ_ATOMIC_ALU, (fresh_line() << OFFSET_W) | 4, MKH_REQ_ERR_CODE_ATOMIC,
                   "misaligned 64-bit atomic");
  wait_memory_quiet();
  check_axi_log("after the failed fill");
  if (axi_read_fails != 1) fail($sformatf("%0d failed reads seen at the port, 1 expected", axi_read_fails));
  expect_irq_status(MKH_IRQ_AXI_RD_ERR_MASK | MKH_IRQ_REQ_ERR_MASK, "after the errors");
  clear_irq_status();
  clear_axi_logs();
  clear_req_logs();
  check_axi_log("after the clears");
  check_req_log("after the clears");

  // scrub on an idle directory, then a recall of the resident line
  apb_read(MKH_SCRUB_STATUS, scrub_before);
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
  wait_cycles(200);
  apb_write(MKH_SCRUB_CTRL, '0);
  apb_read(MKH_SCRUB_STATUS, rdata);
  if (rdata == scrub_before) fail($sformatf("SCRUB_STATUS stayed %h over 200 idle cycles with INTERVAL 0", rdata));
  expect_ecc(0, 0, "after the scrub");
  apb_expect(MKH_ECC_FIRST_LOG, '0, "ECC_FIRST_LOG after the scrub");
  flow(other_agent(-1), REQ_READ_SHARED, line_hit, "ReadShared recall");
  set_qos(5, 3);
  apb_expect(MKH_QOS, 32'h0003_0005, "QOS written");
  set_qos(4, 2);
  $display("  SCRUB_STATUS %h to %h, %0d cycles after reset", scrub_before, rdata, now - reset_end);
endtask
