module mkh_amo_slots_sva #(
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
    flush_req,
    probe_line,
    probe_hit,
    probe_slot,
    job_line,
    job_hit,
    job_slot,
    vc_valid,
    vc_state,
    vc_line,
    take_valid,
    free_any,
    free_slot,
    fill_valid,
    fill_slot,
    fill_line,
    release_valid,
    release_slot,
    use_inc_a_valid,
    use_inc_a_slot,
    use_inc_b_valid,
    use_inc_b_slot,
    use_dec_valid,
    use_dec_slot,
    slot_busy,
    cand_valid,
    cand_line,
    slot_valid,
    slot_leaving,
    slot_drop,
    leave_start,
    leaving_any,
    reserved_any
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire flush_req;
  input wire [LINE_W-1:0] probe_line;
  input wire probe_hit;
  input wire [AMO_SLOT_W-1:0] probe_slot;
  input wire [LINE_W-1:0] job_line;
  input wire job_hit;
  input wire [AMO_SLOT_W-1:0] job_slot;
  input wire vc_valid;
  input wire [STATE_W-1:0] vc_state;
  input wire [LINE_W-1:0] vc_line;
  input wire take_valid;
  input wire free_any;
  input wire [AMO_SLOT_W-1:0] free_slot;
  input wire fill_valid;
  input wire [AMO_SLOT_W-1:0] fill_slot;
  input wire [LINE_W-1:0] fill_line;
  input wire release_valid;
  input wire [AMO_SLOT_W-1:0] release_slot;
  input wire use_inc_a_valid;
  input wire [AMO_SLOT_W-1:0] use_inc_a_slot;
  input wire use_inc_b_valid;
  input wire [AMO_SLOT_W-1:0] use_inc_b_slot;
  input wire use_dec_valid;
  input wire [AMO_SLOT_W-1:0] use_dec_slot;
  input wire [AMO_LINES-1:0] slot_busy;
  input wire cand_valid;
  input wire [LINE_W-1:0] cand_line;
  input wire [AMO_LINES-1:0] slot_valid;
  input wire [AMO_LINES-1:0] slot_leaving;
  input wire [AMO_LINES-1:0] slot_drop;
  input wire leave_start;
  input wire leaving_any;
  input wire reserved_any;

  // ABSTRACT TABLE
  wire [AMO_LINES-1:0] table_valid;
  wire [AMO_LINES-1:0] table_reserved;
  wire [AMO_LINES-1:0] table_leaving;
  wire table_vc_home;
  wire line_once;
  wire [AMO_LINES-1:0] probe_vec;
  wire [AMO_LINES-1:0] job_vec;
  wire [AMO_LINES-1:0] fill_vec;
  wire [AMO_LINES-1:0] cand_vec;
  wire [AMO_LINES-1:0] bound_zero;
  wire [AMO_LINES-1:0] free_vec;
  wire [AMO_LINES-1:0] leave_now;
  wire [AMO_LINES-1:0] closing;

  mkh_amo_slots_model #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_model (
      .clk            (clk),
      .rst            (rst),
      .flush_req      (flush_req),
      .probe_line     (probe_line),
      .job_line       (job_line),
      .vc_valid       (vc_valid),
      .vc_state       (vc_state),
      .vc_line        (vc_line),
      .take_valid     (take_valid),
      .free_slot      (free_slot),
      .fill_valid     (fill_valid),
      .fill_slot      (fill_slot),
      .fill_line      (fill_line),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .use_inc_a_valid(use_inc_a_valid),
      .use_inc_a_slot (use_inc_a_slot),
      .use_inc_b_valid(use_inc_b_valid),
      .use_inc_b_slot (use_inc_b_slot),
      .use_dec_valid  (use_dec_valid),
      .use_dec_slot   (use_dec_slot),
      .slot_busy      (slot_busy),
      .cand_line      (cand_line),
      .table_valid    (table_valid),
      .table_reserved (table_reserved),
      .table_leaving  (table_leaving),
      .table_line     (),
      .table_bound    (),
      .table_vc_home  (table_vc_home),
      .table_vc_match (),
      .table_choosable(),
      .table_line_once(line_once),
      .probe_vec      (probe_vec),
      .job_vec        (job_vec),
      .fill_vec       (fill_vec),
      .cand_vec       (cand_vec),
      .bound_zero     (bound_zero),
      .free_vec       (free_vec),
      .leave_now      (leave_now),
      .closing        (closing)
  );

  // RESIDENT LINES
  // A line sits in one slot at most, and the CAM answers from that slot.
  a_slots_line_once :
  assert property (@(posedge clk) disable iff (rst) line_once);
  a_slots_state :
  assert property (@(posedge clk) disable iff (rst)
      slot_valid == table_valid && slot_leaving == table_leaving && leave_start == table_vc_home
      && leaving_any == |table_leaving && reserved_any == |table_reserved);
  a_slots_probe_hit :
  assert property (@(posedge clk) disable iff (rst)
      probe_hit |-> probe_vec[probe_slot] && !closing[probe_slot] && !flush_req);
  a_slots_probe_miss :
  assert property (@(posedge clk) disable iff (rst) !flush_req && |(probe_vec & ~closing) |-> probe_hit);
  a_slots_job_hit :
  assert property (@(posedge clk) disable iff (rst) job_hit == |job_vec && (!job_hit || job_vec[job_slot]));
  a_slots_free :
  assert property (@(posedge clk) disable iff (rst)
      free_any == |free_vec && (!free_any || free_vec[free_slot]));

  // FREEING
  // The replacement candidate had no atomic bound when it was chosen, and a line
  // that leaves drops the atomics still bound to it.
  a_slots_cand_unbound :
  assert property (@(posedge clk) disable iff (rst) cand_valid && $past(!rst) |-> |cand_vec);
  a_slots_free_drops :
  assert property (@(posedge clk) disable iff (rst) $past(!rst) |-> ~($past(slot_valid) & ~slot_valid & ~slot_drop) == {AMO_LINES{1'b1}});

  // PROMISES OF THE ENGINE
  // The proof assumes these of the slot inputs. Several takes can be open at
  // once, and their fills come back in any order.
  a_slots_take_free :
  assert property (@(posedge clk) disable iff (rst) take_valid |-> free_any);
  a_slots_fill_taken :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> table_reserved[fill_slot] && !(|fill_vec));
  a_slots_release_resident :
  assert property (@(posedge clk) disable iff (rst) release_valid |-> table_valid[release_slot] && !fill_valid);
  a_slots_bind_probe_resident :
  assert property (@(posedge clk) disable iff (rst) use_inc_a_valid |-> table_valid[use_inc_a_slot]);
  a_slots_bind_job_resident :
  assert property (@(posedge clk) disable iff (rst)
      use_inc_b_valid |-> table_valid[use_inc_b_slot] || (fill_valid && (fill_slot == use_inc_b_slot)));
  a_slots_issue_bound :
  assert property (@(posedge clk) disable iff (rst)
      use_dec_valid |-> table_valid[use_dec_slot] && !bound_zero[use_dec_slot]);

  c_slots_cand :
  cover property (@(posedge clk) disable iff (rst) cand_valid);
  c_slots_leave :
  cover property (@(posedge clk) disable iff (rst) |leave_now);

endmodule

bind mkh_amo_slots mkh_amo_slots_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_amo_slots_sva (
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
    .use_inc_a_valid(use_inc_a_valid),
    .use_inc_a_slot (use_inc_a_slot),
    .use_inc_b_valid(use_inc_b_valid),
    .use_inc_b_slot (use_inc_b_slot),
    .use_dec_valid  (use_dec_valid),
    .use_dec_slot   (use_dec_slot),
    .slot_busy      (slot_busy),
    .cand_valid     (cand_valid),
    .cand_line      (cand_line),
    .slot_valid     (slot_valid),
    .slot_leaving   (slot_leaving),
    .slot_drop      (slot_drop),
    .leave_start    (leave_start),
    .leaving_any    (leaving_any),
    .reserved_any   (reserved_any)
);
