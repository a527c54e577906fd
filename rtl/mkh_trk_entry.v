// One request tracker: line, chain link, lookup replays and the flow after the lookup.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_trk_entry #(
    parameter NUM_CA   = 64,
    parameter NUM_IO   = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK  = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD   = 48
) (
    clk,
    rst,
    alloc_me,
    alloc_res,
    alloc_link,
    alloc_opcode,
    alloc_src,
    alloc_txn,
    alloc_line,
    alloc_pred_valid,
    alloc_pred,
    alloc_stash_tgt,
    live_all,
    probe_line,
    probe_match,
    vc_valid,
    vc_line,
    vc_trk,
    vc_head,
    bw_set,
    bw_ways,
    set_wait_all,
    set_join,
    set_join_pred_valid,
    set_join_pred,
    res_set,
    set_wait,
    set_join_me,
    set_head_match,
    set_tail_match,
    res_me,
    res_kind,
    res_bounce,
    res_bounce_why,
    res_reply,
    res_grant,
    res_snoop,
    res_mem_rd,
    res_mem_wr,
    res_way_valid,
    res_way,
    resv_ready,
    rel_valid,
    rel_set,
    vic_done,
    snp_done_me,
    sum_data,
    sum_not_fwd,
    sum_evicting,
    ack_me,
    rspi_snp_me,
    rspi_src,
    rspi_state,
    rspi_txn,
    dati_wr_me,
    dati_snp_me,
    dati_src,
    dati_beat,
    dati_be_full,
    rd_done_me,
    rd_err,
    wr_done_me,
    dbuf_busy_me,
    amo_iss_grant,
    amo_res_sent,
    amo_job_done,
    amo_drop,
    amo_iss_req,
    amo_iss_err,
    amo_job_req,
    amo_job_kind,
    amo_res_mode,
    top_fix_req,
    top_lkp_req,
    top_agent,
    top_kind,
    top_grant,
    trsp_req,
    trsp_opcode,
    trsp_grant,
    trsp_held,
    cd_req,
    cd_tgt,
    cd_txn,
    cd_state,
    cd_status,
    cd_grant,
    cd_held,
    cd_fire,
    mreq_req,
    mreq_write,
    mreq_partial,
    mreq_grant,
    mreq_held,
    rel_req,
    rel_grant,
    sjob_req,
    sjob_grant,
    stash_tgt,
    busy,
    live,
    chained,
    lookup_pending,
    has_succ,
    line,
    src,
    txn,
    opcode,
    grant
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // allocation
  input wire alloc_me;
  input wire alloc_res;  // an atomic queued on a resident line
  input wire alloc_link;  // a new entry chains behind this one
  input wire [REQ_OP_W-1:0] alloc_opcode;
  input wire [AGENT_W-1:0] alloc_src;
  input wire [TXN_W-1:0] alloc_txn;
  input wire [LINE_W-1:0] alloc_line;
  input wire alloc_pred_valid;
  input wire [TRK_W-1:0] alloc_pred;
  input wire [AGENT_W-1:0] alloc_stash_tgt;

  // chain and CAM
  input wire [NUM_TRK-1:0] live_all;
  input wire [LINE_W-1:0] probe_line;
  output wire probe_match;
  input wire vc_valid;
  input wire [LINE_W-1:0] vc_line;
  input wire [TRK_W-1:0] vc_trk;
  output wire vc_head;
  input wire [SET_W-1:0] bw_set;
  output wire [NUM_WAYS-1:0] bw_ways;

  // queue of lookups waiting on a held set, one chain per set
  input wire [NUM_TRK-1:0] set_wait_all;
  input wire set_join;  // some tracker joins the queue of res_set
  input wire set_join_pred_valid;
  input wire [TRK_W-1:0] set_join_pred;
  input wire [SET_W-1:0] res_set;
  output wire set_wait;
  output wire set_join_me;
  output wire set_head_match;  // head of the queue of bw_set
  output wire set_tail_match;  // tail of the queue of res_set

  // directory results
  input wire res_me;
  input wire [DOP_W-1:0] res_kind;
  input wire res_bounce;
  input wire [BNC_W-1:0] res_bounce_why;
  input wire [RPL_W-1:0] res_reply;
  input wire [LST_W-1:0] res_grant;
  input wire res_snoop;
  input wire res_mem_rd;
  input wire res_mem_wr;
  input wire res_way_valid;
  input wire [WAY_W-1:0] res_way;

  // replay causes
  input wire resv_ready;  // a free victim tracker is reserved for this entry
  input wire rel_valid;
  input wire [SET_W-1:0] rel_set;
  input wire vic_done;

  // responses, data and memory completions
  input wire snp_done_me;
  input wire sum_data;
  input wire sum_not_fwd;
  input wire sum_evicting;
  input wire ack_me;
  input wire rspi_snp_me;
  input wire [AGENT_W-1:0] rspi_src;
  input wire [LST_W-1:0] rspi_state;
  input wire [TXN_W-1:0] rspi_txn;
  input wire dati_wr_me;
  input wire dati_snp_me;
  input wire [AGENT_W-1:0] dati_src;
  input wire dati_beat;
  input wire dati_be_full;  // every byte enable of the beat set
  input wire rd_done_me;
  input wire rd_err;
  input wire wr_done_me;
  input wire dbuf_busy_me;

  // far-atomic engine
  input wire amo_iss_grant;
  input wire amo_res_sent;
  input wire amo_job_done;
  input wire amo_drop;
  output wire amo_iss_req;
  output wire amo_iss_err;
  output wire amo_job_req;
  output wire [AJOB_W-1:0] amo_job_kind;
  output wire amo_res_mode;

  // output requests
  output wire top_fix_req;
  output wire top_lkp_req;
  output wire [AGENT_W-1:0] top_agent;
  output wire [DOP_W-1:0] top_kind;  // kind of a fix-up, clear or stash pass
  input wire top_grant;
  output wire trsp_req;
  output wire [RSPO_OP_W-1:0] trsp_opcode;
  input wire trsp_grant;
  input wire trsp_held;
  output wire cd_req;
  output wire [AGENT_W-1:0] cd_tgt;
  output wire [TXN_W-1:0] cd_txn;
  output wire [LST_W-1:0] cd_state;
  output wire [STS_W-1:0] cd_status;
  input wire cd_grant;
  input wire cd_held;
  input wire cd_fire;
  output wire mreq_req;
  output wire mreq_write;
  output wire mreq_partial;
  input wire mreq_grant;
  input wire mreq_held;
  output wire rel_req;
  input wire rel_grant;
  output wire sjob_req;  // stash offer to the snoop engine
  input wire sjob_grant;
  output wire [AGENT_W-1:0] stash_tgt;

  // entry state
  output wire busy;
  output wire live;
  output wire chained;
  output wire lookup_pending;
  output wire has_succ;
  output wire [LINE_W-1:0] line;
  output wire [AGENT_W-1:0] src;
  output wire [TXN_W-1:0] txn;
  output wire [REQ_OP_W-1:0] opcode;
  output wire [LST_W-1:0] grant;

  // REGISTERS
  reg busy_reg;  // allocated, not yet free
  reg live_reg;  // on its line in the CAM, until the lock is released
  reg [LINE_W-1:0] line_reg;
  reg [AGENT_W-1:0] src_reg;
  reg [TXN_W-1:0] txn_reg;
  reg [REQ_OP_W-1:0] op_reg;

  reg chained_reg;
  reg [TRK_W-1:0] pred_reg;
  reg has_succ_reg;

  reg lk_pend_reg;  // no successful lookup yet
  reg lk_fly_reg;  // a lookup is on its way through the directory
  reg bnc_reg;
  reg [BNC_W-1:0] bnc_why_reg;
  reg set_rel_reg;  // a way of this set was released since the last issue
  reg set_wait_reg;  // in the queue of its set, lookup not yet accepted
  reg set_chained_reg;
  reg [TRK_W-1:0] set_pred_reg;
  reg set_succ_reg;
  reg set_gain_reg;  // became the head of its set queue since the last issue
  reg vic_done_reg;  // a victim finished since the last issue

  reg [RPL_W-1:0] rpl_reg;
  reg [LST_W-1:0] grant_reg;
  reg snp_exp_reg;
  reg rd_exp_reg;
  reg wr_exp_reg;
  reg way_hold_reg;
  reg [NUM_WAYS-1:0] way_oh_reg;

  reg beat0_reg;
  reg beat1_reg;
  reg snp_seen_reg;
  reg [AGENT_W-1:0] snp_src_reg;
  reg rd_seen_reg;
  reg rd_err_reg;
  reg wr_seen_reg;
  reg ack_seen_reg;

  reg dbid_sent_reg;
  reg rsp_sent_reg;
  reg cd_sent_reg;
  reg rd_sent_reg;
  reg wr_sent_reg;
  reg fix_fly_reg;
  reg fix_which_reg;  // 0: was-evicting owner, 1: requester after a read error
  reg fix_ev_sent_reg;
  reg fix_ev_done_reg;
  reg fix_err_sent_reg;
  reg fix_err_done_reg;
  reg rel_pend_reg;
  reg cd_guard_reg;

  // OPCODE CLASSES
  wire is_rs = op_reg == REQ_READ_SHARED;
  wire is_ru = op_reg == REQ_READ_UNIQUE;
  wire is_upg = op_reg == REQ_UPGRADE;
  wire is_wb = op_reg == REQ_WRITE_BACK;
  wire is_wp = op_reg == REQ_WRITE_PARTIAL;
  wire is_ws = op_reg == REQ_WRITE_STASH;
  wire is_amo = (op_reg == REQ_ATOMIC_ALU) || (op_reg == REQ_ATOMIC_CAS);
  // A WriteStash takes WritePartial's DBIDResp and home buffer steps.
  wire is_part = is_wp | is_ws;
  wire is_write = is_wb | is_part;
  wire need_ack = is_rs | is_ru | is_upg;

  wire [SET_W-1:0] line_set = line_reg[LINE_SET_LSB+:SET_W];

  // EVENT DECODE
  wire lkp_res = res_me && (res_kind == DOP_LOOKUP);
  wire lkp_ok = lkp_res && !res_bounce;
  wire fix_res = res_me && ((res_kind == DOP_REMOVE) || (res_kind == DOP_CLEAR));
  wire lkp_issue = top_grant && top_lkp_req;
  wire pred_live = live_all[pred_reg];

  // FLOW CONDITIONS
  // The summary is read straight from the snoop engine, which holds it
  // until this entry starts its next job, after it has been freed.
  wire looked = busy_reg && !lk_pend_reg;
  wire snp_ok = !snp_exp_reg || snp_seen_reg;
  wire rpl_fwd = rpl_reg == RPL_FWD;
  wire fwd_failed = looked && rpl_fwd && snp_seen_reg && sum_not_fwd;
  wire amo_fb_read;
  wire fb_read = (fwd_failed && !sum_data) || amo_fb_read;
  wire recall = looked && (rpl_reg == RPL_RECALL);
  wire copy_done;
  wire merge_done;

  // A WriteStash on a home-owned line is served as a WritePartial and makes no offer.
  wire offer = is_ws && looked && !recall;
  wire st_rd_req;
  wire st_comp_ok;
  wire st_accept;
  wire st_fail;
  wire st_wr_need;
  wire st_pass_req;
  wire [DOP_W-1:0] st_pass_kind;
  wire st_lock_done;
  wire [TXN_W-1:0] st_tgt_txn;

  wire data_full = beat0_reg && beat1_reg;
  // An atomic keeps the owner's dirty data in the home buffer and writes nothing, because
  // it releases the line at issue and a late write could land after a recall's.
  wire wr_need = looked && (offer ? st_wr_need : is_write ? wr_exp_reg
      : ((snp_seen_reg && sum_data && !is_amo) || (recall && is_rs)));
  wire wr_ok = wr_need && snp_ok && (!is_write || data_full) && (!recall || copy_done);
  wire wr_done = wr_sent_reg && !mreq_held;

  wire rd_needed = rd_exp_reg || fb_read;
  wire rd_ok = !rd_needed || rd_seen_reg;
  wire cd_need = (looked && (rpl_reg == RPL_COMP_DATA)) || fwd_failed || (recall && !is_part)
      || (offer && st_accept);
  wire cd_ok = cd_need && snp_ok && rd_ok && (!recall || (copy_done && (!is_rs || wr_done)));
  wire cd_done = cd_sent_reg && !cd_held;

  wire rsp_need = looked && ((rpl_reg == RPL_COMP) || (rpl_reg == RPL_COMP_DBID) || (recall && is_part));
  wire rsp_ok = rsp_need && (offer ? (st_comp_ok || (st_fail && wr_done))
      : ((rpl_reg == RPL_COMP_DBID) || (snp_ok && (!wr_need || wr_done) && (!recall || merge_done))));
  wire rsp_done = rsp_sent_reg && !trsp_held;

  wire fix_ev_need = looked && is_rs && rpl_fwd && snp_seen_reg && sum_evicting;
  wire fix_err_need = looked && (need_ack || is_amo) && rd_seen_reg && rd_err_reg;

  wire amo_lock_done;
  wire amo_pending;
  wire lock_done = is_amo ? amo_lock_done : looked && snp_ok
      && (!cd_need || cd_done)
      && (!rsp_need || rsp_done)
      && (!wr_need || wr_done)
      && (!need_ack || ack_seen_reg)
      && (!fix_ev_need || fix_ev_done_reg)
      && (!fix_err_need || fix_err_done_reg)
      && (!offer || st_lock_done);
  wire release_lock = live_reg && lock_done;

  wire rd_out = (rd_exp_reg || rd_sent_reg) && !rd_seen_reg;
  wire wr_out = wr_sent_reg && !wr_seen_reg;
  wire dbid_out = (is_part || is_amo) && !(dbid_sent_reg && !trsp_held);
  wire free_ok = busy_reg && !live_reg && !rd_out && !wr_out && !dbid_out && !amo_pending
      && !fix_fly_reg && !rel_pend_reg && !dbuf_busy_me && !cd_guard_reg
      && !trsp_held && !cd_held && !mreq_held;

  // SET QUEUE
  // Only the head of a set queue replays on a release. The others would be
  // bounced behind it and wait until their predecessor's lookup is accepted.
  wire set_pred_wait = set_wait_all[set_pred_reg];
  wire set_pred_left = set_chained_reg && !set_pred_wait;
  wire set_head = set_wait_reg && !(set_chained_reg && set_pred_wait);
  // The replay cause sees the head from registers only, to keep the queue vector's
  // fan-out off the lookup request. A successor whose predecessor leaves replays a
  // cycle later, when set_gain_reg is up.
  wire set_cause = set_wait_reg && !set_chained_reg && (set_rel_reg || set_gain_reg);

  // A lookup joins at its first bounce for want of a way or a victim tracker, so the
  // queue also keeps the place of a miss that found a way but no victim tracker.
  assign set_join_me = lkp_res && res_bounce && (res_bounce_why != BNC_VICTIM_MATCH) && !set_wait_reg;
  assign set_wait = set_wait_reg;
  assign set_head_match = set_head && (line_set == bw_set);
  assign set_tail_match = set_wait_reg && !set_succ_reg && (line_set == res_set);

  // REQUESTS
  wire lk_cause = !bnc_reg
      || ((bnc_why_reg == BNC_NO_VICTIM) ? resv_ready
        : (bnc_why_reg == BNC_SET_BUSY) ? set_cause : vic_done_reg);
  wire fix_ev_req = fix_ev_need && !fix_ev_sent_reg;
  wire fix_err_req = fix_err_need && !fix_err_sent_reg;
  wire fix_req = !fix_fly_reg && (fix_ev_req || fix_err_req);
  wire fix_issue = top_grant && fix_req;
  wire dbid_req = busy_reg && (is_part || is_amo) && !dbid_sent_reg;
  wire rsp_req = rsp_ok && !rsp_sent_reg;
  wire wr_req = wr_ok && !wr_sent_reg;
  wire rd_req = (fb_read || st_rd_req) && !rd_sent_reg;

  assign top_lkp_req = live_reg && !chained_reg && lk_pend_reg && !lk_fly_reg && lk_cause
      && !amo_res_mode;
  assign top_fix_req = fix_req || st_pass_req;
  // A WriteStash names its target in every directory op, the replayed lookup included.
  assign top_agent = fix_ev_req ? snp_src_reg : is_ws ? stash_tgt : src_reg;
  assign top_kind = st_pass_req ? st_pass_kind : is_amo ? DOP_CLEAR : DOP_REMOVE;

  assign trsp_req = dbid_req || rsp_req;
  assign trsp_opcode = dbid_req ? RSPO_DBID
      : (rpl_reg == RPL_COMP_DBID) ? RSPO_COMP_DBID : RSPO_COMP;

  // CompData of an accepted stash goes to the target in M with the target's txn.
  assign cd_req = cd_ok && !cd_sent_reg;
  assign cd_tgt = is_ws ? stash_tgt : src_reg;
  assign cd_txn = is_ws ? st_tgt_txn : txn_reg;
  assign cd_state = is_ws ? LST_M : grant_reg;
  assign cd_status = rd_err_reg ? STS_DATA_ERR : STS_OK;

  // A declined stash writes the whole line, and one whose read failed only the writer's bytes.
  assign mreq_req = wr_req || rd_req;
  assign mreq_write = wr_req;
  assign mreq_partial = offer ? st_fail : (is_part && !(snp_seen_reg && sum_data));

  assign rel_req = rel_pend_reg;

  // CAM AND BUSY WAYS
  assign probe_match = live_reg && (line_reg == probe_line);
  // A successor whose predecessor has just left counts as a head, so a victim created in
  // that cycle still goes ahead of it and the line keeps a single tail.
  assign vc_head = vc_valid && live_reg && (!chained_reg || !pred_live) && lk_pend_reg
      && (line_reg == vc_line);
  assign bw_ways = (way_hold_reg && (line_set == bw_set)) ? way_oh_reg : {NUM_WAYS{1'b0}};

  // ATOMIC AND RECALL STEPS
  mkh_amo_flow #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_amo (
      .clk         (clk),
      .rst         (rst),
      .alloc_me    (alloc_me),
      .alloc_res   (alloc_res),
      .busy        (busy_reg),
      .live        (live_reg),
      .head        (!chained_reg || !pred_live),
      .looked      (looked),
      .is_amo      (is_amo),
      .is_wp       (is_part),
      .release_line(need_ack),
      .rpl         (rpl_reg),
      .snp_exp     (snp_exp_reg),
      .snp_ok      (snp_ok),
      .sum_data    (sum_data),
      .rd_exp      (rd_exp_reg),
      .rd_seen     (rd_seen_reg),
      .rd_err      (rd_err_reg),
      .opnd_in     (beat0_reg || beat1_reg),
      .data_full   (data_full),
      .fix_err_done(fix_err_done_reg),
      .iss_grant   (amo_iss_grant),
      .res_sent    (amo_res_sent),
      .job_done    (amo_job_done),
      .drop        (amo_drop),
      .res_mode    (amo_res_mode),
      .iss_req     (amo_iss_req),
      .iss_err     (amo_iss_err),
      .job_req     (amo_job_req),
      .job_kind    (amo_job_kind),
      .fb_read     (amo_fb_read),
      .copy_done   (copy_done),
      .merge_done  (merge_done),
      .lock_done   (amo_lock_done),
      .pending     (amo_pending)
  );

  // STASH OFFER STEPS
  // The checker alone reads these.
  // verilator lint_off UNUSEDSIGNAL
  wire st_job_sent;
  wire st_answered;
  wire st_pass_done;
  // verilator lint_on UNUSEDSIGNAL

  mkh_trk_stash #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_stash (
      .clk            (clk),
      .rst            (rst),
      .alloc_me       (alloc_me),
      .alloc_stash_tgt(alloc_stash_tgt),
      .active         (offer),
      .snp_ok         (snp_ok),
      .snp_done       (snp_done_me),
      .sum_data       (sum_data),
      .data_full      (data_full),
      .dati_wr_me     (dati_wr_me),
      .dati_beat      (dati_beat),
      .dati_be_full   (dati_be_full),
      .rd_seen        (rd_seen_reg),
      .rd_err         (rd_err_reg),
      .rspi_snp_me    (rspi_snp_me),
      .rspi_state     (rspi_state),
      .rspi_txn       (rspi_txn),
      .ack_seen       (ack_seen_reg),
      .job_grant      (sjob_grant),
      .top_grant      (top_grant),
      .res_me         (res_me),
      .res_kind       (res_kind),
      .res_bounce     (res_bounce),
      .stash_tgt      (stash_tgt),
      .tgt_txn        (st_tgt_txn),
      .rd_req         (st_rd_req),
      .job_req        (sjob_req),
      .job_sent       (st_job_sent),
      .comp_ok        (st_comp_ok),
      .accept         (st_accept),
      .answered       (st_answered),
      .fail           (st_fail),
      .wr_need        (st_wr_need),
      .pass_req       (st_pass_req),
      .pass_kind      (st_pass_kind),
      .pass_done      (st_pass_done),
      .lock_done      (st_lock_done)
  );

  // STATE OUT
  assign busy = busy_reg;
  assign live = live_reg;
  assign chained = chained_reg;
  assign lookup_pending = lk_pend_reg;
  assign has_succ = has_succ_reg;
  assign line = line_reg;
  assign src = src_reg;
  assign txn = txn_reg;
  assign opcode = op_reg;
  assign grant = grant_reg;

  // NEXT STATE
  reg busy_next;
  reg live_next;
  reg chained_next;
  reg [TRK_W-1:0] pred_next;
  reg has_succ_next;
  reg lk_pend_next;
  reg lk_fly_next;
  reg bnc_next;
  reg [BNC_W-1:0] bnc_why_next;
  reg set_rel_next;
  reg vic_done_next;
  reg way_hold_next;
  reg set_wait_next;
  reg set_chained_next;
  reg [TRK_W-1:0] set_pred_next;
  reg set_succ_next;
  reg set_gain_next;

  always @(*) begin
    busy_next = busy_reg;
    live_next = live_reg;
    if (alloc_me) begin
      busy_next = 1'b1;
      live_next = 1'b1;
    end else begin
      if (release_lock) begin
        live_next = 1'b0;
      end
      if (free_ok) begin
        busy_next = 1'b0;
      end
    end
  end

  // chain link
  always @(*) begin
    chained_next  = chained_reg;
    pred_next     = pred_reg;
    has_succ_next = has_succ_reg || alloc_link;
    if (alloc_me) begin
      chained_next  = alloc_pred_valid;
      pred_next     = alloc_pred;
      has_succ_next = 1'b0;
    end else if (vc_head) begin
      chained_next = 1'b1;
      pred_next    = vc_trk;
    end else if (chained_reg && !pred_live) begin
      chained_next = 1'b0;
    end
  end

  // lookup and replay
  always @(*) begin
    lk_pend_next = lk_pend_reg;
    lk_fly_next = lk_fly_reg;
    bnc_next = bnc_reg;
    bnc_why_next = bnc_why_reg;
    set_rel_next = set_rel_reg;
    vic_done_next = vic_done_reg;
    if (alloc_me) begin
      lk_pend_next = 1'b1;
      lk_fly_next = !alloc_pred_valid && !alloc_res;
      bnc_next = 1'b0;
      set_rel_next = 1'b0;
      vic_done_next = 1'b0;
    end else begin
      if (lkp_issue) begin
        lk_fly_next   = 1'b1;
        set_rel_next  = 1'b0;
        vic_done_next = 1'b0;
      end
      if (lkp_res) begin
        lk_fly_next = 1'b0;
        bnc_next = res_bounce;
        bnc_why_next = res_bounce_why;
        if (!res_bounce) begin
          lk_pend_next = 1'b0;
        end
      end
      if (rel_valid && (rel_set == line_set)) begin
        set_rel_next = 1'b1;
      end
      if (vic_done) begin
        vic_done_next = 1'b1;
      end
    end
  end

  // set queue
  always @(*) begin
    set_wait_next = set_wait_reg;
    set_chained_next = set_chained_reg;
    set_pred_next = set_pred_reg;
    set_succ_next = set_succ_reg;
    set_gain_next = set_gain_reg;
    if (alloc_me) begin
      set_wait_next = 1'b0;
      set_chained_next = 1'b0;
      set_succ_next = 1'b0;
      set_gain_next = 1'b0;
    end else if (set_join_me) begin
      // A tracker that joins as the head replays once at once. The head that the
      // busy-way query showed may have been accepted since without taking a way,
      // and then no release would follow.
      set_wait_next = 1'b1;
      set_chained_next = set_join_pred_valid;
      set_pred_next = set_join_pred;
      set_succ_next = 1'b0;
      set_gain_next = !set_join_pred_valid;
    end else begin
      if (lkp_ok) begin
        set_wait_next = 1'b0;
      end
      if (set_join && set_tail_match) begin
        set_succ_next = 1'b1;
      end
      if (lkp_issue) begin
        set_gain_next = 1'b0;
      end
      if (set_pred_left) begin
        set_chained_next = 1'b0;
        set_gain_next = 1'b1;
      end
    end
  end

  always @(*) begin
    way_hold_next = way_hold_reg;
    if (alloc_me) begin
      way_hold_next = 1'b0;
    end else if (lkp_ok) begin
      way_hold_next = res_way_valid;
    end else if (release_lock) begin
      way_hold_next = 1'b0;
    end
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      live_reg <= 1'b0;
      chained_reg <= 1'b0;
      pred_reg <= {TRK_W{1'b0}};
      has_succ_reg <= 1'b0;
      lk_pend_reg <= 1'b0;
      lk_fly_reg <= 1'b0;
      bnc_reg <= 1'b0;
      bnc_why_reg <= BNC_NO_VICTIM;
      set_rel_reg <= 1'b0;
      vic_done_reg <= 1'b0;
      way_hold_reg <= 1'b0;
      set_wait_reg <= 1'b0;
      set_chained_reg <= 1'b0;
      set_pred_reg <= {TRK_W{1'b0}};
      set_succ_reg <= 1'b0;
      set_gain_reg <= 1'b0;
    end else begin
      busy_reg <= busy_next;
      live_reg <= live_next;
      chained_reg <= chained_next;
      pred_reg <= pred_next;
      has_succ_reg <= has_succ_next;
      lk_pend_reg <= lk_pend_next;
      lk_fly_reg <= lk_fly_next;
      bnc_reg <= bnc_next;
      bnc_why_reg <= bnc_why_next;
      set_rel_reg <= set_rel_next;
      vic_done_reg <= vic_done_next;
      way_hold_reg <= way_hold_next;
      set_wait_reg <= set_wait_next;
      set_chained_reg <= set_chained_next;
      set_pred_reg <= set_pred_next;
      set_succ_reg <= set_succ_next;
      set_gain_reg <= set_gain_next;
    end
  end

  // lookup result
  always @(posedge clk) begin
    if (rst) begin
      rpl_reg <= RPL_NONE;
      grant_reg <= LST_I;
      snp_exp_reg <= 1'b0;
      rd_exp_reg <= 1'b0;
      wr_exp_reg <= 1'b0;
    end else if (alloc_me) begin
      rpl_reg <= RPL_NONE;
      grant_reg <= LST_I;
      snp_exp_reg <= 1'b0;
      rd_exp_reg <= 1'b0;
      wr_exp_reg <= 1'b0;
    end else if (lkp_ok) begin
      rpl_reg <= res_reply;
      grant_reg <= res_grant;
      snp_exp_reg <= res_snoop;
      rd_exp_reg <= res_mem_rd;
      wr_exp_reg <= res_mem_wr;
    end
  end

  // sticky events
  always @(posedge clk) begin
    if (rst || alloc_me) begin
      beat0_reg <= 1'b0;
      beat1_reg <= 1'b0;
      snp_seen_reg <= 1'b0;
      rd_seen_reg <= 1'b0;
      rd_err_reg <= 1'b0;
      wr_seen_reg <= 1'b0;
      ack_seen_reg <= 1'b0;
    end else begin
      if (dati_wr_me && !dati_beat) begin
        beat0_reg <= 1'b1;
      end
      if (dati_wr_me && dati_beat) begin
        beat1_reg <= 1'b1;
      end
      if (snp_done_me) begin
        snp_seen_reg <= 1'b1;
      end
      if (rd_done_me) begin
        rd_seen_reg <= 1'b1;
        rd_err_reg  <= rd_err;
      end
      if (wr_done_me) begin
        wr_seen_reg <= 1'b1;
      end
      if (ack_me) begin
        ack_seen_reg <= 1'b1;
      end
    end
  end

  // requests sent
  always @(posedge clk) begin
    if (rst || alloc_me) begin
      dbid_sent_reg <= 1'b0;
      rsp_sent_reg <= 1'b0;
      cd_sent_reg <= 1'b0;
      rd_sent_reg <= 1'b0;
      wr_sent_reg <= 1'b0;
      fix_fly_reg <= 1'b0;
      fix_which_reg <= 1'b0;
      fix_ev_sent_reg <= 1'b0;
      fix_ev_done_reg <= 1'b0;
      fix_err_sent_reg <= 1'b0;
      fix_err_done_reg <= 1'b0;
      rel_pend_reg <= 1'b0;
      cd_guard_reg <= 1'b0;
    end else begin
      if (trsp_grant && dbid_req) begin
        dbid_sent_reg <= 1'b1;
      end
      if (trsp_grant && !dbid_req) begin
        rsp_sent_reg <= 1'b1;
      end
      if (cd_grant) begin
        cd_sent_reg <= 1'b1;
      end
      if (mreq_grant && wr_req) begin
        wr_sent_reg <= 1'b1;
      end
      if (mreq_grant && !wr_req) begin
        rd_sent_reg <= 1'b1;
      end

      // fix-up passes, one at a time; a bounced pass is sent again
      if (fix_issue) begin
        fix_fly_reg   <= 1'b1;
        fix_which_reg <= !fix_ev_req;
        if (fix_ev_req) begin
          fix_ev_sent_reg <= 1'b1;
        end else begin
          fix_err_sent_reg <= 1'b1;
        end
      end
      if (fix_res) begin
        fix_fly_reg <= 1'b0;
        if (!fix_which_reg) begin
          fix_ev_sent_reg <= !res_bounce;
          fix_ev_done_reg <= !res_bounce;
        end else begin
          fix_err_sent_reg <= !res_bounce;
          fix_err_done_reg <= !res_bounce;
        end
      end

      if (release_lock && way_hold_reg) begin
        rel_pend_reg <= 1'b1;
      end else if (rel_grant) begin
        rel_pend_reg <= 1'b0;
      end

      // The data buffer raises its busy bit the cycle after it takes a
      // CompData request, so the entry waits out that cycle before freeing.
      cd_guard_reg <= cd_fire;
    end
  end

  // snoop target seen in the response, for the was-evicting fix-up
  always @(posedge clk) begin
    if (rspi_snp_me) begin
      snp_src_reg <= rspi_src;
    end else if (dati_snp_me) begin
      snp_src_reg <= dati_src;
    end
  end

  // REQUEST FIELDS
  always @(posedge clk) begin
    if (alloc_me) begin
      line_reg <= alloc_line;
      src_reg  <= alloc_src;
      txn_reg  <= alloc_txn;
      op_reg   <= alloc_opcode;
    end
  end

  always @(posedge clk) begin
    if (lkp_ok) begin
      way_oh_reg <= {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << res_way;
    end
  end

endmodule
