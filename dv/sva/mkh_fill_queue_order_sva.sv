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
    job_done,
    is_fill,
    start,
    pick_idx,
    free_any,
    take_valid,
    look_trk,
    fill_queued_reg,
    fill_head_valid,
    fill_head_trk,
    join_push,
    join_idx,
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

  localparam COUNT_W = $clog2(NUM_TRK + 1);

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK-1:0] job_done;
  input wire [NUM_TRK-1:0] is_fill;
  input wire start;
  input wire [TRK_W-1:0] pick_idx;
  input wire free_any;
  input wire take_valid;
  input wire [TRK_W-1:0] look_trk;
  input wire [NUM_TRK-1:0] fill_queued_reg;
  input wire fill_head_valid;
  input wire [TRK_W-1:0] fill_head_trk;
  input wire join_push;
  input wire [TRK_W-1:0] join_idx;
  input wire m_erd_valid;
  input wire m_erd_ready;
  input wire s_erd_valid;
  input wire s_erd_ready;
  input wire m_rd_valid;
  input wire m_rd_ready;
  input wire s_rd_valid;
  input wire [TRK_W-1:0] s_rd_tag;

  // JOBS
  // A started fill is ahead of its take until its lookup takes a line. Jobs of
  // other kinds and fills past their take overlap it freely.
  reg [NUM_TRK-1:0] started_reg;
  reg ahead_open_reg;
  reg [TRK_W-1:0] ahead_trk_reg;
  reg ahead_old_reg;  // the take is due from the lookup stage on
  integer t;

  always @(posedge clk) begin
    if (rst) begin
      started_reg <= {NUM_TRK{1'b0}};
      ahead_open_reg <= 1'b0;
    end else begin
      if (start) started_reg[pick_idx] <= 1'b1;
      for (t = 0; t < NUM_TRK; t = t + 1) begin
        if (job_done[t]) started_reg[t] <= 1'b0;
      end
      if (take_valid) begin
        ahead_open_reg <= 1'b0;
      end
      if (start && is_fill[pick_idx]) begin
        ahead_open_reg <= 1'b1;
        ahead_trk_reg <= pick_idx;
        ahead_old_reg <= 1'b0;
      end else begin
        ahead_old_reg <= 1'b1;
      end
    end
  end

  wire [NUM_TRK-1:0] waiting = job_req & is_fill & ~started_reg;

  // ABSTRACT QUEUE
  // Joins enter at the back, and a starting fill leaves from wherever it is.
  reg [TRK_W-1:0] place_reg[0:NUM_TRK];
  reg [COUNT_W-1:0] count_reg;
  reg [NUM_TRK-1:0] member;
  reg [COUNT_W-1:0] position[0:NUM_TRK-1];
  integer p;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      member[t] = 1'b0;
      position[t] = {COUNT_W{1'b0}};
      for (p = 0; p < NUM_TRK; p = p + 1) begin
        if ((p < count_reg) && (place_reg[p] == t)) begin
          member[t] = 1'b1;
          position[t] = p[COUNT_W-1:0];
        end
      end
    end
  end

  wire leave_any = start && member[pick_idx];
  wire [COUNT_W-1:0] leave_pos = position[pick_idx];
  wire fill_start = start && is_fill[pick_idx];

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      for (p = 0; p < NUM_TRK; p = p + 1) begin
        if (leave_any && (p >= leave_pos)) place_reg[p] <= place_reg[p+1];
      end
      if (join_push) place_reg[count_reg-COUNT_W'(leave_any)] <= join_idx;
      count_reg <= count_reg + COUNT_W'(join_push) - COUNT_W'(leave_any);
    end
  end

  // LINES GIVEN SINCE EACH JOIN
  reg [COUNT_W-1:0] takes_reg[0:NUM_TRK-1];
  reg [COUNT_W-1:0] ahead_reg[0:NUM_TRK-1];
  reg [7:0] unplaced_reg[0:NUM_TRK-1];
  wire queue_open = !free_any || fill_head_valid;

  always @(posedge clk) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (join_push && (join_idx == t)) begin
        takes_reg[t] <= {COUNT_W{1'b0}};
        ahead_reg[t] <= count_reg - COUNT_W'(leave_any);
      end else if (fill_start && member[t]) begin
        takes_reg[t] <= takes_reg[t] + 1'b1;
      end
      if (rst || !waiting[t] || fill_queued_reg[t] || !queue_open) begin
        unplaced_reg[t] <= 8'd0;
      end else if (unplaced_reg[t] != 8'hff) begin
        unplaced_reg[t] <= unplaced_reg[t] + 8'd1;
      end
    end
  end

  reg ok_members;
  reg ok_positions;
  reg ok_joined;
  always @(*) begin
    ok_members = 1'b1;
    ok_positions = 1'b1;
    ok_joined = 1'b1;
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (member[t] != fill_queued_reg[t]) ok_members = 1'b0;
      if (member[t] && (position[t] + takes_reg[t] != ahead_reg[t])) ok_positions = 1'b0;
      if (fill_queued_reg[t] && !waiting[t]) ok_members = 1'b0;
      if (unplaced_reg[t] > NUM_TRK + 1) ok_joined = 1'b0;
    end
  end

  // ORDER
  // The queue holds each waiting fill once, in join order, and its head is the front.
  a_fill_members :
  assert property (@(posedge clk) disable iff (rst) ok_members);
  a_fill_join_waits :
  assert property (@(posedge clk) disable iff (rst) join_push |-> waiting[join_idx] && !fill_queued_reg[join_idx]);
  a_fill_head :
  assert property (@(posedge clk) disable iff (rst)
      fill_head_valid == (count_reg != 0) && (!fill_head_valid || (place_reg[0] == fill_head_trk)));
  a_fill_front_only :
  assert property (@(posedge clk) disable iff (rst)
      fill_start && (count_reg != 0) |-> pick_idx == place_reg[0]);

  // SERVICE
  // A fill with k fills ahead when it joined is served by the (k + 1)th line given
  // to the queue, and a waiting fill joins within NUM_TRK + 1 cycles of an open
  // queue, one of them for the job unit's input register.
  a_fill_position :
  assert property (@(posedge clk) disable iff (rst) ok_positions);
  a_fill_joined :
  assert property (@(posedge clk) disable iff (rst) ok_joined);

  // TAKES
  // One fill at a time is between its start and its take, and the take comes
  // from its lookup while a line is still free.
  a_fill_one_ahead :
  assert property (@(posedge clk) disable iff (rst) start && is_fill[pick_idx] |-> !ahead_open_reg);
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

  c_fill_front_served :
  cover property (@(posedge clk) disable iff (rst) fill_start && (count_reg >= 2));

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
    .clk            (clk),
    .rst            (rst),
    .job_req        (job_req),
    .job_done       (job_done),
    .is_fill        (is_fill),
    .start          (start),
    .pick_idx       (pick_idx),
    .free_any       (free_any),
    .take_valid     (take_valid),
    .look_trk       (trk_reg),
    .fill_queued_reg(fill_queued_reg),
    .fill_head_valid(fill_head_valid),
    .fill_head_trk  (fill_head_trk),
    .join_push      (join_push),
    .join_idx       (join_idx),
    .m_erd_valid    (m_erd_valid),
    .m_erd_ready    (m_erd_ready),
    .s_erd_valid    (s_erd_valid),
    .s_erd_ready    (s_erd_ready),
    .m_rd_valid     (m_rd_valid),
    .m_rd_ready     (m_rd_ready),
    .s_rd_valid     (s_rd_valid),
    .s_rd_tag       (s_rd_tag)
);
