module mkh_amo_job_sva #(
    parameter NUM_CA      = 64,
    parameter NUM_IO      = 16,
    parameter NUM_PTRS    = 4,
    parameter NUM_TRK     = 64,
    parameter NUM_SETS    = 4096,
    parameter NUM_WAYS    = 16,
    parameter MAX_RD      = 48,
    parameter JOB_ENTRIES = 4,
    parameter SKID_DEPTH  = 4
) (
    clk,
    rst,
    job_req,
    job_done,
    start,
    pick_idx,
    req_kind_reg,
    pick_kind,
    line_valid_reg,
    line_trk_reg,
    look_valid_reg,
    trk_reg,
    quick_valid_reg,
    quick_trk_reg,
    done_valid_reg,
    done_trk_reg,
    entry_valid_reg,
    entry_issued_reg,
    entry_trk_reg,
    entry_kind_reg,
    entry_line_reg,
    entry_slot_reg,
    cur_start,
    next_idx,
    slot_busy,
    take_valid,
    fill_valid,
    release_valid,
    bind_look,
    drain_fill,
    drain_idx,
    credit_reg,
    skid_ready,
    home_queue_ready,
    copy_queue_ready,
    m_wr_valid,
    m_wr_ready,
    m_wr_slot,
    m_wr_beat,
    m_rd_valid,
    m_rd_ready,
    m_rd_slot,
    m_rd_beat,
    m_erd_valid,
    m_erd_ready,
    m_erd_trk,
    m_erd_beat,
    m_ewr_valid,
    m_ewr_ready,
    m_ewr_trk,
    m_ewr_beat,
    s_rd_valid
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK-1:0] job_done;
  input wire start;
  input wire [TRK_W-1:0] pick_idx;
  input wire [NUM_TRK*AJOB_W-1:0] req_kind_reg;
  input wire [AJOB_W-1:0] pick_kind;
  input wire line_valid_reg;
  input wire [TRK_W-1:0] line_trk_reg;
  input wire look_valid_reg;
  input wire [TRK_W-1:0] trk_reg;
  input wire quick_valid_reg;
  input wire [TRK_W-1:0] quick_trk_reg;
  input wire done_valid_reg;
  input wire [TRK_W-1:0] done_trk_reg;
  input wire [JOB_ENTRIES-1:0] entry_valid_reg;
  input wire [JOB_ENTRIES-1:0] entry_issued_reg;
  input wire [TRK_W-1:0] entry_trk_reg[0:JOB_ENTRIES-1];
  input wire [AJOB_W-1:0] entry_kind_reg[0:JOB_ENTRIES-1];
  input wire [LINE_W-1:0] entry_line_reg[0:JOB_ENTRIES-1];
  input wire [AMO_SLOT_W-1:0] entry_slot_reg[0:JOB_ENTRIES-1];
  input wire cur_start;
  input wire [$clog2(JOB_ENTRIES)-1:0] next_idx;
  input wire [AMO_LINES-1:0] slot_busy;
  input wire take_valid;
  input wire fill_valid;
  input wire release_valid;
  input wire bind_look;
  input wire drain_fill;
  input wire [$clog2(JOB_ENTRIES)-1:0] drain_idx;
  input wire [2:0] credit_reg;
  input wire skid_ready;
  input wire home_queue_ready;
  input wire copy_queue_ready;
  input wire m_wr_valid;
  input wire m_wr_ready;
  input wire [AMO_SLOT_W-1:0] m_wr_slot;
  input wire m_wr_beat;
  input wire m_rd_valid;
  input wire m_rd_ready;
  input wire [AMO_SLOT_W-1:0] m_rd_slot;
  input wire m_rd_beat;
  input wire m_erd_valid;
  input wire m_erd_ready;
  input wire [TRK_W-1:0] m_erd_trk;
  input wire m_erd_beat;
  input wire m_ewr_valid;
  input wire m_ewr_ready;
  input wire [TRK_W-1:0] m_ewr_trk;
  input wire m_ewr_beat;
  input wire s_rd_valid;

  // ONE JOB PER TRACKER
  // Trackers started and not yet done, followed from the pick and the done
  // pulse alone. A tracker is started again only after its job is done, and
  // while it is in the unit exactly one stage holds it.
  reg [NUM_TRK-1:0] open_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {NUM_TRK{1'b0}};
    end else begin
      open_reg <= (open_reg & ~job_done) | (start ? ({{(NUM_TRK - 1) {1'b0}}, 1'b1} << pick_idx) : {NUM_TRK{1'b0}});
    end
  end

  // The checks below take every vector as an argument, so they see sampled values.
  localparam STAGES = 4 + JOB_ENTRIES;

  wire [STAGES-1:0] stage_valid;
  wire [STAGES*TRK_W-1:0] stage_trk;
  wire [JOB_ENTRIES*AJOB_W-1:0] kind_flat;
  wire [JOB_ENTRIES*LINE_W-1:0] line_flat;
  wire [JOB_ENTRIES*AMO_SLOT_W-1:0] slot_flat;

  assign stage_valid[3:0] = {done_valid_reg, quick_valid_reg, look_valid_reg, line_valid_reg};
  assign stage_trk[4*TRK_W-1:0] = {done_trk_reg, quick_trk_reg, trk_reg, line_trk_reg};

  genvar k;

  generate
    for (k = 0; k < JOB_ENTRIES; k = k + 1) begin : g_flat
      assign stage_valid[4+k] = entry_valid_reg[k];
      assign stage_trk[(4+k)*TRK_W+:TRK_W] = entry_trk_reg[k];
      assign kind_flat[k*AJOB_W+:AJOB_W] = entry_kind_reg[k];
      assign line_flat[k*LINE_W+:LINE_W] = entry_line_reg[k];
      assign slot_flat[k*AMO_SLOT_W+:AMO_SLOT_W] = entry_slot_reg[k];
    end
  endgenerate

  function automatic bit stages_match_open(input bit [NUM_TRK-1:0] open_v,
                                           input bit [STAGES-1:0] valid_v,
                                           input bit [STAGES*TRK_W-1:0] trk_v);
    int count[NUM_TRK];
    for (int t = 0; t < NUM_TRK; t++) count[t] = 0;
    for (int s = 0; s < STAGES; s++) if (valid_v[s]) count[trk_v[s*TRK_W+:TRK_W]]++;
    stages_match_open = 1'b1;
    for (int t = 0; t < NUM_TRK; t++) if (count[t] != (open_v[t] ? 1 : 0)) stages_match_open = 1'b0;
  endfunction

  a_pick_kind :
  assert property (@(posedge clk) disable iff (rst)
      start |-> pick_kind == req_kind_reg[pick_idx*AJOB_W+:AJOB_W]);

  a_start_once :
  assert property (@(posedge clk) disable iff (rst) start |-> !open_reg[pick_idx] && job_req[pick_idx]);
  a_done_open :
  assert property (@(posedge clk) disable iff (rst) (job_done & ~open_reg) == {NUM_TRK{1'b0}});
  a_one_holder :
  assert property (@(posedge clk) disable iff (rst) stages_match_open(
      open_reg, stage_valid, stage_trk
  ));

  // ONE JOB PER LINE AND SLOT
  // Jobs in the table have distinct lines and distinct slots, so the beats of
  // two jobs never share a slot and a line's jobs leave in order.
  function automatic bit entries_distinct(input bit [JOB_ENTRIES-1:0] valid_v,
                                          input bit [JOB_ENTRIES*LINE_W-1:0] line_v,
                                          input bit [JOB_ENTRIES*AMO_SLOT_W-1:0] slot_v);
    entries_distinct = 1'b1;
    for (int i = 0; i < JOB_ENTRIES; i++)
    for (int j = i + 1; j < JOB_ENTRIES; j++)
    if (valid_v[i] && valid_v[j] && ((line_v[i*LINE_W+:LINE_W] == line_v[j*LINE_W+:LINE_W]) ||
            (slot_v[i*AMO_SLOT_W+:AMO_SLOT_W] == slot_v[j*AMO_SLOT_W+:AMO_SLOT_W])))
      entries_distinct = 1'b0;
  endfunction

  a_entries_distinct :
  assert property (@(posedge clk) disable iff (rst) entries_distinct(
      entry_valid_reg, line_flat, slot_flat
  ));

  // BEAT PAIRS
  // On every port the unit uses, beat 1 follows beat 0 of the same job, with no
  // beat of another job between them.
  reg wr_open_reg;
  reg [AMO_SLOT_W-1:0] wr_slot_reg;
  reg rd_open_reg;
  reg [AMO_SLOT_W-1:0] rd_slot_reg;
  reg erd_open_reg;
  reg [TRK_W-1:0] erd_trk_reg;
  reg ewr_open_reg;
  reg [TRK_W-1:0] ewr_trk_reg;

  wire wr_take = m_wr_valid && m_wr_ready;
  wire rd_take = m_rd_valid && m_rd_ready;
  wire erd_take = m_erd_valid && m_erd_ready;
  wire ewr_take = m_ewr_valid && m_ewr_ready;

  always @(posedge clk) begin
    if (rst) begin
      wr_open_reg  <= 1'b0;
      rd_open_reg  <= 1'b0;
      erd_open_reg <= 1'b0;
      ewr_open_reg <= 1'b0;
    end else begin
      if (wr_take) wr_open_reg <= !wr_open_reg;
      if (rd_take) rd_open_reg <= !rd_open_reg;
      if (erd_take) erd_open_reg <= !erd_open_reg;
      if (ewr_take) ewr_open_reg <= !ewr_open_reg;
    end
    if (wr_take) wr_slot_reg <= m_wr_slot;
    if (rd_take) rd_slot_reg <= m_rd_slot;
    if (erd_take) erd_trk_reg <= m_erd_trk;
    if (ewr_take) ewr_trk_reg <= m_ewr_trk;
  end

  a_wr_pair :
  assert property (@(posedge clk) disable iff (rst)
      wr_take |-> (m_wr_beat == wr_open_reg) && (!wr_open_reg || (m_wr_slot == wr_slot_reg)));
  a_rd_pair :
  assert property (@(posedge clk) disable iff (rst)
      rd_take |-> (m_rd_beat == rd_open_reg) && (!rd_open_reg || (m_rd_slot == rd_slot_reg)));
  a_erd_pair :
  assert property (@(posedge clk) disable iff (rst)
      erd_take |-> (m_erd_beat == erd_open_reg) && (!erd_open_reg || (m_erd_trk == erd_trk_reg)));
  a_ewr_pair :
  assert property (@(posedge clk) disable iff (rst)
      ewr_take |-> (m_ewr_beat == ewr_open_reg) && (!ewr_open_reg || (m_ewr_trk == ewr_trk_reg)));

  // WAITING JOBS
  // A copy or merge starts its beats only while no atomic is in flight on its line.
  a_resume_idle :
  assert property (@(posedge clk) disable iff (rst)
      cur_start && (entry_kind_reg[next_idx] != AJOB_FILL) |-> !slot_busy[entry_slot_reg[next_idx]]);

  // ONE SLOT UPDATE PER CYCLE, QUEUES IN BOUNDS
  a_fill_or_release :
  assert property (@(posedge clk) disable iff (rst) !(fill_valid && release_valid));
  a_one_bind :
  assert property (@(posedge clk) disable iff (rst) !(bind_look && drain_fill));
  a_skid_room :
  assert property (@(posedge clk) disable iff (rst) s_rd_valid |-> skid_ready);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (rst) credit_reg <= SKID_DEPTH);
  a_home_queue_room :
  assert property (@(posedge clk) disable iff (rst) erd_take && !m_erd_beat |-> home_queue_ready);
  a_copy_queue_room :
  assert property (@(posedge clk) disable iff (rst) rd_take && !m_rd_beat |-> copy_queue_ready);

  // OVERLAP
  // Another job moves or ends while a copy or merge waits for its line.
  function automatic bit job_waits(
      input bit [JOB_ENTRIES-1:0] valid_v, input bit [JOB_ENTRIES*AJOB_W-1:0] kind_v,
      input bit [JOB_ENTRIES*AMO_SLOT_W-1:0] slot_v, input bit [AMO_LINES-1:0] busy_v);
    job_waits = 1'b0;
    for (int e = 0; e < JOB_ENTRIES; e++)
    if (valid_v[e] && (kind_v[e*AJOB_W+:AJOB_W] != AJOB_FILL) && busy_v[slot_v[e*AMO_SLOT_W+:AMO_SLOT_W]])
      job_waits = 1'b1;
  endfunction

  c_pass_waiting :
  cover property (@(posedge clk) disable iff (rst) job_waits(
      entry_valid_reg, kind_flat, slot_flat, slot_busy
  ) && (fill_valid || wr_take || ewr_take));
  // A fill of another line ends while a copy or merge sits in the table with
  // its beats not yet requested. The flag stays set for the test to read.
  function automatic bit copy_waits_beside(
      input bit [JOB_ENTRIES-1:0] valid_v, input bit [JOB_ENTRIES-1:0] issued_v,
      input bit [JOB_ENTRIES*AJOB_W-1:0] kind_v, input bit [JOB_ENTRIES*LINE_W-1:0] line_v,
      input bit [LINE_W-1:0] fill_line_v);
    copy_waits_beside = 1'b0;
    for (int e = 0; e < JOB_ENTRIES; e++)
    if (valid_v[e] && !issued_v[e] && (kind_v[e*AJOB_W+:AJOB_W] != AJOB_FILL) &&
        (kind_v[e*AJOB_W+:AJOB_W] != AJOB_BIND) && (line_v[e*LINE_W+:LINE_W] != fill_line_v))
      copy_waits_beside = 1'b1;
  endfunction

  wire copy_passed = drain_fill && copy_waits_beside(
      entry_valid_reg, entry_issued_reg, kind_flat, line_flat, entry_line_reg[drain_idx]
  );
  bit copy_pass_seen;

  always @(posedge clk) begin
    if (rst) begin
      copy_pass_seen <= 1'b0;
    end else if (copy_passed) begin
      copy_pass_seen <= 1'b1;
    end
  end

  c_copy_passed :
  cover property (@(posedge clk) disable iff (rst) copy_passed);
  c_take_while_moving :
  cover property (@(posedge clk) disable iff (rst) take_valid && (wr_take || erd_take));
  c_table_full :
  cover property (@(posedge clk) disable iff (rst) &entry_valid_reg);

endmodule

bind mkh_amo_job mkh_amo_job_sva #(
    .NUM_CA     (NUM_CA),
    .NUM_IO     (NUM_IO),
    .NUM_PTRS   (NUM_PTRS),
    .NUM_TRK    (NUM_TRK),
    .NUM_SETS   (NUM_SETS),
    .NUM_WAYS   (NUM_WAYS),
    .MAX_RD     (MAX_RD),
    .JOB_ENTRIES(JOB_ENTRIES),
    .SKID_DEPTH (SKID_DEPTH)
) u_mkh_amo_job_sva (
    .clk             (clk),
    .rst             (rst),
    .job_req         (job_req),
    .job_done        (job_done),
    .start           (start),
    .pick_idx        (pick_idx),
    .req_kind_reg    (req_kind_reg),
    .pick_kind       (pick_kind),
    .line_valid_reg  (line_valid_reg),
    .line_trk_reg    (line_trk_reg),
    .look_valid_reg  (look_valid_reg),
    .trk_reg         (trk_reg),
    .quick_valid_reg (quick_valid_reg),
    .quick_trk_reg   (quick_trk_reg),
    .done_valid_reg  (done_valid_reg),
    .done_trk_reg    (done_trk_reg),
    .entry_valid_reg (entry_valid_reg),
    .entry_issued_reg(entry_issued_reg),
    .entry_trk_reg   (entry_trk_reg),
    .entry_kind_reg  (entry_kind_reg),
    .entry_line_reg  (entry_line_reg),
    .entry_slot_reg  (entry_slot_reg),
    .cur_start       (cur_start),
    .next_idx        (next_idx),
    .slot_busy       (slot_busy),
    .take_valid      (take_valid),
    .fill_valid      (fill_valid),
    .release_valid   (release_valid),
    .bind_look       (bind_look),
    .drain_fill      (drain_fill),
    .drain_idx       (drain_idx),
    .credit_reg      (credit_reg),
    .skid_ready      (skid_ready),
    .home_queue_ready(home_queue_ready),
    .copy_queue_ready(copy_queue_ready),
    .m_wr_valid      (m_wr_valid),
    .m_wr_ready      (m_wr_ready),
    .m_wr_slot       (m_wr_slot),
    .m_wr_beat       (m_wr_beat),
    .m_rd_valid      (m_rd_valid),
    .m_rd_ready      (m_rd_ready),
    .m_rd_slot       (m_rd_slot),
    .m_rd_beat       (m_rd_beat),
    .m_erd_valid     (m_erd_valid),
    .m_erd_ready     (m_erd_ready),
    .m_erd_trk       (m_erd_trk),
    .m_erd_beat      (m_erd_beat),
    .m_ewr_valid     (m_ewr_valid),
    .m_ewr_ready     (m_ewr_ready),
    .m_ewr_trk       (m_ewr_trk),
    .m_ewr_beat      (m_ewr_beat),
    .s_rd_valid      (s_rd_valid)
);
