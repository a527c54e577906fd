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

  // ORDER STATE OF THE UNIT
  // Fills have no ports of their own between arrival and pick, so the group
  // stamps are read inside the unit.
  localparam STAMP_W = TRK_W + 1;
  wire [NUM_TRK-1:0] unit_queued = dut.fill_queued;
  wire [NUM_TRK-1:0] unit_seen = dut.fill_seen_reg;
  wire [NUM_TRK*STAMP_W-1:0] unit_stamp = dut.stamp_reg;
  wire [STAMP_W-1:0] head_stamp = dut.head_stamp_reg;
  wire [STAMP_W-1:0] next_stamp = dut.next_stamp_reg;
  wire head_found = |dut.head_member;
  wire [NUM_TRK-1:0] unit_req = dut.req_reg;
  wire [NUM_TRK-1:0] unit_fill = dut.is_fill;
  wire [NUM_TRK-1:0] unit_serving = dut.serving_reg;
  wire [STAMP_W-1:0] open_groups = next_stamp - head_stamp;

  // JOBS SEEN AT THE PORTS
  // A fill waits from the first cycle of its request until its job starts. It
  // then takes a line from the lookup stage, at least two cycles after the start.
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
  wire fill_start = job_start && is_fill[job_start_trk];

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
      if (fill_start) begin
        ahead_open_reg <= 1'b1;
        ahead_trk_reg <= job_start_trk;
        ahead_old_reg <= 1'b0;
      end else begin
        ahead_old_reg <= 1'b1;
      end
    end
  end

  wire [NUM_TRK-1:0] waiting = job_req & is_fill & ~started_reg;

  // ARRIVAL ORDER
  // ahead_reg[t] holds the fills that arrived before t, or in the same cycle at
  // a lower index, while they still wait.
  reg [NUM_TRK-1:0] waiting_last_reg;
  reg [NUM_TRK-1:0] ahead_reg[0:NUM_TRK-1];
  reg [NUM_TRK-1:0] recent_reg;  // arrived in the previous cycle
  wire [NUM_TRK-1:0] arrive = waiting & ~waiting_last_reg;
  integer u;

  always @(posedge clk) begin
    if (rst) begin
      waiting_last_reg <= {NUM_TRK{1'b0}};
      recent_reg <= {NUM_TRK{1'b0}};
    end else begin
      waiting_last_reg <= waiting;
      recent_reg <= arrive;
    end
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (rst) begin
        ahead_reg[t] <= {NUM_TRK{1'b0}};
      end else if (arrive[t]) begin
        for (u = 0; u < NUM_TRK; u = u + 1) begin
          ahead_reg[t][u] <= waiting[u] && (!arrive[u] || u < t);
        end
      end else begin
        ahead_reg[t] <= ahead_reg[t] & waiting;
      end
    end
  end

  wire older_waits = |(ahead_reg[job_start_trk] & waiting);

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire checking = started && !rst;

  // CHECKED FACTS
  // The unit sees each request one cycle after the port, so a fill that waits
  // at the port and has not just arrived is a fill of the unit, queued or new.
  reg ok_stamps_open;
  reg ok_unit_view;
  reg ok_stamp_order;
  always @* begin
    ok_stamps_open = 1'b1;
    ok_unit_view = 1'b1;
    ok_stamp_order = 1'b1;
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (unit_queued[t] && ((unit_stamp[t*STAMP_W+:STAMP_W] - head_stamp) >= open_groups))
        ok_stamps_open = 1'b0;
      if ((waiting[t] && !arrive[t]) != (unit_req[t] && unit_fill[t] && !unit_serving[t]))
        ok_unit_view = 1'b0;
      if (unit_queued[t] != (waiting[t] && !arrive[t] && !recent_reg[t]))
        ok_unit_view = 1'b0;
      for (u = 0; u < NUM_TRK; u = u + 1) begin
        if (unit_queued[t] && unit_queued[u] && (u != t) &&
            ahead_reg[t][u] != (((unit_stamp[u*STAMP_W+:STAMP_W] - head_stamp) <
                                 (unit_stamp[t*STAMP_W+:STAMP_W] - head_stamp)) ||
                                ((unit_stamp[u*STAMP_W+:STAMP_W] == unit_stamp[t*STAMP_W+:STAMP_W]) && u < t)))
          ok_stamp_order = 1'b0;
      end
    end
  end

  wire ok_line_free = !fill_start || free_any;

  // one fill at a time between its start and its take, and the take is that
  // fill's, made from the lookup while a line is still free
  wire ok_one_ahead = !fill_start || !ahead_open_reg;
  wire ok_take_trk = !take_valid || (ahead_open_reg && ahead_old_reg && look_trk == ahead_trk_reg &&
      is_fill[ahead_trk_reg]);
  wire ok_take_free = !take_valid || free_any;
  wire ok_done_taken = !ahead_open_reg || !job_done[ahead_trk_reg];

  // scenario flags
  wire [NUM_TRK-1:0] arrive_rest = arrive & ~(arrive & -arrive);
  wire seen_close_wait = !free_any && (|arrive) && ((|arrive_rest) || (|(recent_reg & waiting)));
  wire seen_two_groups = open_groups >= 2;
  wire seen_older_first = fill_start && open_groups >= 2 && |(waiting & ~ahead_reg[job_start_trk]
      & ~(1 << job_start_trk));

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
      a_fill_order: assert (!fill_start || !older_waits);
      a_fill_started_waited: assert (!fill_start || (waiting[job_start_trk] && !arrive[job_start_trk]));
      a_fill_line_free: assert (ok_line_free);
      a_fill_one_ahead: assert (ok_one_ahead);
      a_fill_take_trk: assert (ok_take_trk);
      a_fill_take_free: assert (ok_take_free);
      a_fill_done_taken: assert (ok_done_taken);
      a_fill_groups_bound: assert (open_groups <= NUM_TRK);
      a_fill_groups_open: assert (!(|unit_queued) || open_groups != 0);
      a_fill_groups_kept: assert (open_groups < 2 || (|unit_queued));
      a_fill_head_group: assert (open_groups == 0 || head_found || dut.fill_ahead);
      a_fill_stamps_open: assert (ok_stamps_open);
      a_fill_unit_view: assert (ok_unit_view);
      a_fill_stamp_order: assert (ok_stamp_order);
    end
  end

  // REACHABILITY
  always @* begin
    if (checking) begin
      c_close_wait: cover (seen_close_wait);
      c_two_groups: cover (seen_two_groups);
      c_older_first: cover (seen_older_first);
    end
  end
`endif

endmodule
