// Far-atomic engine: home buffer lines, per-tracker binding, jobs, issue and replacement.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_amo #(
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
    probe_line,
    probe_hit,
    alloc_valid,
    alloc_trk,
    alloc_res,
    alloc_opcode,
    alloc_src,
    alloc_txn,
    alloc_offset,
    alloc_amo_op,
    alloc_amo_size,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_data,
    iss_req,
    iss_err,
    iss_grant,
    res_sent,
    job_req,
    job_kind,
    job_done,
    trk_line,
    trk_drop,
    vc_valid,
    vc_state,
    vc_line,
    m_eop_valid,
    m_eop_ready,
    m_eop_line,
    eop_want,
    res_valid,
    res_kind,
    res_bounce,
    res_bounce_why,
    m_erd_valid,
    m_erd_ready,
    m_erd_trk,
    m_erd_beat,
    s_erd_valid,
    s_erd_ready,
    s_erd_data,
    m_ewr_valid,
    m_ewr_ready,
    m_ewr_trk,
    m_ewr_beat,
    m_ewr_data,
    s_dcd_valid,
    s_dcd_ready,
    s_dcd_tgt,
    s_dcd_txn,
    s_dcd_htxn,
    s_dcd_beat,
    s_dcd_state,
    s_dcd_status,
    s_dcd_be,
    s_dcd_data,
    m_cdat_valid,
    m_cdat_ready,
    m_cdat_tgt,
    m_cdat_txn,
    m_cdat_htxn,
    m_cdat_beat,
    m_cdat_state,
    m_cdat_status,
    m_cdat_be,
    m_cdat_data,
    flush_req,
    flush_done
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam INFO_W = OFFSET_W + AMO_OP_W + AMO_SIZE_W + 1 + AGENT_W + TXN_W;
  localparam HOLD_W = 3;

  input wire clk;
  input wire rst;

  // admission
  input wire [LINE_W-1:0] probe_line;
  output wire probe_hit;
  input wire alloc_valid;
  input wire [TRK_W-1:0] alloc_trk;
  input wire alloc_res;  // an atomic that joins a resident line's queue
  input wire [REQ_OP_W-1:0] alloc_opcode;
  input wire [AGENT_W-1:0] alloc_src;
  input wire [TXN_W-1:0] alloc_txn;
  input wire [OFFSET_W-1:0] alloc_offset;
  input wire [AMO_OP_W-1:0] alloc_amo_op;
  input wire [AMO_SIZE_W-1:0] alloc_amo_size;

  // operand beats
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire [DATA_W-1:0] s_dati_data;

  // trackers
  input wire [NUM_TRK-1:0] iss_req;
  input wire [NUM_TRK-1:0] iss_err;
  output wire [NUM_TRK-1:0] iss_grant;
  output wire [NUM_TRK-1:0] res_sent;
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK*AJOB_W-1:0] job_kind;
  output wire [NUM_TRK-1:0] job_done;
  input wire [NUM_TRK*LINE_W-1:0] trk_line;
  output wire [NUM_TRK-1:0] trk_drop;  // the bound line leaves before the issue

  // victim creation in D4
  input wire vc_valid;
  input wire [STATE_W-1:0] vc_state;
  input wire [LINE_W-1:0] vc_line;

  // replacement ops to D0 and their results from D4
  output wire m_eop_valid;
  input wire m_eop_ready;
  output wire [LINE_W-1:0] m_eop_line;
  output wire eop_want;  // a fill or a flush needs a line replaced
  input wire res_valid;
  input wire [DOP_W-1:0] res_kind;
  input wire res_bounce;
  input wire [BNC_W-1:0] res_bounce_why;

  // data buffer
  output wire m_erd_valid;
  input wire m_erd_ready;
  output wire [TRK_W-1:0] m_erd_trk;
  output wire m_erd_beat;
  input wire s_erd_valid;
  output wire s_erd_ready;
  input wire [DATA_W-1:0] s_erd_data;
  output wire m_ewr_valid;
  input wire m_ewr_ready;
  output wire [TRK_W-1:0] m_ewr_trk;
  output wire m_ewr_beat;
  output wire [DATA_W-1:0] m_ewr_data;

  // CompData of the data buffer, merged with results toward the mesh port
  input wire s_dcd_valid;
  output wire s_dcd_ready;
  input wire [AGENT_W-1:0] s_dcd_tgt;
  input wire [TXN_W-1:0] s_dcd_txn;
  input wire [TRK_W-1:0] s_dcd_htxn;
  input wire s_dcd_beat;
  input wire [LST_W-1:0] s_dcd_state;
  input wire [STS_W-1:0] s_dcd_status;
  input wire [BE_W-1:0] s_dcd_be;
  input wire [DATA_W-1:0] s_dcd_data;
  output wire m_cdat_valid;
  input wire m_cdat_ready;
  output wire [AGENT_W-1:0] m_cdat_tgt;
  output wire [TXN_W-1:0] m_cdat_txn;
  output wire [TRK_W-1:0] m_cdat_htxn;
  output wire m_cdat_beat;
  output wire [LST_W-1:0] m_cdat_state;
  output wire [STS_W-1:0] m_cdat_status;
  output wire [BE_W-1:0] m_cdat_be;
  output wire [DATA_W-1:0] m_cdat_data;

  // flush
  input wire flush_req;
  output wire flush_done;

  // INTERNAL NETS
  wire [AMO_SLOT_W-1:0] probe_slot;
  wire [LINE_W-1:0] job_line;
  wire job_hit;
  wire [AMO_SLOT_W-1:0] job_slot;
  wire take_valid;
  wire free_any;
  wire [AMO_SLOT_W-1:0] free_slot;
  wire fill_valid;
  wire [AMO_SLOT_W-1:0] fill_slot;
  wire [LINE_W-1:0] fill_line;
  wire release_valid;
  wire [AMO_SLOT_W-1:0] release_slot;
  wire bind_valid;
  wire [TRK_W-1:0] bind_trk;
  wire [AMO_SLOT_W-1:0] bind_slot;
  wire [AMO_LINES-1:0] slot_busy;
  wire cand_valid;
  wire [LINE_W-1:0] cand_line;
  wire [AMO_LINES-1:0] slot_valid;
  wire [AMO_LINES-1:0] slot_leaving;
  wire leave_start;
  wire [AMO_LINES-1:0] slot_drop;
  wire leaving_any;
  wire reserved_any;
  wire job_idle;
  wire fill_waiting;
  wire rd_want;
  wire pick_valid;
  wire [TRK_W-1:0] pick_trk;
  wire opnd_rd_en;
  wire [TRK_W-1:0] opnd_rd_row;
  wire [DATA_W-1:0] opnd_rd_data;
  wire [INFO_W-1:0] info_rd_data;
  wire issue_inflight;
  wire repl_start;
  wire repl_held;
  wire repl_result;
  reg [LINE_W-1:0] eop_line_reg;

  wire iss_valid;
  wire [AMO_SLOT_W-1:0] iss_slot;
  wire [OFFSET_W-1:0] iss_offset;
  wire iss_cas;
  wire [AMO_OP_W-1:0] iss_op;
  wire [AMO_SIZE_W-1:0] iss_size;
  wire [DATA_W-1:0] iss_operand;
  wire [TRK_W-1:0] iss_trk;
  wire xres_valid;
  wire [TRK_W-1:0] xres_trk;
  wire xres_beat;
  wire [BE_W-1:0] xres_be;
  wire [DATA_W-1:0] xres_data;
  wire wr_valid;
  wire wr_ready;
  wire [AMO_SLOT_W-1:0] wr_slot;
  wire wr_beat;
  wire [DATA_W-1:0] wr_data;
  wire rd_valid;
  wire rd_ready;
  wire [AMO_SLOT_W-1:0] rd_slot;
  wire rd_beat;
  wire [TRK_W-1:0] rd_tag;
  wire xrd_valid;
  wire [DATA_W-1:0] xrd_data;
  wire [TRK_W-1:0] xrd_tag;
  wire [AMO_LINES-1:0] exec_busy;

  // PER-TRACKER BINDING
  // A tracker is bound to a line from its queue entry or job until it issues.
  reg [NUM_TRK-1:0] bound_reg;
  reg [AMO_SLOT_W-1:0] slot_reg[0:NUM_TRK-1];
  reg [NUM_TRK-1:0] drop;
  reg [NUM_TRK-1:0] closing;
  integer t;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      drop[t] = bound_reg[t] && slot_drop[slot_reg[t]];
      closing[t] = bound_reg[t] && slot_leaving[slot_reg[t]];
    end
  end

  wire alloc_bind = alloc_valid && alloc_res;
  wire pick_bound = pick_valid && bound_reg[pick_trk];

  always @(posedge clk) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (rst) begin
        bound_reg[t] <= 1'b0;
      end else if (alloc_bind && (alloc_trk == t[TRK_W-1:0])) begin
        bound_reg[t] <= 1'b1;
      end else if (bind_valid && (bind_trk == t[TRK_W-1:0])) begin
        bound_reg[t] <= 1'b1;
      end else if ((pick_valid && (pick_trk == t[TRK_W-1:0])) || drop[t]) begin
        bound_reg[t] <= 1'b0;
      end
      if (alloc_bind && (alloc_trk == t[TRK_W-1:0])) begin
        slot_reg[t] <= probe_slot;
      end else if (bind_valid && (bind_trk == t[TRK_W-1:0])) begin
        slot_reg[t] <= bind_slot;
      end
    end
  end

  assign trk_drop = drop;

  // A bound tracker whose line is leaving may not issue. It is dropped and looks
  // its line up again. No atomic issues in the cycle a victim of a home-owned
  // entry is created, so the queue head is still there to be placed behind the
  // victim. Nor does one issue in the next cycle, in which the victim's line
  // starts to leave, so the pick reads only the registered leaving lines.
  wire [NUM_TRK-1:0] iss_open = iss_req & ~closing;
  assign iss_grant = pick_valid ? ({{(NUM_TRK - 1) {1'b0}}, 1'b1} << pick_trk) : {NUM_TRK{1'b0}};

  // HOME BUFFER LINES
  mkh_amo_slots #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_slots (
      .clk            (clk),
      .rst            (rst),
      .flush_req      (flush_req),
      .probe_line     (probe_line),
      .probe_hit      (probe_hit),
      .probe_slot     (probe_slot),
      .job_line       (job_line),
      .job_hit        (job_hit),
      .job_slot       (job_slot),
      .vc_valid       (vc_valid),
      .vc_state       (vc_state),
      .vc_line        (vc_line),
      .take_valid     (take_valid),
      .free_any       (free_any),
      .free_slot      (free_slot),
      .fill_valid     (fill_valid),
      .fill_slot      (fill_slot),
      .fill_line      (fill_line),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .touch_valid    (pick_bound || fill_valid),
      .touch_slot     (pick_bound ? slot_reg[pick_trk] : fill_slot),
      .use_inc_a_valid(alloc_bind),
      .use_inc_a_slot (probe_slot),
      .use_inc_b_valid(bind_valid),
      .use_inc_b_slot (bind_slot),
      .use_dec_valid  (pick_bound),
      .use_dec_slot   (slot_reg[pick_trk]),
      .slot_busy      (slot_busy),
      .cand_valid     (cand_valid),
      .cand_line      (cand_line),
      .name_valid     (repl_start),
      .refuse_valid   (repl_held),
      .refuse_line    (eop_line_reg),
      .taken_valid    (repl_result && !res_bounce),
      .slot_valid     (slot_valid),
      .slot_leaving   (slot_leaving),
      .leave_start    (leave_start),
      .slot_drop      (slot_drop),
      .leaving_any    (leaving_any),
      .reserved_any   (reserved_any)
  );

  // JOBS
  mkh_amo_job #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_job (
      .clk          (clk),
      .rst          (rst),
      .job_req      (job_req),
      .job_kind     (job_kind),
      .trk_line     (trk_line),
      .job_done     (job_done),
      .job_idle     (job_idle),
      .fill_waiting (fill_waiting),
      .job_line     (job_line),
      .job_hit      (job_hit),
      .job_slot     (job_slot),
      .free_any     (free_any),
      .free_slot    (free_slot),
      .take_valid   (take_valid),
      .fill_valid   (fill_valid),
      .fill_slot    (fill_slot),
      .fill_line    (fill_line),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .bind_valid   (bind_valid),
      .bind_trk     (bind_trk),
      .bind_slot    (bind_slot),
      .slot_busy    (slot_busy),
      .rd_want      (rd_want),
      .m_wr_valid   (wr_valid),
      .m_wr_ready   (wr_ready),
      .m_wr_slot    (wr_slot),
      .m_wr_beat    (wr_beat),
      .m_wr_data    (wr_data),
      .m_rd_valid   (rd_valid),
      .m_rd_ready   (rd_ready),
      .m_rd_slot    (rd_slot),
      .m_rd_beat    (rd_beat),
      .m_rd_tag     (rd_tag),
      .s_rd_valid   (xrd_valid),
      .s_rd_data    (xrd_data),
      .s_rd_tag     (xrd_tag),
      .m_erd_valid  (m_erd_valid),
      .m_erd_ready  (m_erd_ready),
      .m_erd_trk    (m_erd_trk),
      .m_erd_beat   (m_erd_beat),
      .s_erd_valid  (s_erd_valid),
      .s_erd_ready  (s_erd_ready),
      .s_erd_data   (s_erd_data),
      .m_ewr_valid  (m_ewr_valid),
      .m_ewr_ready  (m_ewr_ready),
      .m_ewr_trk    (m_ewr_trk),
      .m_ewr_beat   (m_ewr_beat),
      .m_ewr_data   (m_ewr_data)
  );

  // OPERAND ROWS AND REQUEST FIELDS
  wire opnd_write = s_dati_valid && (s_dati_opcode == DATI_WRITE);
  wire alloc_atomic = alloc_valid && ((alloc_opcode == REQ_ATOMIC_ALU) ||
      (alloc_opcode == REQ_ATOMIC_CAS));
  wire [INFO_W-1:0] alloc_info = {
    alloc_offset,
    alloc_amo_op,
    alloc_amo_size,
    alloc_opcode == REQ_ATOMIC_CAS,
    alloc_src,
    alloc_txn
  };

  mkh_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(DATA_W)
  ) u_operand (
      .clk    (clk),
      .rd_en  (opnd_rd_en),
      .rd_addr(opnd_rd_row),
      .rd_data(opnd_rd_data),
      .wr_en  (opnd_write),
      .wr_addr(s_dati_htxn),
      .wr_data(s_dati_data),
      .wr_mask({DATA_W{1'b1}})
  );

  mkh_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(INFO_W)
  ) u_info (
      .clk    (clk),
      .rd_en  (opnd_rd_en),
      .rd_addr(opnd_rd_row),
      .rd_data(info_rd_data),
      .wr_en  (alloc_atomic),
      .wr_addr(alloc_trk),
      .wr_data(alloc_info),
      .wr_mask({INFO_W{1'b1}})
  );

  // ISSUE AND RESULTS
  mkh_amo_issue #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_issue (
      .clk          (clk),
      .rst          (rst),
      .iss_req      (iss_open),
      .iss_err      (iss_err),
      .iss_block    (rd_want || (vc_valid && (vc_state == DIR_HOME)) || leave_start),
      .pick_valid   (pick_valid),
      .pick_trk     (pick_trk),
      .trk_slot     (slot_reg[pick_trk]),
      .opnd_rd_en   (opnd_rd_en),
      .opnd_rd_row  (opnd_rd_row),
      .opnd_rd_data (opnd_rd_data),
      .info_rd_data (info_rd_data),
      .m_iss_valid  (iss_valid),
      .m_iss_slot   (iss_slot),
      .m_iss_offset (iss_offset),
      .m_iss_cas    (iss_cas),
      .m_iss_op     (iss_op),
      .m_iss_size   (iss_size),
      .m_iss_operand(iss_operand),
      .m_iss_trk    (iss_trk),
      .s_res_valid  (xres_valid),
      .s_res_trk    (xres_trk),
      .s_res_beat   (xres_beat),
      .s_res_be     (xres_be),
      .s_res_data   (xres_data),
      .exec_busy    (exec_busy),
      .slot_busy    (slot_busy),
      .inflight     (issue_inflight),
      .s_dcd_valid  (s_dcd_valid),
      .s_dcd_ready  (s_dcd_ready),
      .s_dcd_tgt    (s_dcd_tgt),
      .s_dcd_txn    (s_dcd_txn),
      .s_dcd_htxn   (s_dcd_htxn),
      .s_dcd_beat   (s_dcd_beat),
      .s_dcd_state  (s_dcd_state),
      .s_dcd_status (s_dcd_status),
      .s_dcd_be     (s_dcd_be),
      .s_dcd_data   (s_dcd_data),
      .m_cdat_valid (m_cdat_valid),
      .m_cdat_ready (m_cdat_ready),
      .m_cdat_tgt   (m_cdat_tgt),
      .m_cdat_txn   (m_cdat_txn),
      .m_cdat_htxn  (m_cdat_htxn),
      .m_cdat_beat  (m_cdat_beat),
      .m_cdat_state (m_cdat_state),
      .m_cdat_status(m_cdat_status),
      .m_cdat_be    (m_cdat_be),
      .m_cdat_data  (m_cdat_data),
      .res_sent     (res_sent)
  );

  // HOME BUFFER AND ALU PIPELINE
  mkh_amo_exec #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_exec (
      .clk          (clk),
      .rst          (rst),
      .s_iss_valid  (iss_valid),
      .s_iss_slot   (iss_slot),
      .s_iss_offset (iss_offset),
      .s_iss_cas    (iss_cas),
      .s_iss_op     (iss_op),
      .s_iss_size   (iss_size),
      .s_iss_operand(iss_operand),
      .s_iss_trk    (iss_trk),
      .m_res_valid  (xres_valid),
      .m_res_trk    (xres_trk),
      .m_res_beat   (xres_beat),
      .m_res_be     (xres_be),
      .m_res_data   (xres_data),
      .s_wr_valid   (wr_valid),
      .s_wr_ready   (wr_ready),
      .s_wr_slot    (wr_slot),
      .s_wr_beat    (wr_beat),
      .s_wr_data    (wr_data),
      .s_rd_valid   (rd_valid),
      .s_rd_ready   (rd_ready),
      .s_rd_slot    (rd_slot),
      .s_rd_beat    (rd_beat),
      .s_rd_tag     (rd_tag),
      .m_rd_valid   (xrd_valid),
      .m_rd_data    (xrd_data),
      .m_rd_tag     (xrd_tag),
      .busy         (exec_busy)
  );

  // REPLACEMENT
  // A fill that finds every line taken, or a flush, sends the least recently used
  // line without queued atomics to the directory, which turns it into a victim.
  // One replacement is in flight at a time. A bounced or a taken one is followed
  // by a short hold, then the need is looked at again.
  reg eop_valid_reg;
  reg repl_busy_reg;
  reg [HOLD_W-1:0] hold_reg;

  // A home-owned victim in D4 and in the cycle after is not yet among the leaving
  // lines, nor out of the registered candidate, so no replacement starts then.
  wire leave_coming = (vc_valid && (vc_state == DIR_HOME)) || leave_start;
  wire repl_need = (fill_waiting && !free_any && !leaving_any) ||
      (flush_req && (|slot_valid));
  assign repl_start = repl_need && cand_valid && !repl_busy_reg && !leave_coming &&
      (hold_reg == {HOLD_W{1'b0}});
  assign repl_result = res_valid && (res_kind == DOP_REPLACE);
  assign repl_held = repl_result && res_bounce && (res_bounce_why == BNC_SET_BUSY);

  always @(posedge clk) begin
    if (rst) begin
      eop_valid_reg <= 1'b0;
      repl_busy_reg <= 1'b0;
      hold_reg <= {HOLD_W{1'b0}};
    end else begin
      if (repl_start) begin
        eop_valid_reg <= 1'b1;
        repl_busy_reg <= 1'b1;
      end else if (m_eop_ready) begin
        eop_valid_reg <= 1'b0;
      end
      if (repl_result) begin
        repl_busy_reg <= 1'b0;
        hold_reg <= {HOLD_W{1'b1}};
      end else if (hold_reg != {HOLD_W{1'b0}}) begin
        hold_reg <= hold_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (repl_start) begin
      eop_line_reg <= cand_line;
    end
  end

  assign m_eop_valid = eop_valid_reg;
  assign m_eop_line  = eop_line_reg;

  // The need itself, which a line that is leaving only delays, keeps the replacement's
  // place in the victim trackers' order.
  assign eop_want = fill_waiting || (flush_req && (|slot_valid));

  // FLUSH
  assign flush_done = flush_req && !(|slot_valid) && !reserved_any && job_idle &&
      !repl_busy_reg && !issue_inflight;

endmodule
