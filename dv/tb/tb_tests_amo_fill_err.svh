// FILL ERROR WATCH
// Port events of one line while a round runs, each stamped with the cycle in which the
// flit or handshake is on the port.
bit fill_watch;
longint fill_line;
longint fill_snoop_cycle[$];
int fill_snoop_target[$];
int fill_snoop_op[$];
int fill_snoop_htxn[$];
longint fill_answer_cycle[$];  // SnpResp, or SnpRespData beat 1, of any line
int fill_answer_src[$];
int fill_answer_htxn[$];
longint fill_ar_cycle[$];  // reads of the line
int fill_ar_id[$];
longint fill_read_line[int];  // line of the last read of each ID
longint fill_error_beat;  // first R beat of the line with an error, or -1
int fill_writes;  // memory writes of the line
longint fill_reply[int];  // first CompData beat on the port, by request key

always @(negedge clk)
  if (!rst && fill_watch) fill_port_sample();

function automatic void fill_port_sample();
  msg_t m;
  longint line;
  if (m_snp_valid === 1'b1) begin
    m = unpack_snp(m_snp_flit);
    if (m.line == fill_line) begin
      fill_snoop_cycle.push_back(now);
      fill_snoop_target.push_back(m.tgt);
      fill_snoop_op.push_back(m.op);
      fill_snoop_htxn.push_back(m.htxn);
    end
  end
  if (s_rsp_valid === 1'b1 && s_rsp_flit[RSPI_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP) begin
    fill_answer_cycle.push_back(now);
    fill_answer_src.push_back(int'(s_rsp_flit[RSPI_SRC_LSB+:AGENT_W]));
    fill_answer_htxn.push_back(int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W]));
  end
  if (s_dat_valid === 1'b1 && s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP && s_dat_flit[DATI_BEAT_LSB] === 1'b1)
  begin
    fill_answer_cycle.push_back(now);
    fill_answer_src.push_back(int'(s_dat_flit[DATI_SRC_LSB+:AGENT_W]));
    fill_answer_htxn.push_back(int'(s_dat_flit[DATI_HTXN_LSB+:TRK_W]));
  end
  if (m_dat_valid === 1'b1) begin
    m = unpack_dato(m_dat_flit);
    if (!fill_reply.exists(req_key(m.tgt, m.txn))) fill_reply[req_key(m.tgt, m.txn)] = now;
  end
  if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
    line = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
    fill_read_line[int'(m_axi_arid)] = line;
    if (line == fill_line) begin
      fill_ar_cycle.push_back(now);
      fill_ar_id.push_back(int'(m_axi_arid));
    end
  end
  if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rresp[1] === 1'b1 && fill_error_beat < 0 &&
      fill_read_line.exists(int'(m_axi_rid)) && fill_read_line[int'(m_axi_rid)] == fill_line)
    fill_error_beat = now;
  if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1 && longint'(m_axi_awaddr[ADDR_W-1:OFFSET_W]) == fill_line)
    fill_writes++;
endfunction

function automatic void fill_watch_start(longint line);
  fill_line = line;
  fill_snoop_cycle.delete();
  fill_snoop_target.delete();
  fill_snoop_op.delete();
  fill_snoop_htxn.delete();
  fill_answer_cycle.delete();
  fill_answer_src.delete();
  fill_answer_htxn.delete();
  fill_ar_cycle.delete();
  fill_ar_id.delete();
  fill_read_line.delete();
  fill_reply.delete();
  fill_error_beat = -1;
  fill_writes = 0;
  fill_watch = 1'b1;
endfunction

// ATOMIC FILL ERROR WITH SNOOPS OUT
// The mesh holds one snoop credit and returns it some cycles after each snoop, so the
// invalidations of an atomic's lookup go out one at a time while its fill read fails.
// A ReadShared of a caching agent that holds nothing follows the atomic and waits in
// the line's chain. Phases, each on lines of its own:
//   0  counted S, atomic from an I/O agent
//   1  counted S, atomic from a caching agent that holds nothing
//   2  pointer S with snoops reaching the sharers 40 cycles late, AtomicCas
// At one pointer no pointer S entry can be built, so phase 2 uses a single reader,
// which owns the line in E.
localparam int FILL_ROUNDS = 4;
localparam int FILL_SLOW_SNOOP = 40;
localparam int FILL_SETTLE = 200;  // cycles without a snoop of the line that end a round

int fill_reached[3];  // rounds whose fill read failed while snoops of the lookup were unanswered

task automatic test_amo_fill_error_snoops();
  mesh_quiet_knobs();
  snoop_depth = 1;
  do_reset();
  fill_reached = '{0, 0, 0};
  for (int phase = 0; phase < 3; phase++)
    for (int round = 0; round < FILL_ROUNDS; round++) fill_error_round(phase, round);
  for (int phase = 0; phase < 3; phase++) begin
    if (phase == 2 && NUM_PTRS == 1) continue;
    if (fill_reached[phase] == 0)
      fail($sformatf("phase %0d: no fill read failed while snoops of its lookup were unanswered", phase));
  end
  $display("rounds with the fill read failed ahead of the last snoop answer: %0d, %0d and %0d in phases 0 to 2",
           fill_reached[0], fill_reached[1], fill_reached[2]);
endtask

// The highest caching agent that takes no other part in the round is always among the
// sharers, because a broadcast snoops it last.
task automatic fill_error_round(int phase, int round);
  longint line;
  longint addr;
  bit [511:0] old_value;
  int sharers[$];
  int requester, reader;
  int count, top, agent, key;
  int ka, kr;
  int cas, size, op;
  int kind;
  int want_kind;
  int group_count, groups;
  string label;

  line = fresh_line();
  reader = other_agent(-1);
  if (phase == 0 || (phase == 2 && round % 2 == 1)) requester = io_agent();
  else requester = other_agent(reader);
  if (phase < 2) count = NUM_PTRS + 2;
  else count = NUM_PTRS > 1 ? 2 + round % (NUM_PTRS - 1) : 1;

  // holders
  top = NUM_CA - 1;
  while (top == reader || top == requester) top--;
  sharers.push_back(top);
  while (sharers.size() < count) begin
    agent = other_agent(reader, requester);
    if (!(agent inside {sharers})) sharers.push_back(agent);
  end
  sharers.shuffle();
  foreach (sharers[i]) run(sharers[i], REQ_READ_SHARED, line, key);
  wait_quiet();
  want_kind = phase < 2 ? ENTRY_COUNTED : NUM_PTRS > 1 ? ENTRY_POINTER : ENTRY_OWNER;
  kind = ref_dir_kind(line, group_count, groups);
  if (kind != want_kind) begin
    fail($sformatf("phase %0d round %0d: %0d readers left entry kind %0d in the model, expected %0d", phase, round,
                   count, kind, want_kind));
    return;
  end

  // Slow snoop channel and a failing fill read. The model's error flag lets the atomic's
  // error reply pass the agent's checks and is cleared before the ReadShared's reply.
  // The memory fails only the first read of the line, so the ReadShared reads it.
  credit_delay[IN_SNP] = round % 2 ? 12 : 6;
  delay_min[IN_SNP] = phase == 2 ? FILL_SLOW_SNOOP : 0;
  delay_max[IN_SNP] = delay_min[IN_SNP];
  memory.read_latency = round < 2 ? 2 : 40;
  ref_set_error(line, round % 2 ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
  memory.resp_script[line].push_back(round % 2 ? 3 : 2);
  memory.resp_script[line].push_back(0);
  old_value = memory.read_line(line);

  cas = phase == 2;
  size = cas ? $urandom_range(AMO_SIZE_128, AMO_SIZE_32) : $urandom_range(AMO_SIZE_64, AMO_SIZE_32);
  op = cas ? 0 : $urandom_range(AMO_MAXU, AMO_SWAP);
  addr = amo_addr(line, size);
  label = $sformatf("phase %0d round %0d, %s from agent %0d on %s of %0d", phase, round, cas ? "AtomicCas" :
                    "AtomicAlu", requester, want_kind == ENTRY_COUNTED ? "counted S" : want_kind == ENTRY_POINTER ?
                    "pointer S" : "an owner", count);
  fill_watch_start(line);
  ka = issue_atomic(requester, cas, addr, op, size, -1, random_operand(), amo_now(addr, size));
  wait_cycles(round + 1);
  kr = issue(reader, REQ_READ_SHARED, line);
  wait_done(ka);
  ref_set_error(line, 0);
  wait_done(kr);
  wait_quiet();
  fill_settle();
  fill_watch = 1'b0;

  fill_round_check(label, phase, ka, kr, sharers, want_kind, old_value);
  credit_delay[IN_SNP] = 0;
  delay_min[IN_SNP] = 0;
  delay_max[IN_SNP] = 0;
  memory.read_latency = 40;
  memory.resp_script.delete(line);
endtask

// Snoops that leave after both replies are faults of their own, and are waited for so
// that the round reports them.
task automatic fill_settle();
  longint last;
  last = now;
  while (now - last < FILL_SETTLE && !test_over) begin
    if (fill_snoop_cycle.size() > 0 && fill_snoop_cycle[$] > last) last = fill_snoop_cycle[$];
    @(negedge clk);
  end
  wait_quiet();
endtask

function automatic void fill_round_check(string label, int phase, int ka, int kr, int sharers[$], int want_kind,
                                         bit [511:0] old_value);
  req_t atomic, reader;
  int htxn;
  int per_agent[int];
  bit expected;
  longint base;
  longint first_snoop, last_snoop, last_answer, lookup, granted;
  int snoops, answers, reads;
  int snoop_op;
  string lookup_name;
  cline_t c;

  atomic = reqs[ka];
  reader = reqs[kr];
  base = atomic.first_send;
  htxn = atomic.rhtxn;
  if (!atomic.got_dbid) fail($sformatf("%s: the atomic had no DBIDResp", label));
  if (reader.first_send <= atomic.first_send)
    fail($sformatf("%s: the ReadShared left in cycle %0d, not behind the atomic", label, reader.first_send - base));
  if (!fill_reply.exists(ka) || !fill_reply.exists(kr)) begin
    fail($sformatf("%s: a reply was not seen on the port", label));
    return;
  end
  if (reader.first_send >= fill_reply[ka])
    fail($sformatf("%s: the ReadShared left in cycle %0d, after the atomic's reply in cycle %0d, so it did not wait in the line's chain",
                   label, reader.first_send - base, fill_reply[ka] - base));

  // atomic's reply
  if (!atomic.got_data || atomic.rstatus != STS_DATA_ERR)
    fail($sformatf("%s: the atomic ended with status %0d, expected STS_DATA_ERR", label, atomic.rstatus));
  if (atomic.rdata != '0) fail($sformatf("%s: the atomic's error reply carries the result %h", label,
                                         atomic.rdata[127:0]));

  // snoop set of the atomic's lookup, every agent once
  snoop_op = want_kind == ENTRY_OWNER ? SNP_INV_DATA : SNP_INV;
  snoops = 0;
  first_snoop = -1;
  last_snoop = -1;
  foreach (fill_snoop_cycle[i]) begin
    if (fill_snoop_htxn[i] != htxn) begin
      fail($sformatf("%s: %s to agent %0d in cycle %0d from tracker %0d, which does not serve the atomic", label,
                     snoop_name(fill_snoop_op[i]), fill_snoop_target[i], fill_snoop_cycle[i] - base,
                     fill_snoop_htxn[i]));
      continue;
    end
    if (fill_snoop_op[i] != snoop_op)
      fail($sformatf("%s: %s to agent %0d, expected %s", label, snoop_name(fill_snoop_op[i]), fill_snoop_target[i],
                     snoop_name(snoop_op)));
    snoops++;
    if (!per_agent.exists(fill_snoop_target[i])) per_agent[fill_snoop_target[i]] = 0;
    per_agent[fill_snoop_target[i]]++;
    if (first_snoop < 0) first_snoop = fill_snoop_cycle[i];
    last_snoop = fill_snoop_cycle[i];
  end
  for (int a = 0; a < NUM_CA; a++) begin
    expected = want_kind == ENTRY_COUNTED || a inside {sharers};
    if ((per_agent.exists(a) ? per_agent[a] : 0) != int'(expected))
      fail($sformatf("%s: agent %0d got %0d snoops from the atomic's lookup, expected %0d", label, a,
                     per_agent.exists(a) ? per_agent[a] : 0, expected));
  end

  // every snoop answered before the ReadShared looks the line up
  answers = 0;
  last_answer = -1;
  foreach (fill_answer_cycle[i])
    if (fill_answer_htxn[i] == htxn && fill_answer_cycle[i] >= first_snoop && per_agent.exists(fill_answer_src[i]))
    begin
      answers++;
      if (fill_answer_cycle[i] > last_answer) last_answer = fill_answer_cycle[i];
    end
  if (answers != snoops)
    fail($sformatf("%s: %0d snoop answers on the port for %0d snoops", label, answers, snoops));
  granted = fill_reply[kr];
  lookup = granted;
  lookup_name = "CompData";
  foreach (fill_ar_cycle[i])
    if (fill_ar_id[i] != htxn && fill_ar_cycle[i] < lookup) begin
      lookup = fill_ar_cycle[i];
      lookup_name = "AR";
    end
  if (lookup <= last_answer)
    fail($sformatf("%s: the ReadShared looked the line up by cycle %0d (its %s), before the last SnpResp of the atomic's lookup in cycle %0d",
                   label, lookup - base, lookup_name, last_answer - base));
  foreach (fill_snoop_cycle[i])
    if (fill_snoop_target[i] inside {sharers} && fill_snoop_cycle[i] >= granted)
      fail($sformatf("%s: the ReadShared was granted in cycle %0d, and holder %0d got its %s only in cycle %0d",
                     label, granted - base, fill_snoop_target[i], snoop_name(fill_snoop_op[i]),
                     fill_snoop_cycle[i] - base));

  // the ReadShared finds no entry
  if (!reader.got_data || reader.rforwarded || reader.rstate != LST_E || reader.rstatus != STS_OK)
    fail($sformatf("%s: the ReadShared got state %0d, status %0d, forwarded %0d, expected E from the home", label,
                   reader.rstate, reader.rstatus, reader.rforwarded));
  for (int a = 0; a < NUM_CA; a++) begin
    c = get_line(a, fill_line);
    if (c.state != (a == reader.agent ? LST_E : LST_I))
      fail($sformatf("%s: agent %0d ends in state %0d", label, a, c.state));
  end

  // memory keeps the old line
  reads = 0;
  foreach (fill_ar_id[i]) if (fill_ar_id[i] == htxn) reads++;
  if (reads != 1 || fill_ar_id.size() != 2)
    fail($sformatf("%s: the atomic read the line %0d times and the ReadShared %0d times, expected once each", label,
                   reads, fill_ar_id.size() - reads));
  if (fill_error_beat < 0) fail($sformatf("%s: no R beat of the line carried an error", label));
  if (fill_writes != 0) fail($sformatf("%s: %0d memory writes of the line", label, fill_writes));
  if (memory.read_line(fill_line) != old_value) fail($sformatf("%s: memory of the line changed", label));
  if (ref_check_memory(fill_line, memory.read_line(fill_line)) != 0)
    fail($sformatf("%s: memory of the line differs from the model", label));

  if (fill_error_beat >= 0 && fill_error_beat < last_answer) fill_reached[phase]++;
  $display("  %s: %0d snoops in cycles %0d to %0d, fill read error %0d, error reply %0d, last SnpResp %0d, ReadShared %s %0d, CompData E %0d",
           label, snoops, first_snoop - base, last_snoop - base, fill_error_beat < 0 ? -1 :
           fill_error_beat - base, fill_reply[ka] - base, last_answer - base, lookup_name, lookup - base, granted - base);
endfunction

task automatic run_test_amo_fill_err(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_amo_fill_error_snoops": test_amo_fill_error_snoops();
    default: found = 1'b0;
  endcase
endtask
