// Scrub and flush sequencers, the lowest-priority op source of the directory.
// verilator lint_off UNUSEDPARAM
module mkh_ras_seq #(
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
    slice_id,
    scrub_enable,
    scrub_interval,
    flush_start,
    trk_free,
    vic_free,
    admit_hold,
    amo_flush_req,
    amo_flush_done,
    m_rop_valid,
    m_rop_ready,
    m_rop_kind,
    m_rop_line,
    rres_valid,
    rres_set,
    rres_again,
    flush_busy,
    flush_finish,
    scrub_next_set,
    scrub_passes
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;
  input wire [SLICE_W-1:0] slice_id;

  // configuration
  input wire scrub_enable;
  input wire [SCRUB_INTERVAL_W-1:0] scrub_interval;
  input wire flush_start;

  // drain state
  // The victim trackers' bits of trk_free are always zero, vic_free stands for them.
  // verilator lint_off UNUSEDSIGNAL
  input wire [NUM_TRK-1:0] trk_free;
  // verilator lint_on UNUSEDSIGNAL
  input wire [NUM_VIC-1:0] vic_free;
  output wire admit_hold;

  // far-atomic engine flush hook
  output wire amo_flush_req;
  input wire amo_flush_done;

  // directory ops
  output wire m_rop_valid;
  input wire m_rop_ready;
  output wire [DOP_W-1:0] m_rop_kind;
  output wire [LINE_W-1:0] m_rop_line;

  // flush op results from D4
  input wire rres_valid;
  input wire [SET_W-1:0] rres_set;
  input wire rres_again;

  // status
  output wire flush_busy;
  output wire flush_finish;
  output wire [SET_W-1:0] scrub_next_set;
  output wire [SCRUB_PASS_W-1:0] scrub_passes;


  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};
  localparam TIMER_W = SCRUB_INTERVAL_W + 8;
  localparam FLIGHT_W = 3;  // ops between D0 and D4

  // flush states
  localparam FST_W = 3;
  localparam [FST_W-1:0] FST_IDLE = 3'd0;
  localparam [FST_W-1:0] FST_DRAIN = 3'd1;
  localparam [FST_W-1:0] FST_ENGINE = 3'd2;
  localparam [FST_W-1:0] FST_WALK = 3'd3;
  localparam [FST_W-1:0] FST_FINISH = 3'd4;

  reg [FST_W-1:0] state_reg;
  reg [1:0] settle_reg;  // cycles in the state, saturating
  reg drained_reg;
  reg [SET_W-1:0] walk_set_reg;
  reg walk_end_reg;  // every set issued since the last rewind
  reg [FLIGHT_W-1:0] flight_reg;
  reg [SET_W-1:0] scrub_set_reg;
  reg [SCRUB_PASS_W-1:0] scrub_passes_reg;
  reg [TIMER_W-1:0] scrub_timer_reg;

  // DRAIN STATE
  // Sampled one cycle late, so a state only trusts it from its second cycle on.
  always @(posedge clk) begin
    if (rst) begin
      drained_reg <= 1'b0;
    end else begin
      drained_reg <= (&trk_free[NUM_REQ_TRK-1:0]) & (&vic_free);
    end
  end

  wire settled = settle_reg[1];
  wire drained = settled & drained_reg;

  // OP PORT
  wire in_walk = (state_reg == FST_WALK);
  wire walk_want = in_walk & ~walk_end_reg;
  wire scrub_want = scrub_enable & (state_reg == FST_IDLE) & (scrub_timer_reg == {TIMER_W{1'b0}});

  assign m_rop_valid = walk_want | scrub_want;
  assign m_rop_kind  = walk_want ? DOP_FLUSH : DOP_SCRUB;
  assign m_rop_line  = {{TAG_W{1'b0}}, walk_want ? walk_set_reg : scrub_set_reg, slice_id};

  wire rop_fire = m_rop_valid & m_rop_ready;
  wire walk_fire = rop_fire & walk_want;
  wire scrub_fire = rop_fire & ~walk_want;

  // FLUSH WALK
  // A result asking for another pass over its set rewinds the walk to that set. The ops
  // issued behind it are repeated, which is harmless because a flushed way reads invalid.
  wire rewind = rres_valid & rres_again & (walk_end_reg | (rres_set < walk_set_reg));
  wire walk_done = in_walk & walk_end_reg & (flight_reg == {FLIGHT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      walk_set_reg <= {SET_W{1'b0}};
      walk_end_reg <= 1'b0;
    end else if (~in_walk) begin
      walk_set_reg <= {SET_W{1'b0}};
      walk_end_reg <= 1'b0;
    end else if (rewind) begin
      walk_set_reg <= rres_set;
      walk_end_reg <= 1'b0;
    end else if (walk_fire) begin
      walk_set_reg <= walk_set_reg + 1'b1;
      walk_end_reg <= (walk_set_reg == LAST_SET);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else if (walk_fire & ~rres_valid) begin
      flight_reg <= flight_reg + 1'b1;
    end else if (~walk_fire & rres_valid) begin
      flight_reg <= flight_reg - 1'b1;
    end
  end

  // FLUSH STATES
  reg [FST_W-1:0] state_next;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      FST_IDLE:   if (flush_start) state_next = FST_DRAIN;
      FST_DRAIN:  if (drained) state_next = FST_ENGINE;
      FST_ENGINE: if (drained & amo_flush_done) state_next = FST_WALK;
      FST_WALK:   if (walk_done) state_next = FST_FINISH;
      FST_FINISH: if (drained) state_next = FST_IDLE;
      default:    state_next = FST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= FST_IDLE;
      settle_reg <= 2'd0;
    end else begin
      state_reg <= state_next;
      if (state_next != state_reg) begin
        settle_reg <= 2'd0;
      end else if (~settle_reg[1]) begin
        settle_reg <= settle_reg + 1'b1;
      end
    end
  end

  assign admit_hold = (state_reg != FST_IDLE);
  assign amo_flush_req = (state_reg == FST_ENGINE);
  assign flush_busy = (state_reg != FST_IDLE);
  assign flush_finish = (state_reg == FST_FINISH) & (state_next == FST_IDLE);

  // SCRUB
  always @(posedge clk) begin
    if (rst) begin
      scrub_set_reg <= {SET_W{1'b0}};
      scrub_passes_reg <= {SCRUB_PASS_W{1'b0}};
    end else if (scrub_fire) begin
      scrub_set_reg <= scrub_set_reg + 1'b1;
      if (scrub_set_reg == LAST_SET) scrub_passes_reg <= scrub_passes_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      scrub_timer_reg <= {TIMER_W{1'b0}};
    end else if (scrub_fire) begin
      scrub_timer_reg <= {scrub_interval, 8'h00};
    end else if (scrub_timer_reg != {TIMER_W{1'b0}}) begin
      scrub_timer_reg <= scrub_timer_reg - 1'b1;
    end
  end

  assign scrub_next_set = scrub_set_reg;
  assign scrub_passes   = scrub_passes_reg;

endmodule
