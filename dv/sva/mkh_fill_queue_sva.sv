module mkh_fill_queue_sva #(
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
    is_fill,
    start,
    pick_idx,
    free_any,
    fill_queued,
    stamp_reg,
    head_stamp_reg,
    next_stamp_reg,
    head_member,
    oldest,
    fill_ahead
);
  `include "mkh_defs.vh"

  localparam STAMP_W = TRK_W + 1;

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] is_fill;
  input wire start;
  input wire [TRK_W-1:0] pick_idx;
  input wire free_any;
  input wire [NUM_TRK-1:0] fill_queued;
  input wire [NUM_TRK*STAMP_W-1:0] stamp_reg;
  input wire [STAMP_W-1:0] head_stamp_reg;
  input wire [STAMP_W-1:0] next_stamp_reg;
  input wire [NUM_TRK-1:0] head_member;
  input wire [NUM_TRK-1:0] oldest;  // one-hot, or zero
  input wire fill_ahead;

  // GROUP STAMPS
  // Every queued fill holds a stamp of an open group, and only the head group
  // can be empty, in the cycle after its last fill was picked, while that fill
  // holds back every other.
  wire [STAMP_W-1:0] open_groups = next_stamp_reg - head_stamp_reg;
  reg stamps_open;
  integer t;

  always @(*) begin
    stamps_open = 1'b1;
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (fill_queued[t] && ((stamp_reg[t*STAMP_W+:STAMP_W] - head_stamp_reg) >= open_groups)) begin
        stamps_open = 1'b0;
      end
    end
  end

  a_fill_groups_bound :
  assert property (@(posedge clk) disable iff (rst) open_groups <= NUM_TRK);
  a_fill_groups_open :
  assert property (@(posedge clk) disable iff (rst) (|fill_queued) |-> (open_groups != 0));
  a_fill_groups_kept :
  assert property (@(posedge clk) disable iff (rst) (open_groups >= 2) |-> (|fill_queued));
  a_fill_stamps_open :
  assert property (@(posedge clk) disable iff (rst) stamps_open);
  a_fill_head_group :
  assert property (@(posedge clk) disable iff (rst) (open_groups != 0) |-> (|head_member) || fill_ahead);

  // PICK
  // A fill is picked only as the oldest one and only with a line free.
  a_fill_in_order :
  assert property (@(posedge clk) disable iff (rst)
      start && is_fill[pick_idx] |-> oldest[pick_idx]);
  a_fill_needs_line :
  assert property (@(posedge clk) disable iff (rst) start && is_fill[pick_idx] |-> free_any);

  c_fill_head_served :
  cover property (@(posedge clk) disable iff (rst) start && is_fill[pick_idx] && (open_groups >= 2));

endmodule

bind mkh_amo_job mkh_fill_queue_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_fill_queue_sva (
    .clk           (clk),
    .rst           (rst),
    .is_fill       (is_fill),
    .start         (start),
    .pick_idx      (pick_idx),
    .free_any      (free_any),
    .fill_queued   (fill_queued),
    .stamp_reg     (stamp_reg),
    .head_stamp_reg(head_stamp_reg),
    .next_stamp_reg(next_stamp_reg),
    .head_member   (head_member),
    .oldest        (oldest),
    .fill_ahead    (fill_ahead)
);
