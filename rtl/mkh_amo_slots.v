// Home buffer lines: resident-line CAM, slot states, use counts and LRU choice.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_amo_slots #(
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
    touch_valid,
    touch_slot,
    use_inc_a_valid,
    use_inc_a_slot,
    use_inc_b_valid,
    use_inc_b_slot,
    use_dec_valid,
    use_dec_slot,
    slot_busy,
    cand_valid,
    cand_line,
    name_valid,
    refuse_valid,
    refuse_line,
    taken_valid,
    slot_valid,
    slot_leaving,
    leave_start,
    slot_drop,
    leaving_any,
    reserved_any
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam USE_W = TRK_W + 1;

  input wire clk;
  input wire rst;
  input wire flush_req;

  // admission probe
  input wire [LINE_W-1:0] probe_line;
  output wire probe_hit;
  output wire [AMO_SLOT_W-1:0] probe_slot;

  // job probe
  input wire [LINE_W-1:0] job_line;
  output wire job_hit;
  output wire [AMO_SLOT_W-1:0] job_slot;

  // victims of home-owned entries
  input wire vc_valid;
  input wire [STATE_W-1:0] vc_state;
  input wire [LINE_W-1:0] vc_line;

  // slot life
  input wire take_valid;
  output wire free_any;
  output wire [AMO_SLOT_W-1:0] free_slot;
  input wire fill_valid;
  input wire [AMO_SLOT_W-1:0] fill_slot;
  input wire [LINE_W-1:0] fill_line;
  input wire release_valid;
  input wire [AMO_SLOT_W-1:0] release_slot;

  // use and recency
  input wire touch_valid;
  input wire [AMO_SLOT_W-1:0] touch_slot;
  input wire use_inc_a_valid;
  input wire [AMO_SLOT_W-1:0] use_inc_a_slot;
  input wire use_inc_b_valid;
  input wire [AMO_SLOT_W-1:0] use_inc_b_slot;
  input wire use_dec_valid;
  input wire [AMO_SLOT_W-1:0] use_dec_slot;
  input wire [AMO_LINES-1:0] slot_busy;

  // replacement candidate
  output reg cand_valid;
  output reg [LINE_W-1:0] cand_line;
  input wire name_valid;  // the candidate is sent to the directory
  input wire refuse_valid;  // the directory refused it for its entry
  input wire [LINE_W-1:0] refuse_line;
  input wire taken_valid;  // the directory took a replacement

  // state out
  output wire [AMO_LINES-1:0] slot_valid;
  output wire [AMO_LINES-1:0] slot_leaving;
  output wire leave_start;  // a line may start to leave this cycle
  output reg [AMO_LINES-1:0] slot_drop;
  output wire leaving_any;
  output wire reserved_any;

  // STATE
  reg [AMO_LINES-1:0] valid_reg;
  reg [AMO_LINES-1:0] reserved_reg;
  reg [AMO_LINES-1:0] leaving_reg;
  reg [LINE_W-1:0] line_reg[0:AMO_LINES-1];
  reg [USE_W-1:0] use_reg[0:AMO_LINES-1];
  reg [AMO_LINES-1:0] newer_reg[0:AMO_LINES-1];  // row i: slots that i was used after

  wire [AMO_LINES-1:0] closing;  // leaving now or from this cycle

  // CAM
  reg [AMO_LINES-1:0] probe_match;
  reg [AMO_LINES-1:0] job_match;
  reg [AMO_LINES-1:0] vc_match;
  integer i;

  always @(*) begin
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      probe_match[i] = valid_reg[i] && (line_reg[i] == probe_line);
      job_match[i] = valid_reg[i] && (line_reg[i] == job_line);
      vc_match[i] = valid_reg[i] && (line_reg[i] == vc_line);
    end
  end

  // Every valid line is unique, so the matches are one-hot and OR into an index.
  reg [AMO_SLOT_W-1:0] probe_idx;
  reg [AMO_SLOT_W-1:0] job_idx;

  always @(*) begin
    probe_idx = {AMO_SLOT_W{1'b0}};
    job_idx = {AMO_SLOT_W{1'b0}};
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      if (probe_match[i]) probe_idx = probe_idx | i[AMO_SLOT_W-1:0];
      if (job_match[i]) job_idx = job_idx | i[AMO_SLOT_W-1:0];
    end
  end

  assign probe_hit = |(probe_match & ~closing) && !flush_req;
  assign probe_slot = probe_idx;
  assign job_hit = |job_match;
  assign job_slot = job_idx;

  // FREE SLOT
  wire [AMO_LINES-1:0] free_vec = ~valid_reg & ~reserved_reg;
  reg [AMO_SLOT_W-1:0] free_idx;

  always @(*) begin
    free_idx = {AMO_SLOT_W{1'b0}};
    for (i = AMO_LINES - 1; i >= 0; i = i - 1) begin
      if (free_vec[i]) free_idx = i[AMO_SLOT_W-1:0];
    end
  end

  assign free_any  = |free_vec;
  assign free_slot = free_idx;

  // SLOT STATE
  // A victim of a home-owned entry marks its line leaving one cycle after D4.
  reg vc_home_reg;
  reg [AMO_LINES-1:0] vc_match_reg;

  always @(posedge clk) begin
    if (rst) begin
      vc_home_reg <= 1'b0;
    end else begin
      vc_home_reg <= vc_valid && (vc_state == DIR_HOME);
    end
    vc_match_reg <= vc_match;
  end

  wire [AMO_LINES-1:0] leave_now = vc_home_reg ? (vc_match_reg & ~leaving_reg) : {AMO_LINES{1'b0}};
  assign closing = leaving_reg | leave_now;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {AMO_LINES{1'b0}};
      reserved_reg <= {AMO_LINES{1'b0}};
      leaving_reg <= {AMO_LINES{1'b0}};
      slot_drop <= {AMO_LINES{1'b0}};
    end else begin
      slot_drop <= leave_now;
      for (i = 0; i < AMO_LINES; i = i + 1) begin
        if (take_valid && (free_idx == i[AMO_SLOT_W-1:0])) begin
          reserved_reg[i] <= 1'b1;
        end
        if (fill_valid && (fill_slot == i[AMO_SLOT_W-1:0])) begin
          reserved_reg[i] <= 1'b0;
          valid_reg[i] <= 1'b1;
          leaving_reg[i] <= 1'b0;
        end
        if (leave_now[i]) begin
          leaving_reg[i] <= 1'b1;
        end
        if (release_valid && (release_slot == i[AMO_SLOT_W-1:0])) begin
          valid_reg[i] <= 1'b0;
          leaving_reg[i] <= 1'b0;
          slot_drop[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      if (fill_valid && (fill_slot == i[AMO_SLOT_W-1:0])) begin
        line_reg[i] <= fill_line;
      end
    end
  end

  // USE COUNTS
  // Trackers bound to a line and not yet issued. A fill starts the count again,
  // with the filling tracker bound in the same cycle. A line that leaves drops
  // its trackers, so a stale count ends with the next fill.
  // Binds and issue picks reach the counts one cycle late, which keeps the
  // admission decision and the pick off the counters. A line with a bind on its
  // way is held out of the replacement choice, and a late issue only holds a
  // line back for a cycle. A late event that meets a fill of its slot belongs
  // to the line that left, and the fill drops it.
  reg use_inc_a_valid_reg;
  reg [AMO_SLOT_W-1:0] use_inc_a_slot_reg;
  reg use_inc_b_valid_reg;
  reg [AMO_SLOT_W-1:0] use_inc_b_slot_reg;
  reg use_dec_valid_reg;
  reg [AMO_SLOT_W-1:0] use_dec_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      use_inc_a_valid_reg <= 1'b0;
      use_inc_b_valid_reg <= 1'b0;
      use_dec_valid_reg <= 1'b0;
    end else begin
      use_inc_a_valid_reg <= use_inc_a_valid;
      use_inc_b_valid_reg <= use_inc_b_valid;
      use_dec_valid_reg <= use_dec_valid;
    end
    use_inc_a_slot_reg <= use_inc_a_slot;
    use_inc_b_slot_reg <= use_inc_b_slot;
    use_dec_slot_reg <= use_dec_slot;
  end

  reg [USE_W-1:0] use_next[0:AMO_LINES-1];
  reg [AMO_LINES-1:0] use_coming;  // a bind on its way to the count
  reg use_fill;
  reg use_inc_a;
  reg use_inc_b;
  reg use_dec;

  always @(*) begin
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      use_fill = fill_valid && (fill_slot == i[AMO_SLOT_W-1:0]);
      use_inc_a = use_inc_a_valid_reg && (use_inc_a_slot_reg == i[AMO_SLOT_W-1:0]);
      use_inc_b = use_inc_b_valid_reg && (use_inc_b_slot_reg == i[AMO_SLOT_W-1:0]);
      use_dec = use_dec_valid_reg && (use_dec_slot_reg == i[AMO_SLOT_W-1:0]);
      use_coming[i] = use_inc_a || use_inc_b;
      use_next[i] = use_fill ? {USE_W{1'b0}} : (use_reg[i]
          + {{(USE_W - 1) {1'b0}}, use_inc_a}
          + {{(USE_W - 1) {1'b0}}, use_inc_b}
          - {{(USE_W - 1) {1'b0}}, use_dec});
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      if (rst) begin
        use_reg[i] <= {USE_W{1'b0}};
      end else begin
        use_reg[i] <= use_next[i];
      end
    end
  end

  // RECENCY
  // A use reaches the recency rows one cycle late, which keeps the issue pick
  // off the row update. The touched line cannot be a candidate meanwhile,
  // because it is busy in the issue stage or still holds its filling tracker.
  reg touch_valid_reg;
  reg [AMO_SLOT_W-1:0] touch_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      touch_valid_reg <= 1'b0;
    end else begin
      touch_valid_reg <= touch_valid;
    end
    touch_slot_reg <= touch_slot;
  end

  always @(posedge clk) begin
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      if (rst) begin
        newer_reg[i] <= {AMO_LINES{1'b0}};
      end else if (touch_valid_reg) begin
        if (touch_slot_reg == i[AMO_SLOT_W-1:0]) begin
          newer_reg[i] <= ~({{(AMO_LINES - 1) {1'b0}}, 1'b1} << i);
        end else begin
          newer_reg[i] <= newer_reg[i] & ~({{(AMO_LINES - 1) {1'b0}}, 1'b1} << touch_slot_reg);
        end
      end
    end
  end

  // REPLACEMENT CANDIDATE
  // Registered, so it can be a cycle old. The directory checks it again.
  // A line refused for its entry is passed over until a replacement is taken or
  // every other candidate has been refused too. The least recently used line would
  // otherwise be named again after each refusal for as long as its entry is held.
  // Refusals are forgotten once a replacement is taken, so a line whose hold has
  // ended is not kept from replacement.
  reg [AMO_LINES-1:0] eligible;
  reg [AMO_LINES-1:0] oldest;
  reg [AMO_SLOT_W-1:0] oldest_idx;
  reg [AMO_LINES-1:0] refused_reg;
  reg [AMO_SLOT_W-1:0] cand_slot_reg;
  reg [AMO_SLOT_W-1:0] named_slot_reg;
  wire [AMO_LINES-1:0] candidate = eligible & ~refused_reg;
  wire round_over = (|eligible) && !(|candidate);

  always @(*) begin
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      eligible[i] = valid_reg[i] && !closing[i] && !slot_busy[i] && !use_coming[i]
          && (flush_req || (use_reg[i] == {USE_W{1'b0}}));
    end
    for (i = 0; i < AMO_LINES; i = i + 1) begin
      oldest[i] = candidate[i] && !(|(newer_reg[i] & candidate));
    end
    oldest_idx = {AMO_SLOT_W{1'b0}};
    for (i = AMO_LINES - 1; i >= 0; i = i - 1) begin
      if (oldest[i]) oldest_idx = i[AMO_SLOT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cand_valid <= 1'b0;
    end else begin
      cand_valid <= |oldest;
    end
    cand_line <= line_reg[oldest_idx];
    cand_slot_reg <= oldest_idx;
  end

  // REFUSED LINES
  // The refusal counts only while the named slot still holds the refused line.
  wire refuse_match = refuse_valid && valid_reg[named_slot_reg]
      && (line_reg[named_slot_reg] == refuse_line);

  always @(posedge clk) begin
    if (name_valid) begin
      named_slot_reg <= cand_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      refused_reg <= {AMO_LINES{1'b0}};
    end else begin
      for (i = 0; i < AMO_LINES; i = i + 1) begin
        if (round_over || taken_valid) begin
          refused_reg[i] <= 1'b0;
        end
        if (refuse_match && (named_slot_reg == i[AMO_SLOT_W-1:0])) begin
          refused_reg[i] <= 1'b1;
        end
        if ((fill_valid && (fill_slot == i[AMO_SLOT_W-1:0]))
            || (release_valid && (release_slot == i[AMO_SLOT_W-1:0]))) begin
          refused_reg[i] <= 1'b0;
        end
      end
    end
  end

  // STATE OUT
  assign slot_valid = valid_reg;
  assign slot_leaving = leaving_reg;
  assign leave_start = vc_home_reg;
  assign leaving_any = |leaving_reg;
  assign reserved_any = |reserved_reg;

endmodule
