module mkh_fill_queue_order_sva #(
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
    job_req,
    job_kind,
    job_done,
    is_fill,
    start,
    pick_idx,
    free_any,
    take_valid,
    look_trk,
    m_erd_valid,
    m_erd_ready,
    s_erd_valid,
    s_erd_ready,
    m_rd_valid,
    m_rd_ready,
    s_rd_valid,
    s_rd_tag
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK*AJOB_W-1:0] job_kind;
  input wire [NUM_TRK-1:0] job_done;
  input wire [NUM_TRK-1:0] is_fill;
  input wire start;
  input wire [TRK_W-1:0] pick_idx;
  input wire free_any;
  input wire take_valid;
  input wire [TRK_W-1:0] look_trk;
  input wire m_erd_valid;
  input wire m_erd_ready;
  input wire s_erd_valid;
  input wire s_erd_ready;
  input wire m_rd_valid;
  input wire m_rd_ready;
  input wire s_rd_valid;
  input wire [TRK_W-1:0] s_rd_tag;

  // JOBS
  // A fill waits from the first cycle of its request until its job starts. A
  // started fill is ahead of its take until its lookup takes a line.
  reg [NUM_TRK-1:0] fill_req;
  reg [NUM_TRK-1:0] started_reg;
  reg [NUM_TRK-1:0] waiting_last_reg;
  reg ahead_open_reg;
  reg [TRK_W-1:0] ahead_trk_reg;
  reg ahead_old_reg;  // the take is due from the lookup stage on
  integer t;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      fill_req[t] = job_req[t] && (job_kind[t*AJOB_W+:AJOB_W] == AJOB_FILL);
    end
  end

  wire [NUM_TRK-1:0] waiting = fill_req & ~started_reg;
  wire [NUM_TRK-1:0] arrive = waiting & ~waiting_last_reg;
  wire fill_start = start && is_fill[pick_idx];

  always @(posedge clk) begin
    if (rst) begin
      started_reg <= {NUM_TRK{1'b0}};
      waiting_last_reg <= {NUM_TRK{1'b0}};
      ahead_open_reg <= 1'b0;
    end else begin
      waiting_last_reg <= waiting;
      if (start) started_reg[pick_idx] <= 1'b1;
      for (t = 0; t < NUM_TRK; t = t + 1) begin
        if (job_done[t]) started_reg[t] <= 1'b0;
      end
      if (take_valid) begin
        ahead_open_reg <= 1'b0;
      end
      if (fill_start) begin
        ahead_open_reg <= 1'b1;
        ahead_trk_reg <= pick_idx;
        ahead_old_reg <= 1'b0;
      end else begin
        ahead_old_reg <= 1'b1;
      end
    end
  end

  // ARRIVAL ORDER
  // Each fill keeps the cycle of its arrival. A fill may start only if no
  // waiting fill arrived before it, or in the same cycle at a lower index.
  int unsigned cycle_reg;
  int unsigned arrival_reg[NUM_TRK];
  reg older_waits;
  reg [NUM_TRK-1:0] recent_reg;  // arrived in the previous cycle

  always @(posedge clk) begin
    if (rst) begin
      cycle_reg  <= 0;
      recent_reg <= {NUM_TRK{1'b0}};
    end else begin
      cycle_reg  <= cycle_reg + 1;
      recent_reg <= arrive;
    end
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (arrive[t]) arrival_reg[t] <= cycle_reg;
    end
  end

  always @(*) begin
    older_waits = 1'b0;
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (waiting[t] && !arrive[t] && (t != pick_idx) &&
          ((arrival_reg[t] < arrival_reg[pick_idx]) ||
           ((arrival_reg[t] == arrival_reg[pick_idx]) && (t < pick_idx)))) begin
        older_waits = 1'b1;
      end
    end
  end

  a_fill_order :
  assert property (@(posedge clk) disable iff (rst) fill_start |-> !older_waits);
  a_fill_started_waited :
  assert property (@(posedge clk) disable iff (rst) fill_start |-> waiting[pick_idx] && !arrive[pick_idx]);

  // Two fills arrive within a cycle of each other while no line is free.
  wire [NUM_TRK-1:0] arrive_rest = arrive & ~(arrive & -arrive);
  wire close_pair = (|arrive) && ((|arrive_rest) || (|(recent_reg & waiting)));

  c_fill_close_arrivals :
  cover property (@(posedge clk) disable iff (rst) !free_any && close_pair);
  c_fill_same_cycle :
  cover property (@(posedge clk) disable iff (rst) |arrive_rest);

  // TAKES
  // One fill at a time is between its start and its take, and the take comes
  // from its lookup while a line is still free.
  a_fill_one_ahead :
  assert property (@(posedge clk) disable iff (rst) fill_start |-> !ahead_open_reg);
  a_fill_take_trk :
  assert property (@(posedge clk) disable iff (rst)
      take_valid |-> ahead_open_reg && ahead_old_reg && (look_trk == ahead_trk_reg) && is_fill[ahead_trk_reg]);
  a_fill_take_free :
  assert property (@(posedge clk) disable iff (rst) take_valid |-> free_any);
  a_fill_done_taken :
  assert property (@(posedge clk) disable iff (rst) ahead_open_reg |-> !job_done[ahead_trk_reg]);

  // PROMISES OF THE TRACKERS, THE LINE TABLE AND THE BUFFERS
  // The proof assumes these of the unit's inputs.
  a_fill_req_held :
  assert property (@(posedge clk) disable iff (rst)
      $past(!rst) |-> ($past(job_req & ~job_done) & ~job_req) == {NUM_TRK{1'b0}});
  a_fill_free_kept :
  assert property (@(posedge clk) disable iff (rst) $past(!rst && free_any && !take_valid) |-> free_any);

  // reads on their way back from the data buffer and the home buffer
  reg [3:0] erd_out_reg;
  reg [3:0] rd_out_reg;
  reg rd_beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      erd_out_reg <= 4'd0;
      rd_out_reg <= 4'd0;
      rd_beat_reg <= 1'b0;
    end else begin
      erd_out_reg <= erd_out_reg + 4'(m_erd_valid && m_erd_ready) - 4'(s_erd_valid && s_erd_ready);
      rd_out_reg <= rd_out_reg + 4'(m_rd_valid && m_rd_ready) - 4'(s_rd_valid);
      if (s_rd_valid) rd_beat_reg <= !rd_beat_reg;
    end
  end

  a_fill_erd_asked :
  assert property (@(posedge clk) disable iff (rst) s_erd_valid |-> erd_out_reg != 4'd0);
  a_fill_rd_asked :
  assert property (@(posedge clk) disable iff (rst) s_rd_valid |-> rd_out_reg != 4'd0 && s_rd_tag[0] == rd_beat_reg);

endmodule

bind mkh_amo_job mkh_fill_queue_order_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_fill_queue_order_sva (
    .clk        (clk),
    .rst        (rst),
    .job_req    (job_req),
    .job_kind   (job_kind),
    .job_done   (job_done),
    .is_fill    (is_fill),
    .start      (start),
    .pick_idx   (pick_idx),
    .free_any   (free_any),
    .take_valid (take_valid),
    .look_trk   (trk_reg),
    .m_erd_valid(m_erd_valid),
    .m_erd_ready(m_erd_ready),
    .s_erd_valid(s_erd_valid),
    .s_erd_ready(s_erd_ready),
    .m_rd_valid (m_rd_valid),
    .m_rd_ready (m_rd_ready),
    .s_rd_valid (s_rd_valid),
    .s_rd_tag   (s_rd_tag)
);
