module mkh_amo_slots_fv #(
    parameter NUM_CA   = 4,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14,
    parameter LINE_BITS = 6  // line bits left free, the rest are zero
) (
    clk,
    rst,
    flush_req,
    probe_line_pick,
    job_line_pick,
    vc_valid,
    vc_state,
    vc_line_pick,
    take_valid,
    fill_valid,
    fill_slot,
    fill_line_pick,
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
    refuse_line_pick,
    taken_valid,
    watch_pick
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire flush_req;
  input wire [LINE_BITS-1:0] probe_line_pick;
  input wire [LINE_BITS-1:0] job_line_pick;
  input wire vc_valid;
  input wire [STATE_W-1:0] vc_state;
  input wire [LINE_BITS-1:0] vc_line_pick;
  input wire take_valid;
  input wire fill_valid;
  input wire [AMO_SLOT_W-1:0] fill_slot;
  input wire [LINE_BITS-1:0] fill_line_pick;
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
  input wire name_valid;  // replacement results are free
  input wire refuse_valid;
  input wire [LINE_BITS-1:0] refuse_line_pick;
  input wire taken_valid;
  input wire [2*AMO_SLOT_W-1:0] watch_pick;  // two slots for the pairwise job, fixed after reset

  localparam USE_W = TRK_W + 1;

  wire [LINE_W-1:0] probe_line = {{(LINE_W - LINE_BITS) {1'b0}}, probe_line_pick};
  wire [LINE_W-1:0] job_line = {{(LINE_W - LINE_BITS) {1'b0}}, job_line_pick};
  wire [LINE_W-1:0] vc_line = {{(LINE_W - LINE_BITS) {1'b0}}, vc_line_pick};
  wire [LINE_W-1:0] fill_line = {{(LINE_W - LINE_BITS) {1'b0}}, fill_line_pick};
  wire [LINE_W-1:0] refuse_line = {{(LINE_W - LINE_BITS) {1'b0}}, refuse_line_pick};

  // DESIGN PORTS
  wire probe_hit;
  wire [AMO_SLOT_W-1:0] probe_slot;
  wire job_hit;
  wire [AMO_SLOT_W-1:0] job_slot;
  wire free_any;
  wire [AMO_SLOT_W-1:0] free_slot;
  wire cand_valid;
  wire [LINE_W-1:0] cand_line;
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
  ) dut (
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
      .touch_valid    (touch_valid),
      .touch_slot     (touch_slot),
      .use_inc_a_valid(use_inc_a_valid),
      .use_inc_a_slot (use_inc_a_slot),
      .use_inc_b_valid(use_inc_b_valid),
      .use_inc_b_slot (use_inc_b_slot),
      .use_dec_valid  (use_dec_valid),
      .use_dec_slot   (use_dec_slot),
      .slot_busy      (slot_busy),
      .cand_valid     (cand_valid),
      .cand_line      (cand_line),
      .name_valid     (name_valid),
      .refuse_valid   (refuse_valid),
      .refuse_line    (refuse_line),
      .taken_valid    (taken_valid),
      .slot_valid     (slot_valid),
      .slot_leaving   (slot_leaving),
      .leave_start    (leave_start),
      .slot_drop      (slot_drop),
      .leaving_any    (leaving_any),
      .reserved_any   (reserved_any)
  );

  // ABSTRACT TABLE
  wire [AMO_LINES-1:0] table_valid;
  wire [AMO_LINES-1:0] table_reserved;
  wire [AMO_LINES-1:0] table_leaving;
  wire [AMO_LINES*LINE_W-1:0] table_line;
  wire [AMO_LINES*USE_W-1:0] table_bound;
  wire table_vc_home;
  wire [AMO_LINES-1:0] table_vc_match;
  wire [AMO_LINES-1:0] table_choosable;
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
  ) model (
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
      .table_line     (table_line),
      .table_bound    (table_bound),
      .table_vc_home  (table_vc_home),
      .table_vc_match (table_vc_match),
      .table_choosable(table_choosable),
      .table_line_once(),
      .probe_vec      (probe_vec),
      .job_vec        (job_vec),
      .fill_vec       (fill_vec),
      .cand_vec       (cand_vec),
      .bound_zero     (bound_zero),
      .free_vec       (free_vec),
      .leave_now      (leave_now),
      .closing        (closing)
  );

  // LINE VIEW AND BIND ROOM
  // The slot pair and the candidate read a line by a variable slot number,
  // which an array does with a plain multiplexer.
  reg [LINE_W-1:0] line_of[0:AMO_LINES-1];
  reg [AMO_LINES-1:0] bound_room;
  integer s;

  always @* begin
    for (s = 0; s < AMO_LINES; s = s + 1) begin
      line_of[s] = table_line[s*LINE_W+:LINE_W];
      bound_room[s] = table_bound[s*USE_W+:USE_W] < NUM_TRK - 2;
    end
  end

  reg [AMO_LINES-1:0] valid_past_reg;
  always @(posedge clk) valid_past_reg <= rst ? {AMO_LINES{1'b0}} : slot_valid;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire checking = started && !rst;

  // CHECKED FACTS
  wire ok_probe_hit = !probe_hit || (probe_vec[probe_slot] && !closing[probe_slot] && !flush_req);
  wire ok_probe_miss = probe_hit || flush_req || !(|(probe_vec & ~closing));
  wire ok_job = job_hit == (|job_vec) && (!job_hit || job_vec[job_slot]);
  wire ok_free = free_any == (|free_vec) && (!free_any || free_vec[free_slot]);
  wire ok_states = slot_valid == table_valid && slot_leaving == table_leaving &&
      reserved_any == (|table_reserved) && leaving_any == (|table_leaving) && leave_start == table_vc_home;
  wire ok_cand = !cand_valid || (|cand_vec);
  wire ok_free_drops = &(~(valid_past_reg & ~slot_valid) | slot_drop);

  // one resident slot per line, read from the design's own table
  reg line_once;
  integer other;
  always @* begin
    line_once = 1'b1;
    for (s = 0; s < AMO_LINES; s = s + 1) begin
      for (other = s + 1; other < AMO_LINES; other = other + 1) begin
        if (dut.valid_reg[s] && dut.valid_reg[other] && dut.line_reg[s] == dut.line_reg[other])
          line_once = 1'b0;
      end
    end
  end
  wire ok_line_once = line_once;

  // the same for one pair of slots, chosen freely and then kept
  reg [AMO_SLOT_W-1:0] watch_a_reg;
  reg [AMO_SLOT_W-1:0] watch_b_reg;
  always @(posedge clk) begin
    if (rst) begin
      watch_a_reg <= watch_pick[0+:AMO_SLOT_W];
      watch_b_reg <= watch_pick[AMO_SLOT_W+:AMO_SLOT_W];
    end
  end
  wire ok_pair_once = watch_a_reg == watch_b_reg || !dut.valid_reg[watch_a_reg] ||
      !dut.valid_reg[watch_b_reg] || dut.line_reg[watch_a_reg] != dut.line_reg[watch_b_reg];

  // scenario flags
  wire seen_cand = cand_valid;
  wire seen_leave = |leave_now;
  wire seen_drop_release = |(valid_past_reg & ~slot_valid);
  wire seen_two_lines = table_valid[0] && table_valid[1];
  wire seen_two_taken = table_reserved[0] && table_reserved[1];
  wire seen_fill_passes = fill_valid && fill_slot == 1 && table_reserved[0];
  wire seen_release_taken = release_valid && (|table_reserved);

`ifdef FORMAL
  // ENVIRONMENT
  // Each assumption is a promise of the far-atomic engine's job unit or
  // admission, as the architecture's Far-atomic engine section describes them.
  always @* if (!started) assume (rst);
  always @* begin
    if (!rst) begin
      // a fill takes a line only while one is free, and any number of takes may be open
      assume (!take_valid || free_any);
      // a fill writes a line that was taken and not yet filled, with a line no slot holds
      assume (!fill_valid || (table_reserved[fill_slot] && !(|fill_vec)));
      // a copy and release names a resident line, in a cycle with no fill
      assume (!release_valid || (table_valid[release_slot] && !fill_valid));
      // admission binds to a probe hit, and the job unit to a job hit or to its fill
      assume (!use_inc_a_valid || (table_valid[use_inc_a_slot] && bound_room[use_inc_a_slot]));
      assume (!use_inc_b_valid || ((table_valid[use_inc_b_slot] ||
          (fill_valid && fill_slot == use_inc_b_slot)) && bound_room[use_inc_b_slot]));
      // an issue is of an atomic bound to its line
      assume (!use_dec_valid || (table_valid[use_dec_slot] && !bound_zero[use_dec_slot]));
    end
  end

  // PROPERTIES
  // The pairwise job proves that lines are unique. The table job takes that as
  // proved, so its induction step can use it in the cycle it checks.
`ifdef PAIR
  always @* begin
    if (checking) begin
      a_line_once: assert (ok_pair_once);
    end
  end
`else
  always @* if (checking) assume (ok_line_once);

  always @* begin
    if (checking) begin
      a_probe_hit: assert (ok_probe_hit);
      a_probe_miss: assert (ok_probe_miss);
      a_job_hit: assert (ok_job);
      a_free: assert (ok_free);
      a_state: assert (ok_states);
      a_cand_unbound: assert (ok_cand);
      a_free_drops: assert (ok_free_drops);
    end
  end
`endif

`ifdef PAIR
  always @* begin
    if (checking) begin
      assert (dut.valid_reg == table_valid && dut.reserved_reg == table_reserved);
      assert (!(table_valid[watch_a_reg] && table_reserved[watch_a_reg]));
      assert (!(table_valid[watch_b_reg] && table_reserved[watch_b_reg]));
      assert (!table_valid[watch_a_reg] || dut.line_reg[watch_a_reg] == line_of[watch_a_reg]);
      assert (!table_valid[watch_b_reg] || dut.line_reg[watch_b_reg] == line_of[watch_b_reg]);
    end
  end
`elsif LEMMAS
  // the design's table against the abstract one, for induction
  reg [AMO_SLOT_W-1:0] cand_slot_reg;
  always @(posedge clk) cand_slot_reg <= dut.oldest_idx;

  always @* begin
    if (checking) begin
      for (s = 0; s < AMO_LINES; s = s + 1) begin
        assert (dut.reserved_reg[s] == table_reserved[s]);
        assert (!table_valid[s] || dut.line_reg[s] == table_line[s*LINE_W+:LINE_W]);
        assert (!(table_valid[s] && table_reserved[s]));
        assert (!table_valid[s] || dut.use_reg[s] + (dut.use_inc_a_valid_reg && dut.use_inc_a_slot_reg == s)
            + (dut.use_inc_b_valid_reg && dut.use_inc_b_slot_reg == s)
            - (dut.use_dec_valid_reg && dut.use_dec_slot_reg == s) == table_bound[s*USE_W+:USE_W]);
        assert (!table_valid[s] || dut.use_reg[s] + (dut.use_inc_a_valid_reg && dut.use_inc_a_slot_reg == s)
            + (dut.use_inc_b_valid_reg && dut.use_inc_b_slot_reg == s)
            >= (dut.use_dec_valid_reg && dut.use_dec_slot_reg == s));
        assert (table_bound[s*USE_W+:USE_W] < NUM_TRK);
        assert (dut.use_coming[s] == ((dut.use_inc_a_valid_reg && dut.use_inc_a_slot_reg == s) ||
            (dut.use_inc_b_valid_reg && dut.use_inc_b_slot_reg == s)));
        assert (!table_vc_home || dut.vc_match_reg[s] == table_vc_match[s]);
        assert (!table_vc_home || !(table_vc_match[s] && table_reserved[s]));
      end
      assert (dut.vc_home_reg == table_vc_home);
      assert (dut.probe_match == probe_vec && dut.job_match == job_vec);
      assert (!cand_valid || (table_choosable[cand_slot_reg] && line_of[cand_slot_reg] == cand_line));
    end
  end
`endif

  // REACHABILITY
  always @* begin
    if (checking) begin
      c_cand: cover (seen_cand);
      c_leave: cover (seen_leave);
      c_drop_release: cover (seen_drop_release);
      c_two_lines: cover (seen_two_lines && cand_valid);
      c_two_taken: cover (seen_two_taken);
      c_fill_passes: cover (seen_fill_passes);
      c_release_taken: cover (seen_release_taken);
    end
  end
`endif

endmodule
