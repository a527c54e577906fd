// ERRORS
int max_errors;
int test_over;

function automatic void fail(string text);
  /*verilator no_inline_task*/
  errors++;
  $display("ERROR cycle %0d: %s", now - reset_end, text);
  if (errors >= max_errors && !test_over) end_test();
endfunction

function automatic void end_test();
  /*verilator no_inline_task*/
  int total;
  test_over = 1;
  total = errors + memory.errors;
`ifndef GATE_LEVEL
  total += dut.rready_check.errors;
`endif
  if (total == 0) begin
    $display("TEST %s PASSED", test_name);
    $finish;
  end else begin
    $display("TEST %s FAILED (%0d errors)", test_name, total);
    $fatal(1, "test %s failed", test_name);
  end
endfunction

// RESET TIMING OF THE INPUT CREDITS
function automatic void check_credit_timing(int channel, longint cycle);
  longint k;
  longint relative;
  k = tb_credit_pulses[channel];
  relative = cycle - reset_end;
  if (k >= 8) return;
  if (channel == OUT_REQ) begin
    if (relative < NUM_SETS) fail($sformatf("request credit in cycle %0d, before the sweep ends", relative));
    if (k == 0 && relative > NUM_SETS + 8)
      fail($sformatf("first request credit in cycle %0d, expected by cycle %0d", relative, NUM_SETS + 8));
  end else if (relative != k) begin
    fail($sformatf("initial credit %0d of input channel %0d in cycle %0d, expected in cycle %0d", k, channel,
                   relative, k));
  end
endfunction

// SNOOP AND RESPONSE MONITORS
int line_snoops[longint];  // snoops per line since the last clear
int snoop_type_count[longint];  // bit mask of snoop types per line
int qos_pending[NUM_AGENTS_TB*2];
int high_in_row;
int last_granted[2];
int qos_checks;
longint last_retry_stamp;
int qos_low_weight = QOS_LOW_WEIGHT_RESET;  // LOW_WEIGHT as last written

function automatic void monitor_snoop(msg_t m);
  snoop_fields(m);
  first_snp_stamp = first_snp_stamp == 0 ? m.stamp : first_snp_stamp;
  if (trace_on) snoop_trace.push_back(m);
  htxn_snoops[m.htxn].push_back(m);
  if (htxn_snoops[m.htxn].size() > NUM_CA + 8) void'(htxn_snoops[m.htxn].pop_front());
  if (m.op == SNP_STASH) stash_port_offer(m);
  line_snoops[m.line] = line_snoops.exists(m.line) ? line_snoops[m.line] + 1 : 1;
  snoop_type_count[m.line] = (snoop_type_count.exists(m.line) ? snoop_type_count[m.line] : 0) | (1 << m.op);
  dir_snoop(m);
endfunction

// Grants are checked in the order RetryAcks and CreditGrants leave the response port. The
// last GRANT_SKEW RetryAcks ahead of a grant may not have been counted when the grant was
// decided, so the grant is also accepted as if any of them came after it.
msg_t admission_log[$];
int show_admission;
int recent[$];
int granted_once[2];
localparam int GRANT_SKEW = 4;  // admission messages a RetryAck may precede a grant by, uncounted

function automatic void monitor_response(msg_t m);
  string problem;
  if (trace_on) rsp_trace.push_back(m);
  response_fields(m);
  amo_port_response(m);
  stash_port_response(m);
  dir_response(m);
  if (m.op == RSPO_RETRY || m.op == RSPO_GRANT) begin
    if (show_admission)
      $display("  admission cycle %0d: %s agent %0d class %0d", m.stamp - reset_end, m.op == RSPO_RETRY ? "RetryAck" :
               "CreditGrant", m.tgt, m.qos);
    admission_log.push_back(m);
    if (admission_log.size() > 12) void'(admission_log.pop_front());
  end
  if (m.op == RSPO_RETRY) begin
    qos_pending[2*m.tgt+m.qos]++;
    last_retry_stamp = m.stamp;
  end
  if (m.op != RSPO_GRANT) return;

  if (m.qos > 1 || qos_pending[2*m.tgt+m.qos] == 0) begin
    fail($sformatf("CreditGrant class %0d to agent %0d, which has no pending retry", m.qos, m.tgt));
    return;
  end
  problem = grant_problem(m);
  if (problem != "") begin
    recent.delete();
    foreach (admission_log[i])
      if (admission_log[i].op == RSPO_RETRY && i + GRANT_SKEW >= admission_log.size())
        recent.push_back(2 * admission_log[i].tgt + admission_log[i].qos);
    for (int subset = 1; subset < (1 << recent.size()) && problem != ""; subset++) begin
      foreach (recent[i]) if ((subset >> i) & 1) qos_pending[recent[i]]--;
      if (qos_pending[2*m.tgt+m.qos] > 0 && grant_problem(m) == "") problem = "";
      foreach (recent[i]) if ((subset >> i) & 1) qos_pending[recent[i]]++;
    end
  end
  if (problem != "") begin
    fail($sformatf("CreditGrant in cycle %0d: %s", m.stamp - reset_end, problem));
    foreach (admission_log[i])
      $display("  earlier: op %0d agent %0d class %0d cycle %0d", admission_log[i].op, admission_log[i].tgt,
               admission_log[i].qos, admission_log[i].stamp - reset_end);
  end
  granted_once[m.qos] = 1;

  // the streak counts every high grant since the last low grant
  if (m.qos == QOS_HIGH) high_in_row++;
  else high_in_row = 0;
  last_granted[m.qos] = m.tgt;
  qos_pending[2*m.tgt+m.qos]--;
  qos_checks++;
endfunction

function automatic int class_pending(int qos);
  int total;
  total = 0;
  for (int a = 0; a < NUM_AGENTS_TB; a++) total += qos_pending[2*a+qos];
  return total;
endfunction

function automatic string grant_problem(msg_t m);
  int expected;
  int second;
  // The count of high grants in a row may be off by one, because the mirror sees a low
  // RetryAck up to GRANT_SKEW messages after admission counted it.
  if (m.qos == QOS_HIGH && class_pending(QOS_LOW) > 0 && high_in_row >= qos_low_weight + 1)
    return $sformatf("high grant to agent %0d is the %0d-th in a row while a low retry waits", m.tgt,
                     high_in_row + 1);
  if (m.qos == QOS_LOW && class_pending(QOS_HIGH) > 0 && high_in_row < qos_low_weight - 1)
    return $sformatf("low grant to agent %0d after %0d high grants while %0d high retries wait", m.tgt, high_in_row,
                     class_pending(QOS_HIGH));
  // the round-robin pointer starts nowhere in particular
  if (!granted_once[m.qos]) return "";

  // Two grants decided in one cycle may leave in either order, so the second candidate in
  // round-robin order is accepted too.
  expected = -1;
  second = -1;
  for (int i = 1; i <= NUM_AGENTS_TB && second < 0; i++)
    if (qos_pending[2*((last_granted[m.qos]+i)%NUM_AGENTS_TB)+m.qos] > 0) begin
      if (expected < 0) expected = (last_granted[m.qos] + i) % NUM_AGENTS_TB;
      else second = (last_granted[m.qos] + i) % NUM_AGENTS_TB;
    end
  if (expected != m.tgt && second != m.tgt)
    return $sformatf("class %0d grant went to agent %0d, round robin after agent %0d gives agent %0d", m.qos, m.tgt,
                     last_granted[m.qos], expected);
  return "";
endfunction

function automatic void monitor_data(msg_t m);
  data_fields(m);
  stash_port_data(m);
  dir_data(m);
endfunction

// STASH MONITORS
// The WriteStash that a tracker serves is known from its DBIDResp on the port. It is
// forgotten once the stash has ended (the target's CompAck has left, or the memory write
// after a decline or a failed merge read has been taken), when the tracker sends another
// request its DBIDResp, or when it sends CompData to a request sent after that DBIDResp.
msg_t htxn_snoops[NUM_TRK][$];  // recent snoops per tracker
longint stash_writer_stamp[int];  // cycle of the WriteStash's DBIDResp by htxn
int stash_aw_keys[$];  // WriteStash key of each memory write whose data has not been paired, or -1
bit [63:0] stash_w_masks[$];  // WSTRB of each memory write's data not yet paired with its AW
bit [63:0] stash_w_mask;
int stash_w_beat;

function automatic void stash_port_reset();
  stash_writer_stamp.delete();
  for (int i = 0; i < NUM_TRK; i++) begin
    htxn_snoops[i].delete();
    htxn_dirty[i] = 0;
  end
  stash_aw_keys.delete();
  stash_w_masks.delete();
  stash_w_beat = 0;
  stash_w_mask = '0;
endfunction

function automatic int stash_key_of(int htxn);
  if (!stash_writer.exists(htxn) || !reqs.exists(stash_writer[htxn])) return -1;
  return stash_writer[htxn];
endfunction

// Entry kind at the lookup, from the invalidations that the tracker sent since the request left
function automatic int stash_entry_kind(int key);
  req_t r;
  int invalidations;
  int target_snooped;
  int owner;
  r = reqs[key];
  invalidations = 0;
  target_snooped = 0;
  owner = -1;
  foreach (htxn_snoops[r.rhtxn][i]) begin
    if (htxn_snoops[r.rhtxn][i].stamp < r.send_cycle || htxn_snoops[r.rhtxn][i].line != r.line) continue;
    if (htxn_snoops[r.rhtxn][i].op == SNP_INV_DATA) owner = htxn_snoops[r.rhtxn][i].tgt;
    if (htxn_snoops[r.rhtxn][i].op == SNP_INV) invalidations++;
    if (htxn_snoops[r.rhtxn][i].op != SNP_STASH && htxn_snoops[r.rhtxn][i].tgt == r.stash_tgt) target_snooped = 1;
  end
  if (owner >= 0) begin
    if (owner == r.stash_tgt) return STASH_ENTRY_TARGET_OWNER;
    return htxn_dirty[r.rhtxn] > r.send_cycle ? STASH_ENTRY_OWNER_DIRTY : STASH_ENTRY_OWNER_CLEAN;
  end
  if (invalidations >= NUM_CA) return STASH_ENTRY_COUNTED;
  if (invalidations > 0) return target_snooped ? STASH_ENTRY_SHARED_TARGET : STASH_ENTRY_SHARED_OTHER;
  return STASH_ENTRY_NONE;
endfunction

function automatic void stash_port_offer(msg_t m);
  int key;
  string message;
  key = stash_key_of(m.htxn);
  message = $sformatf("SnpStash to agent %0d line %h htxn %0d", m.tgt, m.line, m.htxn);
  if (key < 0 || reqs[key].op != REQ_WRITE_STASH) begin
    fail($sformatf("%s, which serves no WriteStash", message));
    return;
  end
  if (reqs[key].line != m.line) fail($sformatf("%s: the tracker's WriteStash is for line %h", message, reqs[key].line));
  if (reqs[key].stash_tgt != m.tgt)
    fail($sformatf("%s: the WriteStash of agent %0d names agent %0d", message, reqs[key].agent, reqs[key].stash_tgt));
  if (reqs[key].stash_seen) fail($sformatf("%s: a second offer for one WriteStash", message));
  if (reqs[key].stash_disabled && reqs[key].stash_epoch == stash_enable_writes)
    fail($sformatf("%s: STASH_EN was clear when the WriteStash left", message));
  if (reqs[key].stash_read_error) fail($sformatf("%s after the merge read failed", message));
  foreach (data_wait[i])
    if (data_wait[i] == key) fail($sformatf("%s before the WriteStash data was sent", message));
  if (answers_open(m.htxn) > 0)
    fail($sformatf("%s while %0d of its invalidations are unanswered", message, answers_open(m.htxn)));
  reqs[key].stash_seen = 1;
  reqs[key].stash_htxn = m.htxn;
  if (reqs[key].stash_entry < 0) reqs[key].stash_entry = stash_entry_kind(key);
  if (ref_stash_offer(m.line, m.tgt) != 0) fail($sformatf("%s: the model disagrees with the offer", message));
endfunction

function automatic void stash_port_response(msg_t m);
  int key;
  key = waiting_request(m);
  if (m.op == RSPO_DBID || m.op == RSPO_COMP_DBID) begin
    if (key >= 0 && reqs[key].op == REQ_WRITE_STASH && !reqs[key].expect_error) begin
      stash_writer[m.htxn] = key;
      stash_writer_stamp[m.htxn] = m.stamp;
    end else stash_writer.delete(m.htxn);
  end
  if (m.op == RSPO_COMP && key >= 0 && reqs[key].op == REQ_WRITE_STASH && m.status == STS_OK) begin
    if (reqs[key].stash_entry < 0) reqs[key].stash_entry = stash_entry_kind(key);
    // Admission samples STASH_EN when it takes the request, which the port does not show,
    // so a write of the bit after the request left allows service as a WritePartial.
    if (stash_enable_writes != reqs[key].stash_epoch) reqs[key].stash_disabled = 1;
    // an offer seen first had the same check, and its own answer may be queued now
    if (!reqs[key].stash_seen && answers_open(reqs[key].rhtxn) > 0)
      fail($sformatf("response channel, Comp of WriteStash to agent %0d txn %0d with %0d invalidations unanswered",
                     m.tgt, m.txn, answers_open(reqs[key].rhtxn)));
  end
endfunction

// Home CompData of another request shows that its tracker serves no stash now. CompData M
// goes only to the target of an accepted stash, or to a recall for ReadUnique or Upgrade.
function automatic void stash_port_data(msg_t m);
  int key;
  string message;
  key = waiting_request(m);
  if (key >= 0 && reqs[key].op == OP_STASH_FILL) begin
    message = $sformatf("data channel, stash CompData beat %0d to agent %0d txn %0d", m.beat, m.tgt, m.txn);
    field_value(message, "htxn", m.htxn, reqs[key].stash_htxn);
    field_value(message, "state", m.state, LST_M);
    field_value(message, "status", m.status, STS_OK);
    field_value(message, "be", m.be, ALL_BYTES);
    return;
  end
  // A tracker can be given its next request, and send that DBIDResp, a cycle before the
  // CompData of its last ReadOnce is on the port. Only CompData of a request sent after the
  // DBIDResp shows that the stash is over.
  if (m.beat == 0 && !(key >= 0 && stash_writer.exists(m.htxn) && reqs[key].send_cycle < stash_writer_stamp[m.htxn]))
    stash_writer.delete(m.htxn);
  if (m.state == LST_M && !(key >= 0 && (reqs[key].op == REQ_READ_UNIQUE || reqs[key].op == REQ_UPGRADE)))
    fail($sformatf("data channel, CompData M to agent %0d txn %0d, which accepted no stash", m.tgt, m.txn));
endfunction

// memory reads and writes of the tracker that serves a WriteStash
always @(posedge clk) begin
  int key;
  if (rst) begin
    stash_enabled = STASH_EN_RESET;
  end else begin
    if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr &&
        s_apb_paddr == MKH_FEATURE_CTRL[APB_ADDR_W-1:0]) begin
      stash_enabled = s_apb_pwdata[0];
      stash_enable_writes++;
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) begin
      key = stash_key_of(int'(m_axi_rid));
      if (key >= 0 && reqs[key].op == REQ_WRITE_STASH && !reqs[key].got_comp) reqs[key].stash_read_error = 1;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      key = stash_key_of(int'(m_axi_awid));
      if (key >= 0 && (reqs[key].op != REQ_WRITE_STASH || longint'(m_axi_awaddr >> OFFSET_W) != reqs[key].line))
        key = -1;
      if (key >= 0) begin
        reqs[key].stash_writes++;
        if (reqs[key].stash_outcome == STASH_ACCEPTED)
          fail($sformatf("memory write of line %h after agent %0d accepted its stash", reqs[key].line,
                         reqs[key].stash_tgt));
        if (reqs[key].stash_outcome == STASH_DECLINED || (reqs[key].stash_read_error && !reqs[key].stash_seen))
          stash_writer.delete(int'(m_axi_awid));
      end
      stash_aw_keys.push_back(key);
    end
    // write data goes in AW order, and may come ahead of its AW
    if (m_axi_wvalid && m_axi_wready) begin
      stash_w_mask[32*stash_w_beat+:32] = m_axi_wstrb;
      stash_w_beat = 1 - stash_w_beat;
      if (m_axi_wlast) begin
        stash_w_beat = 0;
        stash_w_masks.push_back(stash_w_mask);
      end
    end
    while (stash_aw_keys.size() > 0 && stash_w_masks.size() > 0) begin
      key = stash_aw_keys.pop_front();
      if (key >= 0 && reqs.exists(key)) reqs[key].stash_wstrb = stash_w_masks[0];
      void'(stash_w_masks.pop_front());
    end
  end
end

// FIELD VALUES
// The request is looked up on the port, before the agent takes the message. A message with
// no request waiting is left to the agent's own check.
function automatic string snoop_name(int op);
  case (op)
    SNP_INV: return "SnpInv";
    SNP_INV_DATA: return "SnpInvData";
    SNP_FWD_SHARED: return "SnpFwdShared";
    SNP_FWD_UNIQUE: return "SnpFwdUnique";
    SNP_FWD_ONCE: return "SnpFwdOnce";
    SNP_STASH: return "SnpStash";
    default: return $sformatf("snoop type %0d", op);
  endcase
endfunction

function automatic string request_name(int op);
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
    REQ_WRITE_STASH: return "WriteStash";
    OP_STASH_FILL: return "stash fill";
    default: return $sformatf("request opcode %0d", op);
  endcase
endfunction

function automatic string response_name(int op);
  case (op)
    RSPO_COMP: return "Comp";
    RSPO_DBID: return "DBIDResp";
    RSPO_COMP_DBID: return "CompDBIDResp";
    RSPO_RETRY: return "RetryAck";
    RSPO_GRANT: return "CreditGrant";
    default: return $sformatf("response opcode %0d", op);
  endcase
endfunction

function automatic void field_value(string message, string field, longint seen, longint expected);
  if (seen != expected) fail($sformatf("%s: %s is %0h, expected %0h", message, field, seen, expected));
endfunction

function automatic int waiting_request(msg_t m);
  int key;
  key = req_key(m.tgt, m.txn);
  if (!reqs.exists(key) || reqs[key].phase != RQ_SENT) return -1;
  return key;
endfunction

function automatic void snoop_fields(msg_t m);
  string message;
  if (m.op != SNP_INV && m.op != SNP_INV_DATA && m.op != SNP_STASH) return;
  message = $sformatf("snoop channel, %s to agent %0d line %h", snoop_name(m.op), m.tgt, m.line);
  field_value(message, "fwd_id", m.fwd_id, 0);
  field_value(message, "fwd_txn", m.fwd_txn, 0);
endfunction

function automatic void response_fields(msg_t m);
  string message;
  int key;
  key = waiting_request(m);
  message = $sformatf("response channel, %s to agent %0d txn %0d", response_name(m.op), m.tgt, m.txn);
  case (m.op)
    RSPO_COMP: begin
      if (m.status == STS_REQ_ERR) message = {message, " (request error)"};
      else if (key >= 0) message = {message, " of ", request_name(reqs[key].op)};
      if (m.status == STS_REQ_ERR || (key >= 0 && reqs[key].op != REQ_UPGRADE)) begin
        field_value(message, "htxn", m.htxn, 0);
        field_value(message, "state", m.state, LST_I);
      end
    end
    RSPO_DBID, RSPO_COMP_DBID: begin
      field_value(message, "state", m.state, LST_I);
      field_value(message, "status", m.status, STS_OK);
    end
    RSPO_RETRY: begin
      field_value(message, "htxn", m.htxn, 0);
      field_value(message, "state", m.state, 0);
      field_value(message, "status", m.status, 0);
    end
    RSPO_GRANT: begin
      field_value(message, "txn", m.txn, 0);
      field_value(message, "htxn", m.htxn, 0);
      field_value(message, "state", m.state, 0);
      field_value(message, "status", m.status, 0);
    end
    default: ;
  endcase
endfunction

function automatic void data_fields(msg_t m);
  string message;
  int key;
  int offset;
  bit [31:0] lane_be;
  key = waiting_request(m);
  if (key < 0 || m.status != STS_DATA_ERR) return;
  message = $sformatf("data channel, CompData beat %0d with STS_DATA_ERR to agent %0d txn %0d of %s", m.beat, m.tgt,
                      m.txn, request_name(reqs[key].op));
  if (is_atomic(reqs[key].op)) begin
    offset = int'(reqs[key].addr % 32);
    lane_be = '0;
    for (int b = 0; b < amo_bytes(reqs[key].amo_size); b++) lane_be[offset+b] = 1'b1;
    field_value(message, "be", m.be, lane_be);
  end else begin
    field_value(message, "state", m.state, LST_I);
  end
  if (m.data != '0) fail($sformatf("%s: data is %h, expected 0", message, m.data));
endfunction

function automatic void clear_monitors();
  line_snoops.delete();
  snoop_type_count.delete();
  snoop_trace.delete();
  rsp_trace.delete();
  for (int i = 0; i < NUM_AGENTS_TB * 2; i++) qos_pending[i] = 0;
  high_in_row = 0;
  granted_once[0] = 0;
  granted_once[1] = 0;
  last_granted[0] = NUM_AGENTS_TB - 1;
  last_granted[1] = NUM_AGENTS_TB - 1;
endfunction

function automatic int snoops_of(longint line);
  return line_snoops.exists(line) ? line_snoops[line] : 0;
endfunction

// BOUNDS OF THE SPECIFICATION
// Assumptions the testbench keeps, in cycles
function automatic longint bound_ts();
  return delay_max[IN_SNP] + delay_max[IN_RSP] + send_delay_max[OUT_RSP] + answer_delay + stash_answer_delay +
      4 * NUM_AGENTS_TB + 64;
endfunction

function automatic longint bound_ta();
  return delay_max[IN_DAT] + delay_max[IN_FWD] + delay_max[IN_RSP] + send_delay_max[OUT_RSP] +
      send_delay_max[OUT_DAT] + data_delay_max + beat_gap_max + 4 * NUM_AGENTS_TB + 64;
endfunction

function automatic longint bound_ti();
  return DATA_IDLE_EVERY;
endfunction

function automatic longint bound_x();
  longint tc, tm, tr, tw, p, o, b, s, m;
  tc = mesh_tc();
  tm = memory.ready_wait_max + 1;
  tr = (memory.random_latency ? memory.read_latency_max : memory.read_latency) + 4 * MAX_RD + 16;
  tw = memory.b_delay_max + 2 * NUM_TRK + 4;
  p = 2 * NUM_TRK + 8;
  o = 3 * NUM_TRK * tc;
  b = 2 * NUM_TRK * NUM_CA * tc;
  s = b + bound_ts();
  m = NUM_TRK * (3 * tm + tr + tw + 2 * bound_ti());
  // a WriteStash adds its offer's turn, answer, CompData and CompAck
  return 3 * p + 2 * s + 3 * m + 2 * o + 2 * bound_ta() + 2 * NUM_TRK;
endfunction

function automatic longint bound_victim_wait();
  return ((NUM_TRK - 1 + 1) / 2) * (bound_x() + 2 * NUM_TRK + 8);
endfunction

// one head of a held set's queue, from becoming the head to its accepted lookup
function automatic longint bound_queue_head();
  return 2 * bound_x() + bound_victim_wait() + 4 * (2 * NUM_TRK + 8) + NUM_TRK;
endfunction

function automatic longint bound_request(int retries);
  longint x, y, p, o, c, g, na, h;
  x = bound_x();
  p = 2 * NUM_TRK + 8;
  o = 3 * NUM_TRK * mesh_tc();
  y = bound_victim_wait();
  h = (NUM_TRK - 2) * bound_queue_head();  // wait in a held set's queue
  h = h + (NUM_TRK - 2) * (y + x + bound_ta() + 4 * p + NUM_TRK);  // an atomic's fill waiting for a line
  na = NUM_AGENTS_TB;
  c = (na < NUM_TRK - 2 ? na : NUM_TRK - 2) + 1;
  g = retries > 0 ? (qos_low_weight > 1 ? qos_low_weight + 1 : 2) * retries * na * (x + y + o) : 0;
  return g + (c + 1) * (x + y + h + p);
endfunction

function automatic longint bound_evict();
  return 8 * (2 * NUM_TRK + 8) + 9 * 3 * NUM_TRK * mesh_tc();
endfunction

// retry to grant of the j-th pending high-class retry of an agent
function automatic longint bound_grant_high(int rank);
  longint x, y, p, o;
  x = bound_x();
  p = 2 * NUM_TRK + 8;
  o = 3 * NUM_TRK * mesh_tc();
  y = ((NUM_TRK - 2 + 1) / 2) * (x + p);
  return 2 * rank * NUM_AGENTS_TB * (x + y + o);
endfunction

// START to DONE at the stated worst case, as the bounds tests compute it
function automatic longint bound_flush();
  return flush_bound_stated();
endfunction

// WATCHDOGS
longint watchdog_limit;  // cycles a test may run
longint progress_limit;  // cycles without any completion while requests are open
longint last_progress;
int last_done_count;

always @(posedge clk) begin
  if (!rst && !test_over) begin
    if (watchdog_limit > 0 && now - reset_end > watchdog_limit) begin
      fail($sformatf("test ran past its limit of %0d cycles, %0d requests open", watchdog_limit, open_requests()));
      end_test();
    end
    if (requests_done != last_done_count || open_requests_fast() == 0) begin
      last_done_count = requests_done;
      last_progress = now;
    end else if (now - last_progress > progress_limit) begin
      fail($sformatf("no request completed in %0d cycles, %0d requests open", progress_limit, open_requests()));
      report_open(10);
      end_test();
    end
    if (now % 1024 == 0) check_request_bounds();
  end
end

function automatic int open_requests_fast();
  return requests_issued - requests_done;
endfunction

function automatic void check_request_bounds();
  longint limit;
  foreach (open_reqs[key]) begin
    if (reqs[key].phase == RQ_DONE || reqs[key].first_send == 0) continue;
    limit = reqs[key].op == REQ_EVICT ? bound_evict() : bound_request(reqs[key].retries);
    limit += flush_allowance(reqs[key].first_send, reqs[key].op == REQ_EVICT);
    if (now - reqs[key].first_send > limit) begin
      fail($sformatf("request %0d of agent %0d txn %0d line %h open for %0d cycles, bound %0d", reqs[key].op,
                     reqs[key].agent, reqs[key].txn, reqs[key].line, now - reqs[key].first_send, limit));
      reqs[key].first_send = now;
    end
  end
endfunction

function automatic void report_open(int count);
  int shown;
  shown = 0;
  foreach (reqs[key]) begin
    if (reqs[key].phase == RQ_DONE || shown >= count) continue;
    $display("  open: agent %0d txn %0d op %0d line %h phase %0d sent in cycle %0d retries %0d beats %0d", reqs[key].agent,
             reqs[key].txn, reqs[key].op, reqs[key].line, reqs[key].phase, reqs[key].first_send - reset_end,
             reqs[key].retries, reqs[key].beats);
    shown++;
  end
endfunction

// PORT ASSERTIONS
a_reset_quiet :
assert property (@(posedge clk) rst && $past(rst) |-> !m_snp_valid && !m_rsp_valid && !m_dat_valid && !s_req_credit &&
                 !s_rsp_credit && !s_dat_credit && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                 !m_axi_rready && !m_axi_bready && !s_apb_pready && !s_apb_pslverr && !irq)
else
  fail($sformatf("an output is active in reset: valid %b%b%b credit %b%b%b axi %b%b%b%b%b apb %b%b irq %b", m_snp_valid,
                 m_rsp_valid, m_dat_valid, s_req_credit, s_rsp_credit, s_dat_credit, m_axi_arvalid, m_axi_awvalid,
                 m_axi_wvalid, m_axi_rready, m_axi_bready, s_apb_pready, s_apb_pslverr, irq));

a_known :
assert property (@(posedge clk) disable iff (rst) !$isunknown(
    {m_snp_valid, m_rsp_valid, m_dat_valid, s_req_credit, s_rsp_credit, s_dat_credit, m_axi_arvalid, m_axi_awvalid,
     m_axi_wvalid, m_axi_rready, m_axi_bready, s_apb_pready, irq}
))
else fail("a control output is unknown");

a_snp_known :
assert property (@(posedge clk) disable iff (rst) m_snp_valid |-> !$isunknown(m_snp_flit))
else fail("a valid snoop flit has unknown bits");

a_rsp_known :
assert property (@(posedge clk) disable iff (rst) m_rsp_valid |-> !$isunknown(m_rsp_flit))
else fail("a valid response flit has unknown bits");

a_dat_known :
assert property (@(posedge clk) disable iff (rst) m_dat_valid |-> !$isunknown(m_dat_flit))
else fail("a valid data flit has unknown bits");

a_apb_one_wait :
assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_pready)
else fail("PREADY low in two access cycles");

a_axi_ar_held :
assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
    {m_axi_arid, m_axi_araddr}
))
else fail("AR changed before ARREADY");

a_axi_aw_held :
assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
    {m_axi_awid, m_axi_awaddr}
))
else fail("AW changed before AWREADY");

a_axi_w_held :
assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
    {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
))
else fail("W changed before WREADY");
