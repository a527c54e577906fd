module amo_slots_hit (
    clk,
    rst,
    flush_req,
    probe_line,
    job_line,
    vc_valid,
    vc_state,
    vc_line,
    take_valid,
    fill_valid,
    fill_slot,
    fill_line,
    release_valid,
    release_slot,
    touch_valid,
    touch_slot,
    use_inc_a_valid,
    use_inc_a_slot,
    use_inc_b_valid,
    use_inc_b_slot,
    use_dec_valid,
    use_dec_slot,
    slot_busy,
    name_valid,
    refuse_valid,
    refuse_line,
    taken_valid
);

  parameter NUM_CA   = 8;
  parameter NUM_IO   = 1;
  parameter NUM_PTRS = 1;
  parameter NUM_TRK  = 16;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 4;
  parameter MAX_RD   = 14;

  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire flush_req;
  input wire [LINE_W-1:0] probe_line;
  wire probe_hit;
  wire [AMO_SLOT_W-1:0] probe_slot;
  input wire [LINE_W-1:0] job_line;
  wire job_hit;
  wire [AMO_SLOT_W-1:0] job_slot;
  input wire vc_valid;
  input wire [STATE_W-1:0] vc_state;
  input wire [LINE_W-1:0] vc_line;
  input wire take_valid;
  wire free_any;
  wire [AMO_SLOT_W-1:0] free_slot;
  input wire fill_valid;
  input wire [AMO_SLOT_W-1:0] fill_slot;
  input wire [LINE_W-1:0] fill_line;
  input wire release_valid;
  input wire [AMO_SLOT_W-1:0] release_slot;
  input wire touch_valid;
  input wire [AMO_SLOT_W-1:0] touch_slot;
  input wire use_inc_a_valid;
  input wire [AMO_SLOT_W-1:0] use_inc_a_slot;
  input wire use_inc_b_valid;
  input wire [AMO_SLOT_W-1:0] use_inc_b_slot;
  input wire use_dec_valid;
  input wire [AMO_SLOT_W-1:0] use_dec_slot;
  input wire [AMO_LINES-1:0] slot_busy;
  wire cand_valid;
  wire [LINE_W-1:0] cand_line;
  input wire name_valid;
  input wire refuse_valid;
  input wire [LINE_W-1:0] refuse_line;
  input wire taken_valid;
  wire [AMO_LINES-1:0] slot_valid;
  wire [AMO_LINES-1:0] slot_leaving;
  wire leave_start;
  wire [AMO_LINES-1:0] slot_drop;
  wire leaving_any;
  wire reserved_any;

  mkh_amo_slots #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u (
      .clk(clk),
      .rst(rst),
      .flush_req(flush_req),
      .probe_line(probe_line),
      .probe_hit(probe_hit),
      .probe_slot(probe_slot),
      .job_line(job_line),
      .job_hit(job_hit),
      .job_slot(job_slot),
      .vc_valid(vc_valid),
      .vc_state(vc_state),
      .vc_line(vc_line),
      .take_valid(take_valid),
      .free_any(free_any),
      .free_slot(free_slot),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_line(fill_line),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .touch_valid(touch_valid),
      .touch_slot(touch_slot),
      .use_inc_a_valid(use_inc_a_valid),
      .use_inc_a_slot(use_inc_a_slot),
      .use_inc_b_valid(use_inc_b_valid),
      .use_inc_b_slot(use_inc_b_slot),
      .use_dec_valid(use_dec_valid),
      .use_dec_slot(use_dec_slot),
      .slot_busy(slot_busy),
      .cand_valid(cand_valid),
      .cand_line(cand_line),
      .name_valid(name_valid),
      .refuse_valid(refuse_valid),
      .refuse_line(refuse_line),
      .taken_valid(taken_valid),
      .slot_valid(slot_valid),
      .slot_leaving(slot_leaving),
      .leave_start(leave_start),
      .slot_drop(slot_drop),
      .leaving_any(leaving_any),
      .reserved_any(reserved_any)
  );

  // RESET AND POWER-UP
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (rst);
  end

  // NO HIT BEFORE A FILL
  reg filled_reg;

  always @(posedge clk) begin
    if (rst) begin
      filled_reg <= 1'b0;
    end else if (fill_valid) begin
      filled_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!first && !filled_reg) assert (!job_hit);
  end

endmodule
