// COVER POINTS
localparam int HOW_MEMORY = 0;  // CompData from the home
localparam int HOW_FORWARD = 1;  // CompData from the owner
localparam int HOW_COMP = 2;
localparam int HOW_COMP_DBID = 3;
localparam int HOW_REQ_ERR = 4;
localparam int HOW_DATA_ERR = 5;
localparam int HOW_DBID_COMP = 6;  // DBIDResp, then Comp

covergroup cg_request with function sample (int op, int how, int retried, int qos, int snooped);
  cp_op: coverpoint op {
    bins read_shared = {REQ_READ_SHARED};
    bins read_unique = {REQ_READ_UNIQUE};
    bins upgrade = {REQ_UPGRADE};
    bins write_back = {REQ_WRITE_BACK};
    bins evict = {REQ_EVICT};
    bins read_once = {REQ_READ_ONCE};
    bins write_partial = {REQ_WRITE_PARTIAL};
    bins atomic_alu = {REQ_ATOMIC_ALU};
    bins atomic_cas = {REQ_ATOMIC_CAS};
  }
  cp_how: coverpoint how {
    bins memory = {HOW_MEMORY};
    bins forward = {HOW_FORWARD};
    bins comp = {HOW_COMP};
    bins comp_dbid = {HOW_COMP_DBID};
    bins req_err = {HOW_REQ_ERR};
    bins data_err = {HOW_DATA_ERR};
    bins dbid_comp = {HOW_DBID_COMP};
  }
  cp_retried: coverpoint retried {bins first = {0}; bins retried = {1};}
  cp_qos: coverpoint qos {bins low = {0}; bins high = {1};}
  cp_snooped: coverpoint snooped {bins none = {0}; bins one = {1}; bins several = {[2:$]};}
  x_op_how: cross cp_op, cp_how;
  x_op_retried: cross cp_op, cp_retried;
  x_op_qos: cross cp_op, cp_qos;
  x_op_snooped: cross cp_op, cp_snooped;
endgroup

covergroup cg_snoop with function sample (int op, int view);
  cp_op: coverpoint op {
    bins inv = {SNP_INV};
    bins inv_data = {SNP_INV_DATA};
    bins fwd_shared = {SNP_FWD_SHARED};
    bins fwd_unique = {SNP_FWD_UNIQUE};
    bins fwd_once = {SNP_FWD_ONCE};
  }
  cp_view: coverpoint view {
    bins i = {VIEW_I};
    bins s = {VIEW_S};
    bins e = {VIEW_E};
    bins m = {VIEW_M};
    bins evicting = {VIEW_EVICT};
    bins write_back = {VIEW_WB};
    bins upgrading = {VIEW_UPGRADE};
  }
  x_op_view: cross cp_op, cp_view;
endgroup

covergroup cg_evict_cross with function sample (int held, int forwarded);
  cp_held: coverpoint held {bins comp_first = {0}; bins snoop_first = {1};}
  cp_forwarded: coverpoint forwarded {bins no = {0}; bins yes = {1};}
  x_held_forwarded: cross cp_held, cp_forwarded;
endgroup

covergroup cg_directory with function sample (int op, int counted, int holders);
  cp_op: coverpoint op {
    bins read_shared = {REQ_READ_SHARED};
    bins read_unique = {REQ_READ_UNIQUE};
    bins upgrade = {REQ_UPGRADE};
    bins evict = {REQ_EVICT};
    bins write_partial = {REQ_WRITE_PARTIAL};
  }
  cp_counted: coverpoint counted {bins pointer = {0}; bins counted = {1};}
  cp_holders: coverpoint holders {bins none = {0}; bins one = {1}; bins some = {[2:NUM_PTRS]}; bins many = {[NUM_PTRS+1:$]};}
  x_op_mode: cross cp_op, cp_counted;
endgroup

covergroup cg_retry with function sample (int qos, int granted);
  cp_qos: coverpoint qos {bins low = {0}; bins high = {1};}
  cp_granted: coverpoint granted {bins retry = {0}; bins grant = {1};}
  x_qos_granted: cross cp_qos, cp_granted;
endgroup

covergroup cg_axi with function sample (int read, int resp, int reads_open);
  cp_read: coverpoint read {bins write = {0}; bins read = {1};}
  cp_resp: coverpoint resp {bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};}
  cp_open: coverpoint reads_open {bins none = {0}; bins few = {[1:7]}; bins many = {[8:MAX_RD-1]}; bins full = {MAX_RD};}
  x_read_resp: cross cp_read, cp_resp;
endgroup

covergroup cg_credit with function sample (int channel, int starved);
  cp_channel: coverpoint channel {bins snoop = {0}; bins response = {1}; bins data = {2};}
  cp_starved: coverpoint starved {bins flowing = {0}; bins starved = {1};}
  x_channel_starved: cross cp_channel, cp_starved;
endgroup

// offers by entry kind at the lookup, outcome 0 accepted, 1 declined by choice, 2 declined
// with a request of the line outstanding
covergroup cg_stash_offer with function sample (int entry, int outcome, int full);
  cp_entry: coverpoint entry {
    bins none = {STASH_ENTRY_NONE};
    bins shared_other = {STASH_ENTRY_SHARED_OTHER};
    bins shared_target = {STASH_ENTRY_SHARED_TARGET};
    bins counted = {STASH_ENTRY_COUNTED};
    bins owner_clean = {STASH_ENTRY_OWNER_CLEAN};
    bins owner_dirty = {STASH_ENTRY_OWNER_DIRTY};
    bins target_owner = {STASH_ENTRY_TARGET_OWNER};
  }
  cp_accepted: coverpoint outcome {bins accepted = {0}; bins declined = {[1:3]};}
  cp_decline: coverpoint outcome {bins by_choice = {1}; bins request_outstanding = {2}; bins no_room = {3};}
  cp_full: coverpoint full {bins partial = {0}; bins full = {1};}
  x_entry_accepted: cross cp_entry, cp_accepted;
  x_full_accepted: cross cp_full, cp_accepted;
endgroup

covergroup cg_stash_fallback with function sample (int reason, int full);
  cp_reason: coverpoint reason {
    bins read_error = {STASH_FALLBACK_READ_ERROR};
    bins disabled = {STASH_FALLBACK_DISABLED};
    bins home_owned = {STASH_FALLBACK_HOME};
  }
  cp_full: coverpoint full {bins partial = {0}; bins full = {1};}
endgroup

// invalidations by the entry kind that served them (coarse entries also by set groups)
covergroup cg_invalidation with function sample (int op, int kind);
  cp_op: coverpoint op {
    bins read_unique = {REQ_READ_UNIQUE};
    bins upgrade = {REQ_UPGRADE};
    bins write_partial = {REQ_WRITE_PARTIAL};
    bins write_stash = {REQ_WRITE_STASH};
    bins atomic = {REQ_ATOMIC_ALU, REQ_ATOMIC_CAS};
    bins victim = {OP_VICTIM};
  }
  cp_kind: coverpoint kind {
    bins pointer = {ENTRY_POINTER};
    bins counted = {ENTRY_COUNTED};
    bins coarse = {ENTRY_COARSE};
    bins owner = {ENTRY_OWNER};
  }
  x_op_kind: cross cp_op, cp_kind;
endgroup

covergroup cg_coarse_entry with function sample (int groups, int either);
  cp_groups: coverpoint groups {bins one = {1}; bins several = {[2:$]};}
  cp_either: coverpoint either {bins one_kind = {0}; bins either_kind = {1};}
endgroup

// overflows by the kind made, 3 for either kind
covergroup cg_overflow with function sample (int kind);
  cp_kind: coverpoint kind {bins counted = {1}; bins coarse = {2}; bins either = {3};}
endgroup

// overflowed entries that Evicts freed, either-kind entries count as counted
covergroup cg_overflow_free with function sample (int kind);
  cp_kind: coverpoint kind {bins counted = {1}; bins coarse = {2};}
endgroup

cg_request cover_request = new;
cg_invalidation cover_invalidation = new;
cg_coarse_entry cover_coarse_entry = new;
cg_overflow cover_overflow = new;
cg_overflow_free cover_overflow_free = new;
cg_snoop cover_snoop = new;
cg_evict_cross cover_evict_cross = new;
cg_directory cover_directory = new;
cg_retry cover_retry = new;
cg_axi cover_axi = new;
cg_credit cover_credit = new;
cg_stash_offer cover_stash_offer = new;
cg_stash_fallback cover_stash_fallback = new;

function automatic void sample_request(req_t r);
  int how;
  if (r.op == OP_STASH_FILL) return;
  if (r.expect_error) how = HOW_REQ_ERR;
  else if (r.got_data && r.rstatus == STS_DATA_ERR) how = HOW_DATA_ERR;
  else if (r.got_data) how = r.rforwarded ? HOW_FORWARD : HOW_MEMORY;
  else if (r.wb_reply == 2) how = HOW_COMP_DBID;
  else if (r.got_dbid) how = HOW_DBID_COMP;
  else how = HOW_COMP;
  cover_request.sample(r.op, how, r.retries > 0, r.qos, r.snoops);
  cover_directory.sample(r.op, ref_counted(r.line), ref_holder_count(r.line));
endfunction

function automatic void sample_snoop(int op, int view);
  cover_snoop.sample(op, view);
endfunction

function automatic void sample_evict_cross(int held, int forwarded);
  cover_evict_cross.sample(held, forwarded);
endfunction

function automatic void sample_stash_offer(int entry, int outcome, int full);
  cover_stash_offer.sample(entry, outcome, full);
endfunction

function automatic void sample_stash_fallback(int reason, int full);
  cover_stash_fallback.sample(reason, full);
endfunction

function automatic void sample_invalidation(int op, int kind, int groups, int either);
  cover_invalidation.sample(op, kind);
  if (kind == ENTRY_COARSE || either) cover_coarse_entry.sample(groups, either);
endfunction

function automatic void sample_overflow(int kind);
  cover_overflow.sample(kind);
endfunction

function automatic void sample_overflow_free(int kind);
  cover_overflow_free.sample(kind);
endfunction

function automatic void sample_retry(int qos, int granted);
  cover_retry.sample(qos, granted);
endfunction

always @(posedge clk) begin
  if (!rst) begin
    if (m_axi_rvalid && m_axi_rready) cover_axi.sample(1, m_axi_rresp, memory.reads_outstanding);
    if (m_axi_bvalid && m_axi_bready) cover_axi.sample(0, m_axi_bresp, memory.reads_outstanding);
    for (int c = 0; c < 3; c++) cover_credit.sample(c, home_credits[c] == 0 && owed[c] > 0);
  end
end
