module mkh_fill_queue_fv #(
    parameter NUM_CA   = 4,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 4,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14
) (
    clk,
    rst,
    job_req,
    job_kind,
    line_pick,
    job_hit,
    job_slot,
    free_any,
    free_slot,
    slot_busy,
    m_wr_ready,
    m_rd_ready,
    s_rd_valid,
    s_rd_tag,
    m_erd_ready,
    s_erd_valid,
    m_ewr_ready
);
  `include "mkh_defs.vh"

  localparam COUNT_W = $clog2(NUM_TRK + 1);

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK*AJOB_W-1:0] job_kind;
  input wire [NUM_TRK*2-1:0] line_pick;
  input wire job_hit;
  input wire [AMO_SLOT_W-1:0] job_slot;
  input wire free_any;
  input wire [AMO_SLOT_W-1:0] free_slot;
  input wire [AMO_LINES-1:0] slot_busy;
  input wire m_wr_ready;
  input wire m_rd_ready;
  input wire s_rd_valid;
  input wire [TRK_W-1:0] s_rd_tag;
  input wire m_erd_ready;
  input wire s_erd_valid;
  input wire m_ewr_ready;

  // DESIGN PORTS
  reg [NUM_TRK*LINE_W-1:0] trk_line;
  wire [NUM_TRK-1:0] job_done;
  wire job_idle;
  wire fill_waiting;
  wire [LINE_W-1:0] job_line;
  wire take_valid;
  wire fill_valid;
  wire [AMO_SLOT_W-1:0] fill_slot;
  wire [LINE_W-1:0] fill_line;
  wire release_valid;
  wire [AMO_SLOT_W-1:0] release_slot;
  wire bind_valid;
  wire [TRK_W-1:0] bind_trk;
  wire [AMO_SLOT_W-1:0] bind_slot;
  wire rd_want;
  wire m_wr_valid;
  wire [AMO_SLOT_W-1:0] m_wr_slot;
  wire m_wr_beat;
  wire [DATA_W-1:0] m_wr_data;
  wire m_rd_valid;
  wire [AMO_SLOT_W-1:0] m_rd_slot;
  wire m_rd_beat;
  wire [TRK_W-1:0] m_rd_tag;
  wire m_erd_valid;
  wire [TRK_W-1:0] m_erd_trk;
  wire m_erd_beat;
  wire s_erd_ready;
  wire m_ewr_valid;
  wire [TRK_W-1:0] m_ewr_trk;
  wire m_ewr_beat;
  wire [DATA_W-1:0] m_ewr_data;

  integer t;
  always @* begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      trk_line[t*LINE_W+:LINE_W] = {{(LINE_W - 2) {1'b0}}, line_pick[t*2+:2]};
    end
  end

  mkh_amo_job #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) dut (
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
      .m_wr_valid   (m_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_slot    (m_wr_slot),
      .m_wr_beat    (m_wr_beat),
      .m_wr_data    (m_wr_data),
      .m_rd_valid   (m_rd_valid),
      .m_rd_ready   (m_rd_ready),
      .m_rd_slot    (m_rd_slot),
      .m_rd_beat    (m_rd_beat),
      .m_rd_tag     (m_rd_tag),
      .s_rd_valid   (s_rd_valid),
      .s_rd_data    ({DATA_W{1'b0}}),
      .s_rd_tag     (s_rd_tag),
      .m_erd_valid  (m_erd_valid),
      .m_erd_ready  (m_erd_ready),
      .m_erd_trk    (m_erd_trk),
      .m_erd_beat   (m_erd_beat),
      .s_erd_valid  (s_erd_valid),
      .s_erd_ready  (s_erd_ready),
      .s_erd_data   ({DATA_W{1'b0}}),
      .m_ewr_valid  (m_ewr_valid),
      .m_ewr_ready  (m_ewr_ready),
      .m_ewr_trk    (m_ewr_trk),
      .m_ewr_beat   (m_ewr_beat),
      .m_ewr_data   (m_ewr_data)
  );

  // QUEUE SIGNALS
  // The fill queue has no ports, so its joins and its head are read inside the unit.
  wire join_push = dut.join_push;
  wire [TRK_W-1:0] join_idx = dut.join_idx;
  wire head_valid = dut.fill_head_valid;
  wire [TRK_W-1:0] head_trk = dut.fill_head_trk;
  wire [NUM_TRK-1:0] queued = dut.fill_queued_reg;

  // JOBS SEEN AT THE PORTS
  // A fill is waiting from its request until its job starts. It then takes a
  // line from the lookup stage, at least two cycles after the start.
  reg [NUM_TRK-1:0] is_fill;
  reg [NUM_TRK-1:0] started_reg;  // the job of this request has started
  always @* begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      is_fill[t] = job_kind[t*AJOB_W+:AJOB_W] == AJOB_FILL;
    end
  end

  // fill from its start to its take
  reg ahead_open_reg;
  reg [TRK_W-1:0] ahead_trk_reg;
  reg ahead_old_reg;  // the take is due from the lookup stage on
  wire job_start = dut.start;
  wire [TRK_W-1:0] job_start_trk = dut.pick_idx;
  wire [TRK_W-1:0] look_trk = dut.trk_reg;

  always @(posedge clk) begin
    if (rst) begin
      started_reg <= {NUM_TRK{1'b0}};
      ahead_open_reg <= 1'b0;
    end else begin
      if (job_start) begin
        started_reg[job_start_trk] <= 1'b1;
      end
      for (t = 0; t < NUM_TRK; t = t + 1) begin
        if (job_done[t]) begin
          started_reg[t] <= 1'b0;
        end
      end
      if (take_valid) begin
        ahead_open_reg <= 1'b0;
      end
      if (job_start && is_fill[job_start_trk]) begin
        ahead_open_reg <= 1'b1;
        ahead_trk_reg <= job_start_trk;
        ahead_old_reg <= 1'b0;
      end else begin
        ahead_old_reg <= 1'b1;
      end
    end
  end

  wire [NUM_TRK-1:0] waiting = job_req & is_fill & ~started_reg;

  // ABSTRACT QUEUE
  // Joins enter at the back. A fill that takes a line leaves from wherever it is,
  // so a take by any fill but the front one shows up as a broken order.
  reg [TRK_W-1:0] slot_trk_reg[0:NUM_TRK];  // the last place stays empty
  reg [COUNT_W-1:0] count_reg;
  reg [NUM_TRK-1:0] member;
  reg [COUNT_W-1:0] position[0:NUM_TRK-1];
  integer p;

  always @* begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      member[t] = 1'b0;
      position[t] = {COUNT_W{1'b0}};
      for (p = 0; p < NUM_TRK; p = p + 1) begin
        if (p < count_reg && slot_trk_reg[p] == t) begin
          member[t] = 1'b1;
          position[t] = p;
        end
      end
    end
  end

  wire leave_any = job_start && member[job_start_trk];
  wire [COUNT_W-1:0] leave_pos = position[job_start_trk];

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      for (p = 0; p < NUM_TRK; p = p + 1) begin
        if (leave_any && p >= leave_pos) begin
          slot_trk_reg[p] <= slot_trk_reg[p+1];
        end
      end
      if (join_push) begin
        slot_trk_reg[count_reg-leave_any] <= join_idx;
      end
      count_reg <= count_reg + join_push - leave_any;
    end
  end

  // LINES GIVEN SINCE EACH JOIN
  // takes_reg[t] counts lines taken by fills since t joined, and ahead_reg[t]
  // holds how many fills were ahead of t when it joined.
  reg [COUNT_W-1:0] takes_reg[0:NUM_TRK-1];
  reg [COUNT_W-1:0] ahead_reg[0:NUM_TRK-1];
  wire fill_start = job_start && is_fill[job_start_trk];

  always @(posedge clk) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (join_push && join_idx == t) begin
        takes_reg[t] <= {COUNT_W{1'b0}};
        ahead_reg[t] <= count_reg - leave_any;
      end else if (fill_start && member[t] && takes_reg[t] != NUM_TRK) begin
        takes_reg[t] <= takes_reg[t] + 1'b1;
      end
    end
  end

  // cycles a waiting fill has gone without a place while the queue took joins,
  // counted from the request, one cycle ahead of the unit's input register
  reg [3:0] unplaced_reg[0:NUM_TRK-1];
  wire queue_open = !free_any || head_valid;
  always @(posedge clk) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (rst || !waiting[t] || queued[t] || !queue_open) begin
        unplaced_reg[t] <= 4'd0;
      end else if (unplaced_reg[t] != 4'd15) begin
        unplaced_reg[t] <= unplaced_reg[t] + 4'd1;
      end
    end
  end

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire checking = started && !rst;

  // CHECKED FACTS
  reg ok_members;
  reg ok_positions;
  reg ok_joined;
  always @* begin
    ok_members = 1'b1;
    ok_positions = 1'b1;
    ok_joined = 1'b1;
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (member[t] != queued[t]) ok_members = 1'b0;
      if (member[t] && (takes_reg[t] > ahead_reg[t] || position[t] + takes_reg[t] != ahead_reg[t]))
        ok_positions = 1'b0;
      if (unplaced_reg[t] > NUM_TRK + 1) ok_joined = 1'b0;
    end
  end

  // a queued fill still waits, and is never placed twice
  reg ok_queued_waits;
  always @* begin
    ok_queued_waits = 1'b1;
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (queued[t] && !waiting[t]) ok_queued_waits = 1'b0;
    end
  end
  wire ok_join_once = !join_push || (!queued[join_idx] && waiting[join_idx]);

  // the head is the front of the abstract queue
  wire ok_head = head_valid == (count_reg != 0) && (!head_valid || slot_trk_reg[0] == head_trk);

  // only the front fill starts while fills are queued, and a fill starts only with a line free
  wire ok_front_only = !fill_start || count_reg == 0 || job_start_trk == slot_trk_reg[0];
  wire ok_line_free = !fill_start || free_any;

  // one fill at a time between its start and its take, and the take is that
  // fill's, made from the lookup while a line is still free
  wire ok_one_ahead = !fill_start || !ahead_open_reg;
  wire ok_take_trk = !take_valid || (ahead_open_reg && ahead_old_reg && look_trk == ahead_trk_reg &&
      is_fill[ahead_trk_reg]);
  wire ok_take_free = !take_valid || free_any;
  wire ok_done_taken = !ahead_open_reg || !job_done[ahead_trk_reg];

  // fills whose requests rose in an earlier cycle than the joining one
  reg [NUM_TRK-1:0] req_seen_reg;
  reg [NUM_TRK-1:0] older_reg[0:NUM_TRK-1];  // row t: fills that waited before t
  always @(posedge clk) begin
    req_seen_reg <= rst ? {NUM_TRK{1'b0}} : waiting;
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (rst) older_reg[t] <= {NUM_TRK{1'b0}};
      else if (waiting[t] && !req_seen_reg[t]) older_reg[t] <= req_seen_reg & waiting;
      else older_reg[t] <= older_reg[t] & waiting;
    end
  end
  wire seen_join_passes_older = join_push && |(older_reg[join_idx] & waiting & ~queued);

  // scenario flags
  wire seen_two_queued = count_reg >= 2;
  wire seen_front_taken = fill_start && count_reg >= 2;
  wire seen_late_join = join_push && count_reg != 0 && fill_start;

`ifdef FORMAL
  // ENVIRONMENT
  // Each assumption is a promise of the trackers or of the home buffer line table.
  always @* if (!started) assume (rst);
  reg [NUM_TRK-1:0] req_past_reg;
  reg [NUM_TRK*AJOB_W-1:0] kind_past_reg;
  reg [NUM_TRK*2-1:0] line_past_reg;
  reg [NUM_TRK-1:0] done_past_reg;
  reg free_past_reg;
  reg take_past_reg;
  always @(posedge clk) begin
    req_past_reg <= rst ? {NUM_TRK{1'b0}} : job_req;
    kind_past_reg <= job_kind;
    line_past_reg <= line_pick;
    done_past_reg <= job_done;
    free_past_reg <= !rst && free_any;
    take_past_reg <= take_valid;
  end

  // reads on their way back from the data buffer and the home buffer
  reg [3:0] erd_out_reg;
  reg [3:0] rd_out_reg;
  reg rd_beat_reg;  // beat of the next home buffer return
  wire erd_req = m_erd_valid && m_erd_ready;
  wire erd_ret = s_erd_valid && s_erd_ready;
  wire rd_req = m_rd_valid && m_rd_ready;
  always @(posedge clk) begin
    if (rst) begin
      erd_out_reg <= 4'd0;
      rd_out_reg <= 4'd0;
      rd_beat_reg <= 1'b0;
    end else begin
      erd_out_reg <= erd_out_reg + erd_req - erd_ret;
      rd_out_reg <= rd_out_reg + rd_req - s_rd_valid;
      if (s_rd_valid) rd_beat_reg <= !rd_beat_reg;
    end
  end

  always @* begin
    if (checking) begin
      for (t = 0; t < NUM_TRK; t = t + 1) begin
        // a tracker holds its job request, kind and line until the job is done
        if (req_past_reg[t] && !done_past_reg[t]) begin
          assume (job_req[t]);
          assume (job_kind[t*AJOB_W+:AJOB_W] == kind_past_reg[t*AJOB_W+:AJOB_W]);
          assume (line_pick[t*2+:2] == line_past_reg[t*2+:2]);
        end
      end
      // a free line is used only by the take of a fill
      if (free_past_reg && !take_past_reg) assume (free_any);
      // both buffers return only reads that were asked for, in order
      assume (!s_erd_valid || erd_out_reg != 0);
      assume (!s_rd_valid || (rd_out_reg != 0 && s_rd_tag[0] == rd_beat_reg));
    end
  end

  // PROPERTIES
  always @* begin
    if (checking) begin
      a_fill_members: assert (ok_members);
      a_fill_head: assert (ok_head);
      a_fill_join_once: assert (ok_join_once);
      a_fill_queued_waits: assert (ok_queued_waits);
      a_fill_front_only: assert (ok_front_only);
      a_fill_line_free: assert (ok_line_free);
      a_fill_position: assert (ok_positions);
      a_fill_joined: assert (ok_joined);
      a_fill_one_ahead: assert (ok_one_ahead);
      a_fill_take_trk: assert (ok_take_trk);
      a_fill_take_free: assert (ok_take_free);
      a_fill_done_taken: assert (ok_done_taken);
    end
  end

  // REACHABILITY
  always @* begin
    if (checking) begin
      c_two_queued: cover (seen_two_queued);
      c_front_taken: cover (seen_front_taken);
      c_late_join: cover (seen_late_join);
      c_join_passes_older: cover (seen_join_passes_older);
    end
  end
`endif

endmodule
