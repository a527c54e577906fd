module mkh_amo_slots_model #(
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
    job_line,
    vc_valid,
    vc_state,
    vc_line,
    take_valid,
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
    cand_line,
    table_valid,
    table_reserved,
    table_leaving,
    table_line,
    table_bound,
    table_vc_home,
    table_vc_match,
    table_choosable,
    table_line_once,
    probe_vec,
    job_vec,
    fill_vec,
    cand_vec,
    bound_zero,
    free_vec,
    leave_now,
    closing
);
  `include "mkh_defs.vh"

  localparam USE_W = TRK_W + 1;

  input wire clk;
  input wire rst;
  input wire flush_req;
  input wire [LINE_W-1:0] probe_line;
  input wire [LINE_W-1:0] job_line;
  input wire vc_valid;
  input wire [STATE_W-1:0] vc_state;
  input wire [LINE_W-1:0] vc_line;
  input wire take_valid;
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
  input wire [LINE_W-1:0] cand_line;

  output reg [AMO_LINES-1:0] table_valid;
  output reg [AMO_LINES-1:0] table_reserved;
  output reg [AMO_LINES-1:0] table_leaving;
  output reg [AMO_LINES*LINE_W-1:0] table_line;
  output reg [AMO_LINES*USE_W-1:0] table_bound;  // atomics bound to each line
  output reg table_vc_home;  // a home-owned victim was created last cycle
  output reg [AMO_LINES-1:0] table_vc_match;
  output reg [AMO_LINES-1:0] table_choosable;  // could have been the candidate last cycle
  output reg table_line_once;
  output reg [AMO_LINES-1:0] probe_vec;
  output reg [AMO_LINES-1:0] job_vec;
  output reg [AMO_LINES-1:0] fill_vec;
  output reg [AMO_LINES-1:0] cand_vec;
  output reg [AMO_LINES-1:0] bound_zero;
  output reg [AMO_LINES-1:0] free_vec;
  output wire [AMO_LINES-1:0] leave_now;
  output wire [AMO_LINES-1:0] closing;

  reg [AMO_LINES-1:0] vc_vec;
  reg [AMO_LINES-1:0] inc_a_vec;
  reg [AMO_LINES-1:0] inc_b_vec;
  reg [AMO_LINES-1:0] dec_vec;
  integer s;
  integer other;

  // LINE MATCHES
  always @(*) begin
    table_line_once = 1'b1;
    for (s = 0; s < AMO_LINES; s = s + 1) begin
      probe_vec[s] = table_valid[s] && (table_line[s*LINE_W+:LINE_W] == probe_line);
      job_vec[s] = table_valid[s] && (table_line[s*LINE_W+:LINE_W] == job_line);
      fill_vec[s] = table_valid[s] && (table_line[s*LINE_W+:LINE_W] == fill_line);
      vc_vec[s] = table_valid[s] && (table_line[s*LINE_W+:LINE_W] == vc_line);
      inc_a_vec[s] = use_inc_a_valid && (use_inc_a_slot == s[AMO_SLOT_W-1:0]);
      inc_b_vec[s] = use_inc_b_valid && (use_inc_b_slot == s[AMO_SLOT_W-1:0]);
      dec_vec[s] = use_dec_valid && (use_dec_slot == s[AMO_SLOT_W-1:0]);
      cand_vec[s] = table_choosable[s] && (table_line[s*LINE_W+:LINE_W] == cand_line);
      bound_zero[s] = table_bound[s*USE_W+:USE_W] == {USE_W{1'b0}};
      free_vec[s] = !table_valid[s] && !table_reserved[s];
      for (other = s + 1; other < AMO_LINES; other = other + 1) begin
        if (table_valid[s] && table_valid[other] &&
            (table_line[s*LINE_W+:LINE_W] == table_line[other*LINE_W+:LINE_W])) begin
          table_line_once = 1'b0;
        end
      end
    end
  end

  assign leave_now = table_vc_home ? (table_vc_match & ~table_leaving) : {AMO_LINES{1'b0}};
  assign closing = table_leaving | leave_now;

  // LINE STATES
  always @(posedge clk) begin
    if (rst) begin
      table_valid <= {AMO_LINES{1'b0}};
      table_reserved <= {AMO_LINES{1'b0}};
      table_leaving <= {AMO_LINES{1'b0}};
      table_vc_home <= 1'b0;
    end else begin
      table_vc_home <= vc_valid && (vc_state == DIR_HOME);
      table_leaving <= table_leaving | leave_now;
      if (take_valid) begin
        table_reserved[free_slot] <= 1'b1;
      end
      if (fill_valid) begin
        table_reserved[fill_slot] <= 1'b0;
        table_valid[fill_slot] <= 1'b1;
        table_leaving[fill_slot] <= 1'b0;
      end
      if (release_valid) begin
        table_valid[release_slot] <= 1'b0;
        table_leaving[release_slot] <= 1'b0;
      end
    end
    table_vc_match <= vc_vec;
  end

  // LINES AND BOUND ATOMICS
  // Each slot is written by its own loop pass, which keeps the flat vectors
  // free of shifts by a variable slot number in the proof.
  // A fill restarts the count with the binds of its own cycle.
  always @(posedge clk) begin
    for (s = 0; s < AMO_LINES; s = s + 1) begin
      if (!rst && fill_valid && (fill_slot == s[AMO_SLOT_W-1:0])) begin
        table_line[s*LINE_W+:LINE_W] <= fill_line;
      end
      if (rst || (release_valid && (release_slot == s[AMO_SLOT_W-1:0]))) begin
        table_bound[s*USE_W+:USE_W] <= {USE_W{1'b0}};
      end else if (fill_valid && (fill_slot == s[AMO_SLOT_W-1:0])) begin
        table_bound[s*USE_W+:USE_W] <= {{(USE_W - 1) {1'b0}}, inc_a_vec[s]} +
            {{(USE_W - 1) {1'b0}}, inc_b_vec[s]};
      end else begin
        table_bound[s*USE_W+:USE_W] <= table_bound[s*USE_W+:USE_W] +
            {{(USE_W - 1) {1'b0}}, inc_a_vec[s]} + {{(USE_W - 1) {1'b0}}, inc_b_vec[s]} -
            {{(USE_W - 1) {1'b0}}, dec_vec[s]};
      end
      table_choosable[s] <= table_valid[s] && !closing[s] && !slot_busy[s] &&
          (flush_req || bound_zero[s]);
    end
  end

endmodule
