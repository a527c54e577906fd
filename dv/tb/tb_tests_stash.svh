// Directed tests of cache stashing.

// PORT PROBES
// What the ports showed of the last WriteStash of each line. Sampled on the falling edge,
// so a stamp is the cycle in which the flit or handshake is on the port.
typedef struct {
  int offers;  // SnpStash flits
  int offer_fields_bad;  // SnpStash with fwd_id or fwd_txn set
  int target;
  int htxn;
  longint offer;
  int answers;
  int answer;  // line state in the target's answer, -1 before it
  int answer_txn;
  longint answer_stamp;
  int beats;  // bit per CompData beat to the target
  int data_state;
  int data_status;
  int data_txn;
  int data_htxn;
  int data_be_bad;
  bit [511:0] data;
  longint first_data;
  longint ack;
  int reads;  // AR handshakes of the line
  int reads_open;  // those before the offer
  longint first_read;
  int writes;  // W bursts of the line
  int writes_open;  // those before the CompAck of an accepted stash
  bit [63:0] strobes;  // of the last write
  bit [511:0] written;
  longint write_stamp;
  int target_requests;  // request flits of the line from the target between its accept and its CompAck
} line_probe_t;

// snoop answers and write data on the input ports, for the order checks
typedef struct {
  int htxn;
  int src;
  int kind;  // 0 SnpResp, 1 SnpRespData, 2 WriteData
  longint stamp;
} port_answer_t;

line_probe_t probes[longint];
longint probe_open[int];  // line of the open offer, by htxn
longint probe_aw_lines[$];
bit [511:0] probe_w_data[$];
bit [63:0] probe_w_strobes[$];
bit [255:0] probe_w_low;
bit [31:0] probe_w_low_strobes;
int probe_w_beat;
longint probe_comp[int];  // Comp on the response port, by request key
port_answer_t probe_answers[$];

function automatic line_probe_t probe_of(longint line);
  line_probe_t p;
  if (probes.exists(line)) return probes[line];
  p = '{default: 0};
  p.answer = -1;
  p.target = -1;
  return p;
endfunction

function automatic void probe_reset();
  probes.delete();
  probe_open.delete();
  probe_aw_lines.delete();
  probe_w_data.delete();
  probe_w_strobes.delete();
  probe_w_beat = 0;
  probe_comp.delete();
  probe_answers.delete();
endfunction

always @(negedge clk) begin
  if (rst) probe_reset();
  else probe_sample();
end

function automatic void probe_sample();
  msg_t m;
  longint line;
  int op, src, htxn, state;
  line_probe_t p;

  // offers
  if (m_snp_valid === 1'b1) begin
    m = unpack_snp(m_snp_flit);
    if (m.op == SNP_STASH) begin
      p = probe_of(m.line);
      p.offers++;
      if (m.fwd_id != 0 || m.fwd_txn != 0) p.offer_fields_bad++;
      p.target = m.tgt;
      p.htxn = m.htxn;
      p.offer = now;
      probes[m.line] = p;
      probe_open[m.htxn] = m.line;
    end
  end

  // answers, CompAcks and the target's requests
  if (s_rsp_valid === 1'b1) begin
    op = int'(s_rsp_flit[RSPI_OP_LSB+:RSPI_OP_W]);
    src = int'(s_rsp_flit[RSPI_SRC_LSB+:AGENT_W]);
    htxn = int'(s_rsp_flit[RSPI_HTXN_LSB+:TRK_W]);
    state = int'(s_rsp_flit[RSPI_STATE_LSB+:LST_W]);
    if (op == RSPI_SNP_RESP) probe_note_answer(htxn, src, 0);
    if (probe_open.exists(htxn) && probes[probe_open[htxn]].target == src) begin
      line = probe_open[htxn];
      p = probes[line];
      if (op == RSPI_SNP_RESP) begin
        p.answers++;
        p.answer = state;
        p.answer_txn = int'(s_rsp_flit[RSPI_TXN_LSB+:TXN_W]);
        p.answer_stamp = now;
        if (state != LST_M) probe_open.delete(htxn);
      end else begin
        p.ack = now;
        probe_open.delete(htxn);
      end
      probes[line] = p;
    end
  end
  if (s_dat_valid === 1'b1)
    probe_note_answer(int'(s_dat_flit[DATI_HTXN_LSB+:TRK_W]), int'(s_dat_flit[DATI_SRC_LSB+:AGENT_W]),
                      s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP ? 1 : 2);
  if (s_req_valid === 1'b1) begin
    line = longint'(s_req_flit[REQ_ADDR_LSB+OFFSET_W+:LINE_W]);
    src = int'(s_req_flit[REQ_SRC_LSB+:AGENT_W]);
    if (probes.exists(line) && probes[line].target == src && probes[line].answer == LST_M && probes[line].ack == 0)
      probes[line].target_requests++;
  end

  // the target's CompData
  if (m_dat_valid === 1'b1) begin
    m = unpack_dato(m_dat_flit);
    if (probe_open.exists(m.htxn) && probes[probe_open[m.htxn]].target == m.tgt) begin
      line = probe_open[m.htxn];
      p = probes[line];
      if (p.beats == 0) p.first_data = now;
      p.beats |= 1 << m.beat;
      p.data_state = m.state;
      p.data_status = m.status;
      p.data_txn = m.txn;
      p.data_htxn = m.htxn;
      if (m.be != ALL_BYTES) p.data_be_bad++;
      p.data[256*m.beat+:256] = m.data;
      probes[line] = p;
    end
  end

  // Comp to a writer
  if (m_rsp_valid === 1'b1 && m_rsp_flit[RSPO_OP_LSB+:RSPO_OP_W] == RSPO_COMP)
    probe_comp[req_key(int'(m_rsp_flit[RSPO_TGT_LSB+:AGENT_W]), int'(m_rsp_flit[RSPO_TXN_LSB+:TXN_W]))] = now;

  // memory
  if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
    line = longint'(m_axi_araddr[ADDR_W-1:OFFSET_W]);
    p = probe_of(line);
    if (p.reads == 0) p.first_read = now;
    p.reads++;
    if (p.offer == 0) p.reads_open++;
    probes[line] = p;
  end
  if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) probe_aw_lines.push_back(longint'(m_axi_awaddr[ADDR_W-1:OFFSET_W]));
  if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
    if (probe_w_beat == 0) begin
      probe_w_low = m_axi_wdata;
      probe_w_low_strobes = m_axi_wstrb;
      probe_w_beat = 1;
    end else begin
      probe_w_data.push_back({m_axi_wdata, probe_w_low});
      probe_w_strobes.push_back({m_axi_wstrb, probe_w_low_strobes});
      probe_w_beat = 0;
    end
  end
  while (probe_aw_lines.size() > 0 && probe_w_data.size() > 0) begin
    line = probe_aw_lines.pop_front();
    p = probe_of(line);
    p.writes++;
    if (p.ack == 0) p.writes_open++;
    p.written = probe_w_data.pop_front();
    p.strobes = probe_w_strobes.pop_front();
    p.write_stamp = now;
    probes[line] = p;
  end
endfunction

function automatic void probe_note_answer(int htxn, int src, int kind);
  port_answer_t a;
  a.htxn = htxn;
  a.src = src;
  a.kind = kind;
  a.stamp = now;
  probe_answers.push_back(a);
  if (probe_answers.size() > 50000) void'(probe_answers.pop_front());
endfunction

// last snoop answer or write data beat of a tracker in a window of cycles
function automatic longint last_answer(int htxn, longint from, longint to_cycle);
  longint last;
  last = 0;
  foreach (probe_answers[i])
    if (probe_answers[i].htxn == htxn && probe_answers[i].stamp >= from && probe_answers[i].stamp <= to_cycle &&
        probe_answers[i].stamp > last)
      last = probe_answers[i].stamp;
  return last;
endfunction

function automatic longint last_snoop_answer(int htxn, longint from, longint to_cycle);
  longint last;
  last = 0;
  foreach (probe_answers[i])
    if (probe_answers[i].htxn == htxn && probe_answers[i].kind < 2 && probe_answers[i].stamp >= from &&
        probe_answers[i].stamp <= to_cycle && probe_answers[i].stamp > last)
      last = probe_answers[i].stamp;
  return last;
endfunction

function automatic longint last_write_beat(int htxn, int src, longint from);
  longint last;
  last = 0;
  foreach (probe_answers[i])
    if (probe_answers[i].htxn == htxn && probe_answers[i].src == src && probe_answers[i].kind == 2 &&
        probe_answers[i].stamp >= from && probe_answers[i].stamp > last)
      last = probe_answers[i].stamp;
  return last;
endfunction

// EXPECTED OUTCOME OF ONE WRITESTASH
typedef struct {
  longint line;
  int writer;
  int target;
  bit [63:0] mask;
  bit [511:0] wdata;
  bit [511:0] merged;  // the full line the writer's bytes make
  bit [511:0] memory_before;
  int offer;
  int accept;
  int reads;  // AR of the line, -1 not checked
  int writes;  // W bursts of the line
  int partial_write;  // the write carries the writer's strobes
  int snoops;  // snoops of the line, -1 not checked
  int kinds;  // bit per snoop type
  int key;
  int snoops_before;
  int check_comp_early;  // the writer's Comp must come before the target's answer
  int target_moves_on;  // the target's copy changes before the check
  int later_reads;  // a later request of the line may read memory before the check
} stash_expect_t;

function automatic bit [511:0] merge_bytes(bit [511:0] base, bit [63:0] mask, bit [511:0] data);
  for (int b = 0; b < 64; b++)
    if (mask[b]) base[8*b+:8] = data[8*b+:8];
  return base;
endfunction

function automatic bit [63:0] partial_mask();
  bit [63:0] mask;
  mask = random_mask();
  if (mask == '1) mask[$urandom_range(63, 0)] = 1'b0;
  if (mask == '0) mask[$urandom_range(63, 0)] = 1'b1;
  return mask;
endfunction

function automatic bit dirty_holder(longint line);
  for (int a = 0; a < NUM_CA; a++) if (ref_holder_state(line, a) == LST_M) return 1;
  return 0;
endfunction

// The invalidations are those of a WritePartial, which the model predicts. The offer and the
// memory traffic follow from the entry and the mask.
function automatic void stash_expect(int writer, longint line, int target, bit [63:0] mask, bit [511:0] wdata,
                                     bit accept, output stash_expect_t e);
  int grant, snoop, count, reply;
  bit home;
  bit [511:0] base;
  e = '{default: 0};
  e.line = line;
  e.writer = writer;
  e.target = target;
  e.mask = mask;
  e.wdata = wdata;
  ref_latest(line, base);
  e.merged = merge_bytes(base, mask, wdata);
  e.memory_before = memory.read_line(line);
  ref_predict(line, writer, REQ_WRITE_PARTIAL, grant, snoop, count, reply);
  home = ref_home_owned(line) != 0 && ref_holder_count(line) == 0;
  e.offer = !home;
  e.accept = accept && !home;
  e.reads = home || mask == '1 || dirty_holder(line) ? 0 : 1;
  e.writes = home || accept ? 0 : 1;
  e.snoops = count + e.offer;
  e.kinds = (count > 0 ? 1 << snoop : 0) | (e.offer ? 1 << SNP_STASH : 0);
endfunction

task automatic stash_start(inout stash_expect_t e);
  e.snoops_before = snoops_of(e.line);
  snoop_type_count[e.line] = 0;
  probes.delete(e.line);
  e.key = issue_stash(e.writer, e.line, e.target, e.mask, e.wdata);
endtask

// the writer's Comp, then the target's part, then the memory
task automatic stash_finish(stash_expect_t e, int limit = 50000);
  longint start;
  wait_stash(e.key, limit);
  start = now;
  if (e.offer)
    while (!(probes.exists(e.line) && probes[e.line].answer >= 0 &&
             (probes[e.line].answer != LST_M || probes[e.line].ack != 0)) && now - start < limit && !test_over)
      @(negedge clk);
  wait_quiet();
  wait_memory_quiet();
endtask

function automatic void stash_check(stash_expect_t e, string label);
  line_probe_t p;
  req_t r;
  longint last;
  cline_t c;
  r = reqs[e.key];
  p = probe_of(e.line);
  if (r.phase != RQ_DONE || !r.got_dbid || !r.got_comp)
    fail($sformatf("%s: WriteStash ended in phase %0d, DBIDResp %0d, Comp %0d", label, r.phase, r.got_dbid,
                   r.got_comp));
  if (p.offers != e.offer) fail($sformatf("%s: %0d SnpStash, expected %0d", label, p.offers, e.offer));
  if (e.offer && p.offers > 0) begin
    if (p.target != e.target) fail($sformatf("%s: SnpStash to agent %0d, expected %0d", label, p.target, e.target));
    if (p.htxn != r.rhtxn) fail($sformatf("%s: SnpStash htxn %0d, DBIDResp gave %0d", label, p.htxn, r.rhtxn));
    if (p.offer_fields_bad) fail($sformatf("%s: SnpStash with fwd_id or fwd_txn set", label));
    if (p.answers != 1) fail($sformatf("%s: the target answered %0d times", label, p.answers));
    if (p.answer != (e.accept ? LST_M : LST_I))
      fail($sformatf("%s: the target answered state %0d, expected %s", label, p.answer, e.accept ? "M" : "I"));

    // the offer and the Comp follow every invalidation answer and the writer's data
    last = last_answer(p.htxn, r.first_send, p.offer - 1);
    if (last_write_beat(p.htxn, e.writer, r.first_send) == 0)
      fail($sformatf("%s: no WriteData of the writer was seen before the offer", label));
    if (last_write_beat(p.htxn, e.writer, r.first_send) >= p.offer)
      fail($sformatf("%s: SnpStash in cycle %0d, the writer's data until cycle %0d", label, p.offer - reset_end,
                     last_write_beat(p.htxn, e.writer, r.first_send) - reset_end));
    if (!probe_comp.exists(e.key)) fail($sformatf("%s: the writer's Comp was not seen on the port", label));
    else begin
      if (probe_comp[e.key] <= last)
        fail($sformatf("%s: Comp in cycle %0d, before the answer or data in cycle %0d", label,
                       probe_comp[e.key] - reset_end, last - reset_end));
      if (e.check_comp_early && p.answer_stamp != 0 && probe_comp[e.key] >= p.answer_stamp)
        fail($sformatf("%s: Comp in cycle %0d waited for the target's answer in cycle %0d", label,
                       probe_comp[e.key] - reset_end, p.answer_stamp - reset_end));
    end

    // the line the target takes
    if (e.accept) begin
      c = get_line(e.target, e.line);
      if (p.beats != 3) fail($sformatf("%s: CompData beats %b to the target", label, p.beats));
      else begin
        if (p.data_state != LST_M || p.data_status != STS_OK)
          fail($sformatf("%s: CompData state %0d status %0d, expected M and OK", label, p.data_state, p.data_status));
        if (p.data_txn != p.answer_txn)
          fail($sformatf("%s: CompData txn %0d, the target's accept gave %0d", label, p.data_txn, p.answer_txn));
        if (p.data_be_bad) fail($sformatf("%s: CompData to the target without every byte enable", label));
        if (p.data != e.merged)
          fail($sformatf("%s: the target got %h, expected %h", label, p.data, e.merged));
      end
      if (p.ack == 0 || p.ack <= p.first_data) fail($sformatf("%s: no CompAck after the CompData", label));
      if (p.target_requests) fail($sformatf("%s: %0d requests of the line from the target between accept and CompAck",
                                            label, p.target_requests));
      if (!e.target_moves_on && (c.state != LST_M || c.data != e.merged))
        fail($sformatf("%s: the target holds state %0d, data %s", label, c.state,
                       c.data == e.merged ? "as written" : "not as written"));
    end else if (p.beats != 0) fail($sformatf("%s: CompData to the target after a decline", label));
  end

  // memory
  if (e.reads >= 0 && (e.later_reads && e.offer ? p.reads_open : p.reads) != e.reads)
    fail($sformatf("%s: %0d memory reads of the line, %0d before the offer, expected %0d", label, p.reads,
                   p.reads_open, e.reads));
  // after an accept only the writes before the CompAck count, as the target's copy may go to memory later
  if (e.accept && p.writes_open != 0)
    fail($sformatf("%s: %0d memory writes of the line before the CompAck, expected none", label, p.writes_open));
  if (!e.accept && e.writes >= 0 && p.writes != e.writes)
    fail($sformatf("%s: %0d memory writes of the line, expected %0d", label, p.writes, e.writes));
  if (!e.accept && p.writes == 1 && e.writes == 1) begin
    if (e.partial_write) begin
      if (p.strobes != e.mask)
        fail($sformatf("%s: write strobes %h, expected the writer's %h", label, p.strobes, e.mask));
      if (merge_bytes('0, e.mask, p.written) != merge_bytes('0, e.mask, e.wdata))
        fail($sformatf("%s: the partial write does not carry the writer's bytes", label));
    end else begin
      if (p.strobes != '1) fail($sformatf("%s: write strobes %h, expected a full line", label, p.strobes));
      if (p.written != e.merged) fail($sformatf("%s: memory written with %h, expected %h", label, p.written,
                                                e.merged));
    end
  end
  if (e.writes == 0 && p.writes == 0 && memory.read_line(e.line) != e.memory_before)
    fail($sformatf("%s: memory of the line changed with no write expected", label));

  // snoops
  if (e.snoops >= 0 && snoops_of(e.line) - e.snoops_before != e.snoops)
    fail($sformatf("%s: %0d snoops, expected %0d", label, snoops_of(e.line) - e.snoops_before, e.snoops));
  if (e.snoops >= 0 && snoop_type_count[e.line] != e.kinds)
    fail($sformatf("%s: snoop types %b, expected %b", label, snoop_type_count[e.line], e.kinds));

  $display("  case %s: snoops %0d, offers %0d answer %0d, reads %0d writes %0d, flit to CompData %0d", label,
           snoops_of(e.line) - e.snoops_before, p.offers, p.answer, p.reads, p.writes,
           p.first_data ? p.first_data - r.first_send : -1);
endfunction

// a reader of the line afterwards sees the written line
task automatic stash_read_back(stash_expect_t e, string label, int op = REQ_READ_SHARED);
  int reader;
  reader = other_agent(e.target);
  flow(reader, op, e.line, {label, ", read back"});
  if (get_line(reader, e.line).data != e.merged)
    fail($sformatf("%s: the reader got %h, expected %h", label, get_line(reader, e.line).data, e.merged));
endtask

task automatic stash_knobs(bit accept);
  stash_accept_rate = accept ? 1000 : 0;
  stash_force_decline = !accept;
endtask

// ENTRY KINDS
localparam int KIND_NONE = 0;
localparam int KIND_POINTER = 1;
localparam int KIND_POINTER_TARGET = 2;
localparam int KIND_COUNTED = 3;
localparam int KIND_CLEAN_OWNER = 4;
localparam int KIND_DIRTY_OWNER = 5;
localparam int KIND_TARGET_CLEAN = 6;
localparam int KIND_TARGET_DIRTY = 7;
localparam int KIND_HOME = 8;
localparam int NUM_KINDS = 9;

function automatic string kind_name(int kind, bit with_target);
  case (kind)
    KIND_NONE: return "no entry";
    KIND_POINTER: return NUM_PTRS > 1 ? "pointer S" : "counted S of two (one pointer)";
    KIND_POINTER_TARGET: return NUM_PTRS > 1 ? "pointer S with the target" : "counted S of two with the target";
    KIND_COUNTED: return with_target ? "counted S with the target" : "counted S";
    KIND_CLEAN_OWNER: return "clean owner";
    KIND_DIRTY_OWNER: return "dirty owner";
    KIND_TARGET_CLEAN: return "the target as clean owner";
    KIND_TARGET_DIRTY: return "the target as dirty owner";
    default: return "home owned";
  endcase
endfunction

task automatic share_line(longint line, int agents[$]);
  int key;
  foreach (agents[i]) run(agents[i], REQ_READ_SHARED, line, key);
endtask

task automatic stash_setup(int kind, longint line, int target, bit with_target);
  int used[$];
  int sharers[$];
  int key;
  used.push_back(target);
  case (kind)
    KIND_POINTER, KIND_POINTER_TARGET: begin
      sharers.push_back(agent_outside(used));
      used.push_back(sharers[0]);
      sharers.push_back(kind == KIND_POINTER_TARGET ? target : agent_outside(used));
      share_line(line, sharers);
    end
    KIND_COUNTED: begin
      for (int i = 0; i <= NUM_PTRS; i++) begin
        sharers.push_back(with_target && i == 1 ? target : agent_outside(used));
        used.push_back(sharers[i]);
      end
      share_line(line, sharers);
      if (!ref_counted(line)) fail($sformatf("%0d sharers did not make line %h counted", NUM_PTRS + 1, line));
    end
    KIND_CLEAN_OWNER, KIND_DIRTY_OWNER: make_owner(agent_outside(used), line, kind == KIND_DIRTY_OWNER);
    KIND_TARGET_CLEAN, KIND_TARGET_DIRTY: make_owner(target, line, kind == KIND_TARGET_DIRTY);
    KIND_HOME:
    amo_run(agent_outside(used), 0, amo_addr(line, AMO_SIZE_64), AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
    default: ;
  endcase
  wait_quiet();
endtask

task automatic test_stash_entry_kinds();
  longint line;
  int writer, target;
  bit with_target, data_first;
  longint data_last, answer_last;
  stash_expect_t e;
  string label;
  mesh_quiet_knobs();
  for (int kind = 0; kind < NUM_KINDS; kind++)
    for (int accept = 0; accept < 2; accept++)
      for (int full = 0; full < 2; full++) begin
        line = fresh_line();
        writer = io_agent();
        target = other_agent(-1);
        with_target = full == 1;
        stash_setup(kind, line, target, with_target);
        // snoops 60 cycles late, so the writer's data comes first, or the data late enough for a broadcast
        data_first = accept == full;
        label = $sformatf("%s, %s, %s, %s first", kind_name(kind, with_target), accept ? "accept" : "decline",
                          full ? "full line" : "partial", data_first ? "data" : "answers");
        stash_knobs(accept);
        stash_answer_delay = accept && kind % 2 == 0 ? 40 : 0;
        stash_expect(writer, line, target, full ? '1 : partial_mask(), random_line(), accept, e);
        e.check_comp_early = stash_answer_delay > 0;
        data_delay_min = data_first ? 0 : 60 + 2 * NUM_CA;
        data_delay_max = data_delay_min;
        delay_min[IN_SNP] = data_first ? 60 : 0;
        delay_max[IN_SNP] = delay_min[IN_SNP];
        stash_start(e);
        stash_finish(e);
        stash_check(e, label);
        if (e.offer && e.snoops > 1 && probes.exists(line)) begin
          data_last = last_write_beat(probes[line].htxn, writer, reqs[e.key].first_send);
          answer_last = last_snoop_answer(probes[line].htxn, reqs[e.key].first_send, probes[line].offer);
          if ((data_last < answer_last) != data_first)
            fail($sformatf("%s: last data beat in cycle %0d, last answer in cycle %0d", label, data_last - reset_end,
                           answer_last - reset_end));
        end
        stash_answer_delay = 0;
        data_delay_min = 0;
        data_delay_max = 4;
        delay_min[IN_SNP] = 0;
        delay_max[IN_SNP] = 0;
        stash_read_back(e, label);
      end
  for (int round = 0; round < 6; round++) stash_chain(round);
endtask

// STASHES IN A CHAIN
// WriteStashes of different writers to one line back to back, so each one after the first
// finds the previous target as owner or no entry. Targets accept half the offers.
task automatic stash_chain(int round);
  longint line;
  int keys[$];
  int targets[$];
  int declines_before, length, reader, key;
  bit [511:0] expected;
  bit [63:0] mask;
  bit [511:0] data;
  line_probe_t p;
  string label;
  line = fresh_line();
  length = NUM_IO < 4 ? NUM_IO : 4;
  label = $sformatf("chain of %0d WriteStashes, round %0d", length, round);
  ref_latest(line, expected);
  probes.delete(line);
  stash_accept_rate = 500;
  stash_force_decline = 0;
  declines_before = stash_declines;
  for (int i = 0; i < length; i++) begin
    mask = i % 2 ? '1 : partial_mask();
    data = random_line();
    expected = merge_bytes(expected, mask, data);
    targets.push_back(other_agent(-1));
    keys.push_back(issue_stash(NUM_CA + i, line, targets[i], mask, data));
  end
  foreach (keys[i]) wait_stash(keys[i]);
  wait_quiet();
  wait_memory_quiet();
  for (int i = 1; i < keys.size(); i++)
    if (reqs[keys[i]].first_send <= reqs[keys[i-1]].first_send)
      fail($sformatf("%s: WriteStash %0d left before the one issued ahead of it", label, i));
  p = probe_of(line);
  if (p.offers != length) fail($sformatf("%s: %0d offers, expected %0d", label, p.offers, length));
  if (p.writes != stash_declines - declines_before)
    fail($sformatf("%s: %0d memory writes, %0d declines", label, p.writes, stash_declines - declines_before));
  reader = agent_outside(targets);
  flow(reader, REQ_READ_SHARED, line, {label, ", read back"});
  if (get_line(reader, line).data != expected)
    fail($sformatf("%s: the reader got %h, expected the writes merged in order %h", label,
                   get_line(reader, line).data, expected));
  $display("  case %s: %0d accepted, %0d memory writes", label, length - (stash_declines - declines_before),
           p.writes);
endtask

// MERGE READ ERROR
task automatic test_stash_read_error();
  longint line;
  int writer, target;
  int kinds[4] = '{KIND_NONE, KIND_POINTER_TARGET, KIND_COUNTED, KIND_TARGET_CLEAN};
  stash_expect_t e;
  string label;
  mesh_quiet_knobs();
  apb_write(MKH_IRQ_ENABLE, '0);
  clear_axi_logs();
  clear_irq_status();
  foreach (kinds[i])
    for (int kind_error = 0; kind_error < 2; kind_error++) begin
      line = fresh_line();
      writer = io_agent();
      target = other_agent(-1);
      stash_setup(kinds[i], line, target, 1);
      label = $sformatf("%s, read %s", kind_name(kinds[i], 1), kind_error ? "DECERR" : "SLVERR");
      stash_knobs(1);
      stash_expect(writer, line, target, partial_mask(), random_line(), 1, e);
      ref_set_error(line, kind_error ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);

      // no offer, the writer's bytes alone go to memory
      e.offer = 0;
      e.accept = 0;
      e.snoops = e.snoops - 1;
      e.kinds = e.kinds & ~(1 << SNP_STASH);
      e.reads = 1;
      e.writes = 1;
      e.partial_write = 1;
      stash_start(e);
      stash_finish(e);
      stash_check(e, label);
      check_axi_log(label);
      expect_irq_status(MKH_IRQ_AXI_RD_ERR_MASK, {label, ", after the read error"});
      clear_irq_status();
      clear_axi_logs();
      ref_set_error(line, 0);
      if (memory.read_line(line) != merge_bytes(e.memory_before, e.mask, e.wdata))
        fail($sformatf("%s: memory does not hold the writer's bytes over the old line", label));
      stash_read_back(e, label);
    end
endtask

// STALE EVICT FROM THE TARGET
// Snoops reach agents 20 cycles late, so the target still holds its copy when its Evict
// leaves up to 10 cycles after the WriteStash. The Evict leaves 4 cycles before to 10 cycles
// after the WriteStash's request flit, which puts its D3 on each side of the lookup.
task automatic test_stash_evict_race();
  longint line;
  int writer, target, sharer, key_evict, key_other, snoops_target;
  stash_expect_t e;
  string label;
  mesh_quiet_knobs();
  stash_knobs(1);
  for (int copy = 0; copy < 2; copy++)
    for (int offset = -4; offset <= 10; offset++) begin
      line = fresh_line();
      writer = io_agent();
      target = other_agent(-1);
      sharer = other_agent(target);
      if (copy == 0) share_line(line, '{sharer, target});
      else make_owner(target, line, 0);
      wait_quiet();
      label = $sformatf("Evict of the target's %s copy, offset %0d", copy ? "E" : "S", offset);
      stash_expect(writer, line, target, offset % 2 ? '1 : partial_mask(), random_line(), 1, e);
      e.snoops = -1;
      delay_min[IN_SNP] = 20;
      delay_max[IN_SNP] = 20;
      trace_on = 1;
      snoop_trace.delete();
      // the other sharer evicts beside the target in every other case
      key_other = -1;
      if (offset < 0) begin
        key_evict = issue(target, REQ_EVICT, line);
        if (copy == 0 && offset % 2 == 0) key_other = issue(sharer, REQ_EVICT, line);
        wait_cycles(-offset);
        stash_start(e);
      end else begin
        stash_start(e);
        wait_cycles(offset);
        if (get_line(target, line).state == LST_I) fail($sformatf("%s: the copy was gone before the Evict", label));
        key_evict = issue(target, REQ_EVICT, line);
        if (copy == 0 && offset % 2 == 0) key_other = issue(sharer, REQ_EVICT, line);
      end
      wait_done(key_evict);
      if (key_other >= 0) wait_done(key_other);
      stash_finish(e);
      delay_min[IN_SNP] = 0;
      delay_max[IN_SNP] = 0;
      trace_on = 0;
      snoops_target = 0;
      foreach (snoop_trace[i]) if (snoop_trace[i].line == line && snoop_trace[i].tgt == target) snoops_target++;
      $display("  %s: Evict flit %0d cycles after the WriteStash flit, %0d snoops to the target", label,
               reqs[key_evict].first_send - reqs[e.key].first_send, snoops_target);
      stash_check(e, label);
      if (!reqs[key_evict].got_comp) fail($sformatf("%s: the Evict got no Comp", label));

      // the entry must name the target as owner
      stash_read_back(e, label, REQ_READ_UNIQUE);
    end
endtask

// THE TARGET'S WRITEBACK
// Snoops reach agents 30 cycles late, so the SnpInvData finds the WriteBack outstanding.
task automatic test_stash_target_writeback();
  longint line;
  int writer, target, key_write;
  stash_expect_t e;
  string label;
  mesh_quiet_knobs();
  stash_knobs(1);
  for (int gap = 1; gap <= 8; gap++) begin
    line = fresh_line();
    writer = io_agent();
    target = other_agent(-1);
    make_owner(target, line, 1);
    wait_quiet();
    label = $sformatf("WriteBack of the target %0d cycles after the WriteStash", gap);
    stash_expect(writer, line, target, gap % 2 ? '1 : partial_mask(), random_line(), 0, e);
    delay_min[IN_SNP] = 30;
    delay_max[IN_SNP] = 30;
    stash_start(e);
    wait_cycles(gap);
    key_write = issue(target, REQ_WRITE_BACK, line);
    wait_done(key_write);
    stash_finish(e);
    delay_min[IN_SNP] = 0;
    delay_max[IN_SNP] = 0;
    stash_check(e, label);
    if (probes.exists(line) && reqs[key_write].first_send >= probes[line].offer)
      fail($sformatf("%s: the WriteBack left after the offer", label));
    if (reqs[key_write].wb_reply != 1)
      fail($sformatf("%s: the WriteBack got reply %0d, expected Comp with no data taken", label,
                     reqs[key_write].wb_reply));
    if (memory.read_line(line) != e.merged) fail($sformatf("%s: memory does not hold the writer's bytes over the target's data",
                                                           label));
    stash_read_back(e, label);
  end
endtask

// THE TARGET'S OWN REQUESTS
task automatic test_stash_target_request();
  longint line;
  int writer, target, sharer, key_own, op;
  int ops[3] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE};
  stash_expect_t e;
  string label;
  longint accepted;
  mesh_quiet_knobs();
  stash_knobs(1);

  // a request of the target behind the WriteStash in the chain
  foreach (ops[i])
    for (int gap = 1; gap <= 4; gap++) begin
      op = ops[i];
      line = fresh_line();
      writer = io_agent();
      target = other_agent(-1);
      sharer = other_agent(target);
      if (op == REQ_UPGRADE) share_line(line, '{sharer, target});
      wait_quiet();
      label = $sformatf("%s of the target %0d cycles behind the WriteStash", op_name(op), gap);
      stash_expect(writer, line, target, gap % 2 ? '1 : partial_mask(), random_line(), 0, e);
      e.later_reads = 1;
      if (op == REQ_UPGRADE) begin
        // the target's Upgrade loses its copy to the WriteStash's SnpInv
        delay_min[IN_SNP] = 20;
        delay_max[IN_SNP] = 20;
      end
      stash_start(e);
      wait_cycles(gap);
      key_own = issue(target, op, line);
      wait_done(key_own);
      stash_finish(e);
      delay_min[IN_SNP] = 0;
      delay_max[IN_SNP] = 0;
      stash_check(e, label);
      if (reqs[key_own].first_send <= reqs[e.key].first_send)
        fail($sformatf("%s: the target's request left first", label));
      if (probes.exists(line) && reqs[key_own].done_cycle <= probes[line].write_stamp)
        fail($sformatf("%s: the target's request ended in cycle %0d, before the line was written in cycle %0d", label,
                       reqs[key_own].done_cycle - reset_end, probes[line].write_stamp - reset_end));
      if (!reqs[key_own].got_data || reqs[key_own].rdata != e.merged)
        fail($sformatf("%s: the target's request did not get the written line", label));
      if (get_line(target, line).state != LST_E)
        fail($sformatf("%s: the target ends in state %0d, expected E", label, get_line(target, line).state));
    end

  // CompData to the target comes 60 cycles late, and a load at the target in between waits
  for (int round = 0; round < 4; round++) begin
    line = fresh_line();
    writer = io_agent();
    target = other_agent(-1);
    label = $sformatf("load at the target between its accept and its CompData, round %0d", round);
    stash_expect(writer, line, target, round % 2 ? '1 : partial_mask(), random_line(), 1, e);
    delay_min[IN_DAT] = 60;
    delay_max[IN_DAT] = 60;
    stash_start(e);
    while (!(probes.exists(line) && probes[line].answer >= 0) && !test_over) @(negedge clk);
    accepted = now;
    if (get_line(target, line).busy_txn < 0)
      fail($sformatf("%s: the target's model shows nothing outstanding after its accept", label));
    while (!(probes.exists(line) && probes[line].ack != 0) && now - accepted < 2000 && !test_over) @(negedge clk);
    delay_min[IN_DAT] = 0;
    delay_max[IN_DAT] = 0;
    if (now - accepted < 60) fail($sformatf("%s: CompAck %0d cycles after the accept", label, now - accepted));
    do_load(target, line);
    stash_finish(e);
    stash_check(e, label);

    // the target's first request of the line after its CompAck finds it the owner
    if (round % 2) do_store(target, line);
    run(target, REQ_WRITE_BACK, line, key_own);
    if (reqs[key_own].wb_reply != 2)
      fail($sformatf("%s: the target's WriteBack got reply %0d, expected CompDBIDResp", label, reqs[key_own].wb_reply));
    wait_memory_quiet();
    if (round % 2 == 0 && memory.read_line(line) != e.merged)
      fail($sformatf("%s: the WriteBack did not write the stashed line", label));
  end
endtask

// SET QUEUE
// Every way of a set is held by a ReadUnique whose CompAck waits. Queued on the set: a
// ReadShared miss A, a partial WriteStash miss S whose data comes late, a ReadShared miss B
// and a full-line WriteStash miss F. The first four holders are let go one at a time, each
// freeing one way, and A and B keep theirs by holding their CompAcks, so the k-th release
// goes to the k-th request of the queue.
localparam int SETQ_STASH_GAP = 300;  // cycles between releases, far above a victim's life

task automatic test_stash_set_queue();
  longint held[$];
  int holders[$];
  int avoid[$];
  longint lines[4];
  int agents[4];
  int keys[4];
  longint released[4];
  stash_expect_t stash_partial, stash_full;
  int set, target_partial, target_full;
  int snoop_base[$];
  longint last_data;
  mesh_quiet_knobs();
  stash_knobs(1);
  for (int round = 0; round < 3 && !test_over; round++) begin
    set = line_set(fresh_line());
    agents[0] = other_agent(-1);
    agents[2] = other_agent(agents[0]);
    target_partial = other_agent(agents[0], agents[2]);
    target_full = other_agent(agents[0], agents[2], target_partial);
    avoid.delete();
    avoid.push_back(agents[0]);
    avoid.push_back(agents[2]);
    avoid.push_back(target_partial);
    avoid.push_back(target_full);
    hold_ways(set, NUM_WAYS, avoid, held, holders);
    snoop_base.delete();
    foreach (held[i]) snoop_base.push_back(snoops_of(held[i]));
    wait_cycles(20);
    for (int i = 0; i < 4; i++) begin
      lines[i] = line_in_set(set);
      probes.delete(lines[i]);
    end

    // the queue
    hold_responses(agents[0]);
    hold_responses(agents[2]);
    keys[0] = issue(agents[0], REQ_READ_SHARED, lines[0]);
    wait_cycles(20);
    stash_expect(io_agent(), lines[1], target_partial, partial_mask(), random_line(), 1, stash_partial);
    stash_start(stash_partial);
    reqs[stash_partial.key].data_delay = 4 * SETQ_STASH_GAP + 200;
    keys[1] = stash_partial.key;
    wait_cycles(20);
    keys[2] = issue(agents[2], REQ_READ_SHARED, lines[2]);
    wait_cycles(20);
    stash_expect(io_agent(), lines[3], target_full, '1, random_line(), 1, stash_full);
    stash_start(stash_full);
    keys[3] = stash_full.key;
    wait_cycles(20);

    // one way at a time
    for (int k = 0; k < 4; k++) begin
      release_responses(holders[k]);
      released[k] = now;
      wait_cycles(SETQ_STASH_GAP);
    end
    for (int k = 4; k < holders.size(); k++)
      if (snoops_of(held[k]) != snoop_base[k]) fail($sformatf("round %0d: held way %0d was snooped", round, k));
    for (int k = 4; k < holders.size(); k++) release_responses(holders[k]);
    release_responses(agents[0]);
    release_responses(agents[2]);
    stash_finish(stash_partial);
    stash_finish(stash_full);
    foreach (keys[i]) wait_done(keys[i]);
    wait_quiet();

    // ways and reads in queue order
    for (int i = 0; i < 4; i++) if (!probes.exists(lines[i])) probes[lines[i]] = probe_of(lines[i]);
    if (probes[lines[0]].reads != 1 || probes[lines[0]].first_read <= released[0] ||
        probes[lines[0]].first_read >= released[1])
      fail($sformatf("round %0d: A read %0d times, first in cycle %0d, its way was let go in cycle %0d", round,
                     probes[lines[0]].reads, probes[lines[0]].first_read - reset_end, released[0] - reset_end));
    if (probes[lines[2]].reads != 1 || probes[lines[2]].first_read <= released[2])
      fail($sformatf("round %0d: B read %0d times, first in cycle %0d, before its way was let go in cycle %0d", round,
                     probes[lines[2]].reads, probes[lines[2]].first_read - reset_end, released[2] - reset_end));
    last_data = last_write_beat(reqs[keys[1]].rhtxn, reqs[keys[1]].agent, reqs[keys[1]].first_send);
    if (probes[lines[1]].reads != 1 || probes[lines[1]].first_read <= last_data ||
        probes[lines[1]].first_read <= released[1])
      fail($sformatf("round %0d: S read %0d times, first in cycle %0d, its data until cycle %0d", round,
                     probes[lines[1]].reads, probes[lines[1]].first_read - reset_end, last_data - reset_end));
    if (probes[lines[3]].reads != 0) fail($sformatf("round %0d: the full-line WriteStash read memory", round));
    if (probes[lines[3]].offer <= released[3])
      fail($sformatf("round %0d: F offered in cycle %0d, before its way was let go in cycle %0d", round,
                     probes[lines[3]].offer - reset_end, released[3] - reset_end));
    stash_check(stash_partial, $sformatf("partial WriteStash miss in the queue, round %0d", round));
    stash_check(stash_full, $sformatf("full-line WriteStash miss in the queue, round %0d", round));
    $display("  round %0d: releases at %0d %0d %0d %0d, A read %0d, S data %0d read %0d offer %0d, B read %0d, F offer %0d",
             round, released[0] - reset_end, released[1] - reset_end, released[2] - reset_end,
             released[3] - reset_end, probes[lines[0]].first_read - reset_end, last_data - reset_end,
             probes[lines[1]].first_read - reset_end, probes[lines[1]].offer - reset_end,
             probes[lines[2]].first_read - reset_end, probes[lines[3]].offer - reset_end);
    flow(other_agent(-1), REQ_READ_SHARED, line_in_set(set), $sformatf("later miss, round %0d", round));
  end
endtask

// STASHING DISABLED AND ENABLED AGAIN
// WriteStashes to new lines run beside random traffic. One whose flit leaves 16 cycles or
// more after the write that clears STASH_EN and that ends before the write that sets it
// again is served as a WritePartial. One that ends before the first write, or leaves 16
// cycles or more after the second, is offered. One near a write may take either outcome,
// but must take it whole.
localparam int STASH_SWITCH_MARGIN = 16;

typedef struct {
  int key;
  longint line;
  bit [63:0] mask;
  bit [511:0] wdata;
  bit [511:0] memory_before;
} stream_stash_t;

// cycle in which the last APB write of FEATURE_CTRL completed
longint feature_write_cycle;

always @(negedge clk)
  if (!rst && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_paddr == MKH_FEATURE_CTRL)
    feature_write_cycle = now;

// whole outcome of one WriteStash to a new line, offered and accepted or served as WritePartial
function automatic void check_switched_stash(stream_stash_t s, int expect_offer, string label);
  line_probe_t p;
  p = probe_of(s.line);
  if (p.offers > 1) fail($sformatf("%s: WriteStash of line %h offered %0d times", label, s.line, p.offers));
  if (expect_offer >= 0 && p.offers != expect_offer)
    fail($sformatf("%s: WriteStash sent in cycle %0d: %0d offers, expected %0d", label,
                   reqs[s.key].send_cycle - reset_end, p.offers, expect_offer));
  if (p.offers == 1) begin
    if (p.answer != LST_M || p.writes_open != 0 || p.reads != (s.mask == '1 ? 0 : 1))
      fail($sformatf("%s: offered WriteStash of line %h: answer %0d, reads %0d, writes %0d", label, s.line, p.answer,
                     p.reads, p.writes_open));
  end else begin
    if (p.reads != 0 || p.writes != 1 || p.strobes != s.mask ||
        merge_bytes('0, s.mask, p.written) != merge_bytes('0, s.mask, s.wdata))
      fail($sformatf("%s: WriteStash of line %h served as WritePartial: reads %0d, writes %0d, strobes %h, expected %h",
                     label, s.line, p.reads, p.writes, p.strobes, s.mask));
    if (memory.read_line(s.line) != merge_bytes(s.memory_before, s.mask, s.wdata))
      fail($sformatf("%s: WriteStash of line %h served as WritePartial left the wrong memory line", label, s.line));
  end
endfunction

// In a quiet slice, one WriteStash per trial leaves about 6 cycles before to 10 cycles after
// the APB write that clears STASH_EN. The outcome must switch once as the offset grows.
task automatic stash_switch_sweep();
  stream_stash_t s;
  int offered[int];
  int offset, first_partial, last_offered;
  mesh_quiet_knobs();
  stash_knobs(1);
  first_partial = 1000;
  last_offered = -1000;
  for (int delay = 0; delay <= 16; delay++) begin
    apb_write(MKH_FEATURE_CTRL, MKH_FEATURE_CTRL_STASH_EN_MASK);
    wait_quiet();
    s.line = fresh_line();
    s.mask = delay % 2 ? '1 : partial_mask();
    s.wdata = random_line();
    s.memory_before = memory.read_line(s.line);
    probes.delete(s.line);
    fork
      begin
        wait_cycles(6);
        apb_write(MKH_FEATURE_CTRL, '0);
      end
      begin
        wait_cycles(delay);
        s.key = issue_stash(io_agent(), s.line, other_agent(-1), s.mask, s.wdata);
      end
    join
    wait_stash(s.key);
    wait_quiet();
    wait_memory_quiet();
    offset = int'(reqs[s.key].send_cycle - feature_write_cycle);
    offered[offset] = probe_of(s.line).offers;
    check_switched_stash(s, -1, $sformatf("flit %0d cycles from the write", offset));
    if (offered[offset] == 0 && offset < first_partial) first_partial = offset;
    if (offered[offset] != 0 && offset > last_offered) last_offered = offset;
  end
  foreach (offered[o]) $display("  WriteStash flit %0d cycles from the write that clears STASH_EN: %s", o,
                                offered[o] ? "offered" : "served as WritePartial");
  if (last_offered >= first_partial)
    fail($sformatf("a WriteStash %0d cycles from the write was offered, one %0d cycles from it was not", last_offered,
                   first_partial));
  if (first_partial == 1000 || last_offered == -1000) fail("the sweep did not reach both outcomes");
  apb_write(MKH_FEATURE_CTRL, MKH_FEATURE_CTRL_STASH_EN_MASK);
endtask

task automatic test_stash_disable();
  stream_stash_t sent[$];
  stream_stash_t s;
  longint switched[3] = '{0, 0, 0};
  bit [31:0] value;
  line_probe_t p;
  int expect_offer, checked, offered, served_partial, writer;
  longint flit;
  mesh_defaults();
  stash_knobs(1);
  set_pool_random(32, 8);
  apb_read(MKH_FEATURE_CTRL, value);
  if (value !== MKH_FEATURE_CTRL_STASH_EN_MASK)
    fail($sformatf("FEATURE_CTRL reads %h after reset, expected %h", value, MKH_FEATURE_CTRL_STASH_EN_MASK));
  traffic_on = 1;
  for (int phase = 0; phase < 3; phase++) begin
    if (phase > 0) begin
      apb_write(MKH_FEATURE_CTRL, phase == 1 ? '0 : MKH_FEATURE_CTRL_STASH_EN_MASK);
      switched[phase] = now;
      apb_read(MKH_FEATURE_CTRL, value);
      if (value !== (phase == 1 ? '0 : MKH_FEATURE_CTRL_STASH_EN_MASK))
        fail($sformatf("FEATURE_CTRL reads %h in phase %0d", value, phase));
    end
    for (int i = 0; i < 60; i++) begin
      s.line = fresh_line();
      s.mask = i % 3 == 0 ? '1 : partial_mask();
      s.wdata = random_line();
      s.memory_before = memory.read_line(s.line);
      probes.delete(s.line);
      writer = io_agent();
      while (outstanding[writer] >= max_outstanding && !test_over) @(negedge clk);
      s.key = issue_stash(writer, s.line, other_agent(-1), s.mask, s.wdata);
      sent.push_back(s);
      wait_cycles($urandom_range(30, 10));
    end
  end
  traffic_on = 0;
  foreach (sent[i]) wait_done(sent[i].key);
  wait_quiet();
  wait_memory_quiet();

  checked = 0;
  offered = 0;
  served_partial = 0;
  foreach (sent[i]) begin
    s = sent[i];
    p = probe_of(s.line);
    flit = reqs[s.key].send_cycle;
    expect_offer = -1;
    if (flit >= switched[2] + STASH_SWITCH_MARGIN || reqs[s.key].done_cycle < switched[1]) expect_offer = 1;
    else if (flit >= switched[1] + STASH_SWITCH_MARGIN && reqs[s.key].done_cycle < switched[2]) expect_offer = 0;
    check_switched_stash(s, expect_offer, $sformatf("STASH_EN cleared in cycle %0d and set in %0d",
                                                    switched[1] - reset_end, switched[2] - reset_end));
    if (p.offers == 1) offered++;
    else served_partial++;
    checked++;
  end
  $display("  %0d WriteStashes, %0d offered, %0d served as WritePartial, STASH_EN cleared in cycle %0d and set in %0d",
           checked, offered, served_partial, switched[1] - reset_end, switched[2] - reset_end);
  if (offered < 60 || served_partial < 30) fail("too few WriteStashes on either side of the switches");
  stash_switch_sweep();
endtask

// REQUEST ERRORS
// The log is compared with what the ports showed, and the code is the stash code whatever
// the other monitors compute for the opcode.
int stash_refusals;

task automatic stash_refuse(int agent, int target, string label, int code = 3, bit outside = 0);
  int key;
  longint line;
  longint traffic;
  int snoops;
  bit [31:0] log, addr_lo, addr_hi, count, expected;
  line = outside ? outside_line() : fresh_line();
  traffic = memory.ar_count + memory.aw_count;
  snoops = flits_seen[IN_SNP];
  key = issue_bad_stash(agent, line, target, random_mask());
  wait_done(key);
  wait_cycles(20);
  stash_refusals++;
  if (memory.ar_count + memory.aw_count != traffic || flits_seen[IN_SNP] != snoops)
    fail($sformatf("%s: the refused WriteStash caused memory or snoop traffic", label));
  if (reqs[key].got_dbid || !reqs[key].got_comp) fail($sformatf("%s: DBIDResp %0d, Comp %0d", label, reqs[key].got_dbid,
                                                                 reqs[key].got_comp));
  apb_read(MKH_REQ_ERR_LOG, log);
  apb_read(MKH_REQ_ERR_ADDR_LO, addr_lo);
  apb_read(MKH_REQ_ERR_ADDR_HI, addr_hi);
  apb_read(MKH_REQ_ERR_COUNT, count);
  expected = MKH_REQ_ERR_LOG_VALID_MASK | field(code, MKH_REQ_ERR_LOG_CODE_MASK, MKH_REQ_ERR_LOG_CODE_SHIFT) |
      field(reqs[key].txn, MKH_REQ_ERR_LOG_TXN_MASK, MKH_REQ_ERR_LOG_TXN_SHIFT) |
      field(agent, MKH_REQ_ERR_LOG_SRC_MASK, MKH_REQ_ERR_LOG_SRC_SHIFT);
  if (log !== expected) fail($sformatf("%s: REQ_ERR_LOG %h, expected %h", label, log, expected));
  if (addr_lo !== reqs[key].addr[31:0] || addr_hi !== {16'd0, reqs[key].addr[47:32]})
    fail($sformatf("%s: REQ_ERR_ADDR %h_%h, expected %h", label, addr_hi, addr_lo, reqs[key].addr));
  if (count !== stash_refusals) fail($sformatf("%s: REQ_ERR_COUNT %h, expected %0d", label, count, stash_refusals));
  $display("  case %s: refused, REQ_ERR_LOG %h", label, log);
endtask

task automatic test_stash_errors();
  stash_expect_t e;
  int limit;
  mesh_quiet_knobs();
  apb_write(MKH_IRQ_ENABLE, '0);
  apb_write(MKH_REQ_ERR_LOG, '1);
  apb_write(MKH_REQ_ERR_COUNT, '1);
  clear_irq_status();
  stash_refusals = 0;
  limit = (1 << AGENT_W) - 1;

  // a caching agent as source, with a good target and with a bad one
  for (int i = 0; i < 4; i++) stash_refuse(other_agent(-1), other_agent(-1), "WriteStash from a caching agent");
  stash_refuse(other_agent(-1), NUM_CA, "WriteStash from a caching agent to an I/O agent");
  expect_irq_status(MKH_IRQ_REQ_ERR_MASK, "after the refusals");
  clear_irq_status();

  // targets at and above NUM_CA
  stash_refuse(io_agent(), NUM_CA, "WriteStash to the first I/O agent");
  stash_refuse(io_agent(), NUM_AGENTS_TB - 1, "WriteStash to the last I/O agent");
  if (limit >= NUM_AGENTS_TB) stash_refuse(io_agent(), limit, "WriteStash to an agent that does not exist");
  for (int i = 0; i < 4; i++)
    stash_refuse(io_agent(), NUM_CA + $urandom_range(limit - NUM_CA, 0), "WriteStash to a random target above NUM_CA");
  expect_irq_status(MKH_IRQ_REQ_ERR_MASK, "after the target refusals");
  clear_irq_status();

  // the stash check comes after the opcode check and before the address check
  stash_refuse(other_agent(-1), other_agent(-1), "WriteStash from a caching agent outside the slice", 3, 1);
  stash_refuse(io_agent(), NUM_CA, "WriteStash to an I/O agent outside the slice", 3, 1);
  stash_refuse(io_agent(), other_agent(-1), "WriteStash outside the slice", 0, 1);

  // with STASH_EN clear the same checks apply
  apb_write(MKH_FEATURE_CTRL, '0);
  stash_refuse(other_agent(-1), other_agent(-1), "WriteStash from a caching agent, STASH_EN clear");
  stash_refuse(io_agent(), NUM_CA + $urandom_range(limit - NUM_CA, 0), "WriteStash to a target above NUM_CA, STASH_EN clear");
  apb_write(MKH_FEATURE_CTRL, MKH_FEATURE_CTRL_STASH_EN_MASK);

  // a good one after them
  stash_knobs(1);
  stash_expect(io_agent(), fresh_line(), NUM_CA - 1, partial_mask(), random_line(), 1, e);
  stash_start(e);
  stash_finish(e);
  stash_check(e, "WriteStash to the last caching agent after the refusals");
  apb_expect(MKH_REQ_ERR_COUNT, stash_refusals, "REQ_ERR_COUNT after a served WriteStash");
endtask

// HOME-OWNED LINE
// Atomics on beat 0 of the line run before and after a WriteStash that writes beat 1 only,
// and in the last two rounds any bytes of the line.
function automatic int free_atomic_agent(longint line);
  int agent;
  agent = amo_free_agent(line, 0);
  if (agent < 0) fail($sformatf("no caching agent is free for an atomic on line %h", line));
  return agent < 0 ? 0 : agent;
endfunction

task automatic test_stash_home_owned();
  longint line;
  int writer, target, key;
  int keys[$];
  stash_expect_t e;
  int snoops, cas;
  bit [63:0] mask;
  string label;
  mesh_quiet_knobs();
  stash_knobs(1);
  for (int round = 0; round < 6; round++) begin
    line = fresh_line();
    writer = io_agent();
    target = other_agent(-1);
    amo_run(other_agent(target), 0, (line << OFFSET_W) | 8, AMO_ADD, AMO_SIZE_64, random_operand(), '0, key);
    wait_quiet();
    label = $sformatf("WriteStash among atomics on a home-owned line, round %0d", round);
    mask = partial_mask() & {32'hffff_ffff, 32'h0};
    if (mask == '0) mask[40] = 1'b1;
    if (round % 2) mask = {32'hffff_ffff, 32'h0};
    if (round >= 4) mask = partial_mask();
    stash_expect(writer, line, target, mask, random_line(), 1, e);
    if (e.offer) fail($sformatf("%s: the model does not show the line home owned", label));
    snoops = snoops_of(line);
    keys.delete();
    for (int i = 0; i < 3; i++) begin
      cas = $urandom_range(1, 0);
      keys.push_back(issue_atomic(free_atomic_agent(line), cas, (line << OFFSET_W) | (8 * i),
                                  cas ? 0 : $urandom_range(AMO_MAXU, 0), AMO_SIZE_64, -1, random_operand(),
                                  amo_now((line << OFFSET_W) | (8 * i), AMO_SIZE_64)));
    end
    stash_start(e);
    for (int i = 0; i < 3; i++)
      keys.push_back(issue_atomic(free_atomic_agent(line), 0, (line << OFFSET_W) | (8 * i + 8), AMO_ADD, AMO_SIZE_64,
                                  -1, random_operand()));
    foreach (keys[i]) wait_done(keys[i]);
    stash_finish(e);
    foreach (keys[i])
      if (!reqs[keys[i]].got_data || reqs[keys[i]].rstatus != STS_OK)
        fail($sformatf("%s: atomic %0d ended without a result", label, i));
    stash_check(e, label);
    if (snoops_of(line) != snoops) fail($sformatf("%s: %0d snoops", label, snoops_of(line) - snoops));

    // the written beat comes back whole, the atomics' beat as the model has it
    flow(io_agent(), REQ_READ_ONCE, line, {label, ", ReadOnce"});
    key = issue(io_agent(), REQ_READ_ONCE, line);
    wait_done(key);
    if (round < 4 && merge_bytes('0, mask, reqs[key].rdata) != merge_bytes('0, mask, e.wdata))
      fail($sformatf("%s: the ReadOnce does not see the writer's bytes", label));
  end
endtask

// FIFTH SHARER DURING THE BROADCAST
// A counted line is stashed with slow SnpInv answers. A reader arrives while the snoops go
// out: a new agent, an old sharer already invalidated, or the target itself, which then
// declines because its own request is outstanding.
task automatic test_stash_broadcast();
  longint line;
  int writer, target, reader, key, key_final, first, in_order;
  int sharers[$];
  int used[$];
  int count[int];
  int expected[$];
  stash_expect_t e;
  string label;
  line_probe_t p;
  longint first_snoop;
  mesh_quiet_knobs();
  for (int variant = 0; variant < 3; variant++)
    for (int accept = 0; accept < 2; accept++) begin
      line = fresh_line();
      writer = io_agent();
      target = other_agent(-1);
      used.delete();
      used.push_back(target);
      sharers.delete();
      for (int i = 0; i <= NUM_PTRS; i++) begin
        sharers.push_back(agent_outside(used));
        used.push_back(sharers[i]);
      end
      if (accept) sharers[NUM_PTRS] = target;
      share_line(line, sharers);
      wait_quiet();
      reader = variant == 0 ? agent_outside(used) : variant == 1 ? sharers[0] : target;
      label = $sformatf("%s arriving during the broadcast, %s", variant == 0 ? "new reader" : variant == 1 ?
                        "invalidated sharer" : "the target", accept ? "accept" : "decline");
      stash_knobs(accept);
      stash_expect(writer, line, target, accept ? partial_mask() : '1, random_line(), accept && variant != 2, e);
      e.snoops = -1;
      e.later_reads = 1;
      e.target_moves_on = 1;
      trace_on = 1;
      snoop_trace.delete();
      answer_delay = 300;
      stash_start(e);
      wait_snoops(line, e.snoops_before + 1);
      first_snoop = now;
      while (get_line(reader, line).state != LST_I && !test_over) @(negedge clk);
      key = issue(reader, REQ_READ_SHARED, line);
      wait_snoops(line, e.snoops_before + NUM_CA);
      answer_delay = 0;
      wait_done(key);
      stash_finish(e);
      trace_on = 0;
      stash_check(e, label);

      // the broadcast reached every caching agent once
      count.delete();
      p = probe_of(line);
      if (e.accept && get_line(target, line).state != LST_S)
        fail($sformatf("%s: the target ends in state %0d, expected S after forwarding", label,
                       get_line(target, line).state));
      foreach (snoop_trace[i])
        if (snoop_trace[i].line == line && snoop_trace[i].op == SNP_INV && snoop_trace[i].htxn == p.htxn &&
            snoop_trace[i].stamp < p.offer)
          count[snoop_trace[i].tgt] = count.exists(snoop_trace[i].tgt) ? count[snoop_trace[i].tgt] + 1 : 1;
      expected.delete();
      for (int a = 0; a < NUM_CA; a++) expected.push_back(a);
      check_targets({label, ", broadcast"}, count, expected);
      if (reqs[key].first_send < first_snoop - 1 || reqs[key].first_send >= p.offer)
        fail($sformatf("%s: the reader left in cycle %0d, outside the broadcast (%0d to %0d)", label,
                       reqs[key].first_send - reset_end, first_snoop - reset_end, p.offer - reset_end));

      // the reader gets the written line, from the new owner after an accept
      if (reqs[key].rdata != e.merged) fail($sformatf("%s: the reader did not get the written line", label));
      if (e.accept && (!reqs[key].rforwarded || reqs[key].rstate != LST_S))
        fail($sformatf("%s: reader forwarded %0d state %0d, expected S from the target", label,
                       reqs[key].rforwarded, reqs[key].rstate));
      if (!e.accept && (reqs[key].rforwarded || reqs[key].rstate != LST_E))
        fail($sformatf("%s: reader forwarded %0d state %0d, expected E from memory", label, reqs[key].rforwarded,
                       reqs[key].rstate));
      flow(agent_outside('{target, reader}), REQ_READ_UNIQUE, line, {label, ", later ReadUnique"});
    end
endtask

// RESET
// Stashes in every phase when the reset comes: waiting for the writer's data, for the
// target's answer, for the CompData or the CompAck. After it the slice serves the same lines
// from memory as it stands.
task automatic test_stash_reset();
  longint lines[$];
  int targets[$];
  int key, kind;
  stash_expect_t e;
  bit [31:0] value;
  string label;
  mesh_defaults();
  withhold_rate = 0;
  for (int round = 0; round < 4; round++) begin
    lines.delete();
    targets.delete();
    for (int i = 0; i < 8; i++) begin
      lines.push_back(fresh_line());
      targets.push_back(other_agent(-1));
      kind = i % 4 == 0 ? KIND_NONE : i % 4 == 1 ? KIND_DIRTY_OWNER : i % 4 == 2 ? KIND_POINTER_TARGET : KIND_COUNTED;
      stash_setup(kind, lines[i], targets[i], 1);
    end
    // STASH_EN is left clear in odd rounds, for the reset to set again
    if (round % 2) apb_write(MKH_FEATURE_CTRL, '0);
    stash_accept_rate = 700;
    stash_force_decline = 0;
    stash_answer_delay = 60;
    data_delay_max = 120;
    foreach (lines[i]) begin
      void'(issue_stash(io_agent(), lines[i], targets[i], i % 2 ? '1 : partial_mask(), random_line()));
      wait_cycles($urandom_range(12, 1));
    end
    wait_cycles($urandom_range(200, 10));
    $display("  round %0d: reset with %0d offers, %0d accepts seen", round, stash_offers, stash_accepts);
    reset_fabric();
    stash_answer_delay = 0;
    data_delay_max = 4;
    apb_read(MKH_FEATURE_CTRL, value);
    if (value !== MKH_FEATURE_CTRL_STASH_EN_MASK)
      fail($sformatf("round %0d: FEATURE_CTRL reads %h after the reset", round, value));

    // the lines again, with no entry left
    foreach (lines[i]) begin
      label = $sformatf("line %0d after the reset in round %0d", i, round);
      stash_knobs(i % 2);
      stash_expect(io_agent(), lines[i], targets[i], i % 3 ? partial_mask() : '1, random_line(), i % 2, e);
      stash_start(e);
      stash_finish(e);
      stash_check(e, label);
      stash_read_back(e, label);
    end
  end
  drain();

  // The first request after a reset is a WriteStash, sent on the first request credit. The
  // APB access has its setup phase in cycle 0 and clears STASH_EN in the second round.
  mesh_quiet_knobs();
  for (int round = 0; round < 2; round++) begin
    lines.delete();
    lines.push_back(fresh_line());
    reset_pulse(2);
    resync_model();
    ras_monitor_reset();
    if (round == 0) apb_read(MKH_FEATURE_CTRL, value);
    else apb_write(MKH_FEATURE_CTRL, '0);
    if (round == 0 && value !== MKH_FEATURE_CTRL_STASH_EN_MASK)
      fail($sformatf("FEATURE_CTRL read in cycle 0 gave %h", value));
    label = $sformatf("WriteStash on the first request credit, STASH_EN %0d", 1 - round);
    stash_knobs(1);
    stash_expect(io_agent(), lines[0], other_agent(-1), partial_mask(), random_line(), 1, e);
    if (round == 1) begin
      e.offer = 0;
      e.accept = 0;
      e.writes = 1;
      e.partial_write = 1;
      e.reads = 0;
      e.snoops = 0;
      e.kinds = 0;
    end
    stash_start(e);
    stash_finish(e, NUM_SETS + 5000);
    if (reqs[e.key].first_send - reset_end > NUM_SETS + 9)
      fail($sformatf("%s: sent in cycle %0d", label, reqs[e.key].first_send - reset_end));
    stash_check(e, label);
    stash_read_back(e, label);
    if (round == 1) apb_write(MKH_FEATURE_CTRL, MKH_FEATURE_CTRL_STASH_EN_MASK);
  end
endtask

// STREAM
// The unloaded latency runs from the WriteStash flit to the target's first CompData beat on
// the home's ports. The stream then writes whole new lines, one WriteStash offered per cycle
// while the request channel has room, and every one is accepted.
task automatic test_stash_stream();
  longint line;
  longint lines[$];
  int keys[$];
  stash_expect_t e;
  longint total, start, first_ack, last_ack, reads_before, writes_before;
  int count, acks, writer, offset, samples;
  real rate;
  mesh_quiet_knobs();
  mesh_depth = 31;
  memory.ready_rate = 1000;
  stash_knobs(1);
  data_delay_min = 0;
  data_delay_max = 0;

  total = 0;
  samples = 0;
  for (int i = 0; i < 8; i++) begin
    stash_expect(io_agent(), fresh_line(), other_agent(-1), '1, random_line(), 1, e);
    stash_start(e);
    stash_finish(e);
    stash_check(e, $sformatf("unloaded WriteStash %0d", i));
    if (probes.exists(e.line) && probes[e.line].first_data > reqs[e.key].first_send) begin
      total += probes[e.line].first_data - reqs[e.key].first_send;
      samples++;
    end
  end
  if (samples != 8) fail($sformatf("%0d of 8 unloaded WriteStashes gave the target CompData", samples));
  else perf_figure("stash_to_target_data", real'(total) / 8.0, "cycles from the WriteStash flit to the first CompData beat");

  count = NUM_SETS * NUM_WAYS / 2 < 2000 ? NUM_SETS * NUM_WAYS / 2 : 2000;
  for (int i = 0; i < count; i++) begin
    lines.push_back(fresh_line());
    probes.delete(lines[i]);
  end
  wait_quiet();
  reads_before = memory.ar_count;
  writes_before = memory.aw_count;
  start = now;
  offset = 0;
  for (int i = 0; i < count && !test_over;) begin
    writer = NUM_CA + offset % NUM_IO;
    offset++;
    if (out_total[OUT_REQ] < 4 && outstanding[writer] < 16) begin
      keys.push_back(issue_stash(writer, lines[i], (i * 7) % NUM_CA, '1, random_line()));
      i++;
    end
    @(negedge clk);
  end
  foreach (keys[i]) wait_done(keys[i]);
  wait_quiet();
  wait_memory_quiet();

  acks = 0;
  first_ack = 0;
  last_ack = 0;
  foreach (lines[i]) begin
    if (!probes.exists(lines[i]) || probes[lines[i]].answer != LST_M || probes[lines[i]].ack == 0) continue;
    acks++;
    if (first_ack == 0 || probes[lines[i]].ack < first_ack) first_ack = probes[lines[i]].ack;
    if (probes[lines[i]].ack > last_ack) last_ack = probes[lines[i]].ack;
  end
  if (acks != count) fail($sformatf("%0d of %0d streamed WriteStashes ended with an accept and a CompAck", acks, count));
  if (memory.aw_count != writes_before) fail($sformatf("the stream wrote memory %0d times", memory.aw_count - writes_before));
  if (memory.ar_count != reads_before) fail($sformatf("the stream read memory %0d times", memory.ar_count - reads_before));
  rate = acks > 0 ? real'(acks) / real'(last_ack - reqs[keys[0]].first_send + 1) : 0.0;
  $display("  stream of %0d WriteStashes from cycle %0d to the last CompAck in cycle %0d", count,
           reqs[keys[0]].first_send - reset_end, last_ack - reset_end);
  perf_figure("stash_rate", rate, "accepted stashes per cycle");
endtask

// TEST SELECTION
task automatic run_test_stash(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_stash_entry_kinds": test_stash_entry_kinds();
    "top_stash_read_error": test_stash_read_error();
    "top_stash_evict_race": test_stash_evict_race();
    "top_stash_target_writeback": test_stash_target_writeback();
    "top_stash_target_request": test_stash_target_request();
    "top_stash_set_queue": test_stash_set_queue();
    "top_stash_disable": test_stash_disable();
    "top_stash_errors": test_stash_errors();
    "top_stash_home_owned": test_stash_home_owned();
    "top_stash_broadcast": test_stash_broadcast();
    "top_stash_reset": test_stash_reset();
    "top_stash_stream": test_stash_stream();
    default: found = 1'b0;
  endcase
endtask
