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
    job_req,
    is_fill,
    start,
    pick_idx,
    free_any,
    fill_queued_reg,
    fill_head_valid,
    fill_head_trk,
    fill_head,
    fill_queue_ready,
    join_push,
    join_idx
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK-1:0] is_fill;
  input wire start;
  input wire [TRK_W-1:0] pick_idx;
  input wire free_any;
  input wire [NUM_TRK-1:0] fill_queued_reg;
  input wire fill_head_valid;
  input wire [TRK_W-1:0] fill_head_trk;
  input wire [NUM_TRK-1:0] fill_head;
  input wire fill_queue_ready;
  input wire join_push;
  input wire [TRK_W-1:0] join_idx;

  // A tracker has one place at most, and the queue has room for every tracker.
  a_fill_join_once :
  assert property (@(posedge clk) disable iff (rst) join_push |-> !fill_queued_reg[join_idx]);
  a_fill_join_room :
  assert property (@(posedge clk) disable iff (rst) join_push |-> fill_queue_ready);

  // The head still waits for its line, so the queue never stalls on a fill that left.
  a_fill_head_waits :
  assert property (@(posedge clk) disable iff (rst)
      fill_head_valid |-> |(fill_head & job_req & is_fill) && fill_queued_reg[fill_head_trk]);

  // While fills wait in the queue, a line goes to the head's fill only.
  a_fill_in_order :
  assert property (@(posedge clk) disable iff (rst)
      start && is_fill[pick_idx] && fill_head_valid |-> pick_idx == fill_head_trk);
  a_fill_needs_line :
  assert property (@(posedge clk) disable iff (rst) start && is_fill[pick_idx] |-> free_any);

  c_fill_head_served :
  cover property (@(posedge clk) disable iff (rst) start && fill_head_valid && (pick_idx == fill_head_trk));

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
    .clk             (clk),
    .rst             (rst),
    .job_req         (job_req),
    .is_fill         (is_fill),
    .start           (start),
    .pick_idx        (pick_idx),
    .free_any        (free_any),
    .fill_queued_reg (fill_queued_reg),
    .fill_head_valid (fill_head_valid),
    .fill_head_trk   (fill_head_trk),
    .fill_head       (fill_head),
    .fill_queue_ready(fill_queue_ready),
    .join_push       (join_push),
    .join_idx        (join_idx)
);
