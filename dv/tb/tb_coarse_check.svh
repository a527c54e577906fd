// DIRECTORY ENTRY KINDS AND PASSES, AS IN THE MODEL
localparam int ENTRY_POINTER = 1;
localparam int ENTRY_COUNTED = 2;
localparam int ENTRY_COARSE = 3;
localparam int ENTRY_OWNER = 4;

localparam int OP_VICTIM = 16;
localparam int OP_STASH_ACCEPT = 17;
localparam int OP_STASH_DECLINE = 18;
localparam int OP_FIXUP = 19;

localparam int SEEN_ERROR = 1;
localparam int SEEN_MEMORY_E = 2;
localparam int SEEN_MEMORY_S = 4;
localparam int SEEN_UPGRADE_COMP = 8;
localparam int SEEN_UPGRADE_DATA = 16;
localparam int SEEN_DBID = 32;

localparam int DIR_MISMATCH = 1 << 30;

// SNOOP JOBS
// Invalidations and forwards of one tracker for one line, from its first snoop until its
// request's reply, another job of the line, or the tracker's next line.
typedef struct {
  bit open;
  longint line;
  longint first;
  bit [255:0] targets;
  int snoops;
  int data_snoops;
  int forward;
  int last_target;
  bit out_of_order;  // an invalidation to a lower agent than the one before
  int error_key;  // atomic whose error reply left while the job was open, or -1
} dir_job_t;

dir_job_t dir_jobs[NUM_TRK];
int dir_line_job[longint];  // open job of each line, by htxn
int dir_htxn_key[NUM_TRK];  // request of each tracker from its DBIDResp
int dir_key_htxn[int];
longint dir_committed[int];  // issue cycle of each request whose lookup the model took
int dir_line_writes[longint][$];  // WritePartials and WriteStashes of each line from their DBIDResp
longint dir_ar_stamp[NUM_TRK];
longint dir_ar_line[NUM_TRK];
longint dir_fixup_line[NUM_TRK];  // SnpFwdShared of the tracker, for the fix-up pass
int dir_fixup_owner[NUM_TRK];

bit dir_check_on = 1;
bit dir_in_reset;
bit dir_inject_armed;  // a double-bit error waits for the next directory write
int overflow_mode;  // FEATURE_CTRL.OVERFLOW_MODE as last written
int overflow_mode_writes;
longint dir_apb_setup;
int dir_checks;
int dir_mismatches;
int dir_kind_checks[8];
int dir_either_checks;
int dir_open_choices;  // lookups the snoops left with several allowed entries
int dir_group_counts[2];  // coarse invalidations with one and with several set groups
int dir_freed[3];  // overflowed entries freed by Evicts, counted and coarse

// Cycle of the port values sampled at this rising edge, as the mesh stamps them. It comes
// from the time and the 2.5 ns clock, because the cycle loop counts up at this same edge.
function automatic longint port_cycle();
  return longint'($realtime / 2.5 + 0.5) - 1;
endfunction

function automatic void dir_clear();
  for (int t = 0; t < NUM_TRK; t++) begin
    dir_jobs[t].open = 0;
    dir_htxn_key[t] = -1;
    dir_ar_line[t] = -1;
    dir_fixup_line[t] = -1;
  end
  dir_line_job.delete();
  dir_line_writes.delete();
  dir_key_htxn.delete();
  dir_committed.delete();
endfunction

initial
  if ($test$plusargs("dir_check_off")) begin
    dir_check_on = 0;
    $display("directory entry check off by +dir_check_off");
  end

// MODE AND MEMORY READS
always @(posedge clk) begin
  if (rst) begin
    if (!dir_in_reset) begin
      ref_dir_mode_reset();
      ref_dir_reset();
      dir_clear();
      ref_dir_setup(GROUP_SHIFT);
    end
    dir_in_reset = 1;
    dir_inject_armed = 0;
    overflow_mode = 0;
  end else begin
    dir_in_reset = 0;
    if (s_apb_psel && !s_apb_penable) dir_apb_setup = port_cycle();
    if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr) begin
      if (s_apb_paddr == MKH_FEATURE_CTRL[APB_ADDR_W-1:0]) begin
        overflow_mode = int'(s_apb_pwdata[MKH_FEATURE_CTRL_OVERFLOW_MODE_SHIFT]);
        overflow_mode_writes++;
        ref_dir_mode_write(overflow_mode, dir_apb_setup, port_cycle());
      end
      if (s_apb_paddr == MKH_ERR_INJECT[APB_ADDR_W-1:0])
        dir_inject_armed = (s_apb_pwdata & MKH_ERR_INJECT_ARM_MASK) && (s_apb_pwdata & MKH_ERR_INJECT_DOUBLE_MASK);
    end
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) < NUM_TRK) begin
      dir_ar_stamp[int'(m_axi_arid)] = port_cycle();
      dir_ar_line[int'(m_axi_arid)] = longint'(m_axi_araddr >> OFFSET_W);
    end
  end
end

// COMMIT
function automatic void dir_commit(longint line, int op, int agent, longint sent, longint answer, int seen, int htxn,
                                   string label);
  dir_job_t job;
  int result;
  longint next_low;
  string text;
  job = '{default: 0};
  job.forward = -1;
  // A claimed job of the line has ended, so its own lookup comes first. A job that nothing
  // claims yet belongs to a request that has not completed, and this reply was queued
  // before its lookup but held back on the port, so the job stays open.
  if (dir_line_job.exists(line) && dir_line_job[line] != htxn && dir_claimed(dir_line_job[line]))
    dir_close(dir_line_job[line], answer);
  if (htxn >= 0 && dir_jobs[htxn].open && dir_jobs[htxn].line == line) begin
    job = dir_jobs[htxn];
    dir_jobs[htxn].open = 0;
    if (dir_line_job.exists(line) && dir_line_job[line] == htxn) dir_line_job.delete(line);
    if (job.first < answer) answer = job.first;
  end
  // The Comp of a write without snoops, or of a stale WriteBack, can leave after the next
  // lookup of its line.
  next_low = (op == REQ_WRITE_PARTIAL || op == REQ_WRITE_STASH) && job.snoops == 0 ||
             op == REQ_WRITE_BACK && !(seen & SEEN_DBID) ? sent : answer;
  result = ref_dir_commit(line, op, agent, sent, answer, next_low, seen, job.forward, job.targets, job.snoops,
                          job.data_snoops);
  dir_checks++;
  note(line, $sformatf("directory: %s of agent %0d, tracker %0d, sent %0d answer %0d seen %0d, %0d invalidations, forward %0d, result %h",
                       label, agent, htxn, sent - reset_end, answer - reset_end, seen, job.snoops, job.forward, result));
  if (result & DIR_MISMATCH) begin
    dir_mismatches++;
    text = $sformatf("%s of agent %0d on line %h (tracker %0d): %0d invalidations", label, agent, line, htxn,
                     job.snoops);
    if (job.forward >= 0) text = {text, $sformatf(" and a forward to agent %0d", job.forward)};
    fail($sformatf("directory entry: %s, which no entry the ports allow explains", text));
  end
  if (((result & 7) == ENTRY_COARSE || (result & 7) == ENTRY_COUNTED) && job.out_of_order && !(result & DIR_MISMATCH))
    fail($sformatf("directory entry: invalidations of the overflowed line %h (tracker %0d) are not in ascending agent order",
                   line, htxn));
  if (job.snoops > 0 && !(result & DIR_MISMATCH)) begin
    dir_kind_checks[result & 7]++;
    if (result & 8) dir_either_checks++;
    if ((result & 7) == ENTRY_COARSE) dir_group_counts[((result >> 8) & 255) > 1]++;
    sample_invalidation(op, result & 7, (result >> 8) & 255, (result >> 3) & 1);
  end
  if (result & (1 << 20)) dir_open_choices++;
  if ((result >> 16) & 3) sample_overflow((result >> 16) & 3);
  for (int kind = 1; kind <= 2; kind++)
    if ((result >> 18) & kind) begin
      sample_overflow_free(kind);
      dir_freed[kind]++;
    end
endfunction

function automatic void dir_commit_request(int key, int htxn, longint stamp, int seen);
  req_t r;
  longint answer;
  int earlier[$];
  if (!dir_check_on || !reqs.exists(key)) return;
  r = reqs[key];
  if (dir_committed.exists(key) && dir_committed[key] == r.issue_cycle) return;
  dir_committed[key] = r.issue_cycle;
  // A write completes once memory has taken it, and its Comp can leave after the reply of
  // a later request of the line, so the writes accepted ahead are taken first.
  if (dir_line_writes.exists(r.line)) begin
    for (int i = dir_line_writes[r.line].size() - 1; i >= 0; i--) begin
      int other;
      other = dir_line_writes[r.line][i];
      if (other == key || !reqs.exists(other) || dir_committed.exists(other) && dir_committed[other] ==
          reqs[other].issue_cycle)
        dir_line_writes[r.line].delete(i);
    end
    earlier = dir_line_writes[r.line].find with (reqs[item].send_cycle < r.send_cycle);
    foreach (earlier[i]) dir_commit_request(earlier[i], dir_key_htxn[earlier[i]], stamp, 0);
  end
  answer = stamp;
  if (htxn >= 0 && dir_ar_line[htxn] == r.line && dir_ar_stamp[htxn] >= r.send_cycle && dir_ar_stamp[htxn] < answer)
    answer = dir_ar_stamp[htxn];
  dir_commit(r.line, r.op, r.agent, r.send_cycle, answer, seen, htxn,
             $sformatf("%s txn %0d", request_name(r.op), r.txn));
endfunction

function automatic int dir_claim_key(int htxn);
  int key;
  key = dir_jobs[htxn].error_key >= 0 ? dir_jobs[htxn].error_key : dir_htxn_key[htxn];
  if (key < 0 || !reqs.exists(key) || reqs[key].line != dir_jobs[htxn].line) return -1;
  return key;
endfunction

function automatic bit dir_claimed(int htxn);
  int key;
  if (htxn >= NUM_TRK - 2) return 1;
  key = dir_claim_key(htxn);
  return key >= 0 && !(dir_committed.exists(key) && dir_committed[key] == reqs[key].issue_cycle);
endfunction

// A job that ends before its request's reply belongs to a victim or to a write whose
// DBIDResp named the tracker.
function automatic void dir_close(int htxn, longint stamp);
  int key;
  if (!dir_jobs[htxn].open) return;
  if (htxn >= NUM_TRK - 2) begin
    dir_commit(dir_jobs[htxn].line, OP_VICTIM, -1, 0, dir_jobs[htxn].first, 0, htxn, "victim");
    return;
  end
  key = dir_claim_key(htxn);
  if (key >= 0) begin
    dir_commit_request(key, htxn, stamp, 0);
    if (!dir_jobs[htxn].open) return;
  end
  fail($sformatf("directory entry: %0d snoops of tracker %0d for line %h that no request's reply claims",
                 dir_jobs[htxn].snoops, htxn, dir_jobs[htxn].line));
  dir_jobs[htxn].open = 0;
  if (dir_line_job.exists(dir_jobs[htxn].line) && dir_line_job[dir_jobs[htxn].line] == htxn)
    dir_line_job.delete(dir_jobs[htxn].line);
endfunction

// PORT HOOKS
function automatic void dir_snoop(msg_t m);
  int t;
  int key;
  if (!dir_check_on) return;
  t = m.htxn;
  if (m.op == SNP_STASH) begin
    key = stash_key_of(t);
    if (key >= 0 && reqs[key].line == m.line) dir_commit_request(key, t, m.stamp, 0);
    return;
  end
  if (dir_jobs[t].open && dir_jobs[t].line != m.line) dir_close(t, m.stamp);
  if (!dir_jobs[t].open) begin
    if (dir_line_job.exists(m.line) && dir_line_job[m.line] != t) dir_close(dir_line_job[m.line], m.stamp);
    dir_jobs[t] = '{default: 0};
    dir_jobs[t].open = 1;
    dir_jobs[t].line = m.line;
    dir_jobs[t].first = m.stamp;
    dir_jobs[t].forward = -1;
    dir_jobs[t].error_key = -1;
    dir_line_job[m.line] = t;
    dir_fixup_line[t] = -1;
  end
  if (m.op == SNP_INV || m.op == SNP_INV_DATA) begin
    if (dir_jobs[t].snoops > 0 && m.tgt <= dir_jobs[t].last_target) dir_jobs[t].out_of_order = 1;
    dir_jobs[t].last_target = m.tgt;
    dir_jobs[t].targets[m.tgt] = 1'b1;
    dir_jobs[t].snoops++;
    if (m.op == SNP_INV_DATA) dir_jobs[t].data_snoops++;
    return;
  end
  dir_jobs[t].forward = m.tgt;
  if (m.op == SNP_FWD_SHARED) begin
    dir_fixup_line[t] = m.line;
    dir_fixup_owner[t] = m.tgt;
  end
  key = req_key(m.fwd_id, m.fwd_txn);
  if (reqs.exists(key) && reqs[key].line == m.line && reqs[key].phase == RQ_SENT)
    dir_commit_request(key, t, m.stamp, 0);
endfunction

function automatic void dir_response(msg_t m);
  int key;
  req_t r;
  if (!dir_check_on) return;
  key = waiting_request(m);
  if (key < 0) return;
  r = reqs[key];
  case (m.op)
    RSPO_COMP: begin
      if (m.status == STS_REQ_ERR || r.expect_error) return;
      case (r.op)
        REQ_EVICT: begin
          ref_dir_evict_comp(r.line, r.agent, m.stamp);
          note(r.line, $sformatf("directory: Comp of the Evict of agent %0d on the port", r.agent));
        end
        REQ_UPGRADE: dir_commit_request(key, m.htxn, m.stamp, SEEN_UPGRADE_COMP);
        REQ_WRITE_BACK: dir_commit_request(key, -1, m.stamp, 0);
        REQ_WRITE_PARTIAL, REQ_WRITE_STASH:
        dir_commit_request(key, dir_key_htxn.exists(key) ? dir_key_htxn[key] : -1, m.stamp, 0);
        default: ;
      endcase
    end
    RSPO_DBID: begin
      note(r.line, $sformatf("directory: DBIDResp to agent %0d txn %0d names tracker %0d", r.agent, r.txn, m.htxn));
      dir_htxn_key[m.htxn] = key;
      dir_key_htxn[key] = m.htxn;
      if (r.op == REQ_WRITE_PARTIAL || r.op == REQ_WRITE_STASH) dir_line_writes[r.line].push_back(key);
    end
    RSPO_COMP_DBID: if (r.op == REQ_WRITE_BACK) dir_commit_request(key, -1, m.stamp, SEEN_DBID);
    default: ;
  endcase
endfunction

function automatic void dir_data(msg_t m);
  int key;
  req_t r;
  int seen;
  if (!dir_check_on) return;
  key = waiting_request(m);
  if (key < 0) return;
  r = reqs[key];
  if (is_atomic(r.op)) begin
    // An atomic on a resident line looks nothing up, and its reply can follow a recall.
    // The error reply of a failed fill may leave while snoops of its lookup are still to
    // go, so the job stays open until the line's next job or the tracker's next line.
    if (dir_jobs[m.htxn].open && dir_jobs[m.htxn].line == r.line) begin
      if (m.status == STS_DATA_ERR) dir_jobs[m.htxn].error_key = key;
      else dir_commit_request(key, m.htxn, m.stamp, 0);
    end
    return;
  end
  if (m.beat != 0 || (r.op != REQ_READ_SHARED && r.op != REQ_READ_UNIQUE && r.op != REQ_UPGRADE)) return;
  if (m.status == STS_DATA_ERR) seen = SEEN_ERROR;
  else if (r.op == REQ_READ_SHARED) seen = m.state == LST_S ? SEEN_MEMORY_S : SEEN_MEMORY_E;
  else seen = 0;
  if (r.op == REQ_UPGRADE) seen |= SEEN_UPGRADE_DATA;
  dir_commit_request(key, m.htxn, m.stamp, seen);
endfunction

function automatic void dir_request_sent(msg_t m);
  int key;
  // An uncorrectable error makes an entry read as invalid, which the ports do not show.
  if (dir_inject_armed && dir_check_on) begin
    dir_check_on = 0;
    $display("directory entry check off from cycle %0d: traffic with a double-bit error armed", now - reset_end);
  end
  if (!dir_check_on || m.op != REQ_EVICT) return;
  key = req_key(m.src, m.txn);
  if (reqs.exists(key) && !reqs[key].expect_error) begin
    ref_dir_evict_sent(m.line, m.src, m.stamp);
    note(m.line, $sformatf("directory: Evict of agent %0d on the port", m.src));
  end
endfunction

// The owner of a SnpFwdShared answered from its write-back buffer, so a pass removes it.
function automatic void dir_answer_sent(msg_t m);
  if (!dir_check_on || m.op != DATI_SNP_RESP || m.beat != 1 || !m.evicting) return;
  if (dir_fixup_line[m.htxn] < 0 || dir_fixup_owner[m.htxn] != m.src) return;
  dir_commit(dir_fixup_line[m.htxn], OP_FIXUP, m.src, now, now, 0, -1, "fix-up pass");
  dir_fixup_line[m.htxn] = -1;
endfunction

function automatic void dir_stash_answer(longint line, int target, bit accept);
  if (!dir_check_on) return;
  dir_commit(line, accept ? OP_STASH_ACCEPT : OP_STASH_DECLINE, target, now, now, 0, -1, "stash answer");
endfunction

// END OF TEST
function automatic void dir_end_check();
  for (int t = 0; t < NUM_TRK; t++) dir_close(t, now);
  $display("directory entry checks %0d, %0d failed: invalidations of pointer %0d counted %0d coarse %0d owner %0d entries, %0d of either kind, %0d lookups left open by the order",
           dir_checks, dir_mismatches, dir_kind_checks[ENTRY_POINTER], dir_kind_checks[ENTRY_COUNTED], dir_kind_checks[ENTRY_COARSE],
           dir_kind_checks[ENTRY_OWNER], dir_either_checks, dir_open_choices);
  $display("overflows to counted %0d coarse %0d either %0d, overflow mode writes %0d, entry sets cut short %0d",
           ref_dir_stat(0), ref_dir_stat(1), ref_dir_stat(2), overflow_mode_writes, ref_dir_stat(3) + ref_dir_stat(4));
  $display("coarse invalidations with one set group %0d, with several %0d; overflowed entries freed by Evicts: counted %0d coarse %0d",
           dir_group_counts[0], dir_group_counts[1], dir_freed[1], dir_freed[2]);
  if (!dir_check_on) $display("directory entry check was off for part of the test");
endfunction
