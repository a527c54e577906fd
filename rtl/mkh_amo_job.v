// Far-atomic jobs: line binding, fills, copies and merges between the data buffer and the home buffer.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_amo_job #(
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
    trk_line,
    job_done,
    job_idle,
    fill_waiting,
    job_line,
    job_hit,
    job_slot,
    free_any,
    free_slot,
    take_valid,
    fill_valid,
    fill_slot,
    fill_line,
    release_valid,
    release_slot,
    bind_valid,
    bind_trk,
    bind_slot,
    slot_busy,
    rd_want,
    m_wr_valid,
    m_wr_ready,
    m_wr_slot,
    m_wr_beat,
    m_wr_data,
    m_rd_valid,
    m_rd_ready,
    m_rd_slot,
    m_rd_beat,
    m_rd_tag,
    s_rd_valid,
    s_rd_data,
    s_rd_tag,
    m_erd_valid,
    m_erd_ready,
    m_erd_trk,
    m_erd_beat,
    s_erd_valid,
    s_erd_ready,
    s_erd_data,
    m_ewr_valid,
    m_ewr_ready,
    m_ewr_trk,
    m_ewr_beat,
    m_ewr_data
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam STATE_W2 = 3;
  localparam [STATE_W2-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W2-1:0] ST_LINE = 3'd1;
  localparam [STATE_W2-1:0] ST_LOOK = 3'd2;
  localparam [STATE_W2-1:0] ST_WAIT = 3'd3;
  localparam [STATE_W2-1:0] ST_MOVE = 3'd4;
  localparam [STATE_W2-1:0] ST_DONE = 3'd5;
  localparam SKID_DEPTH = 2;

  input wire clk;
  input wire rst;

  // tracker requests, held until done
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK*AJOB_W-1:0] job_kind;
  input wire [NUM_TRK*LINE_W-1:0] trk_line;
  output reg [NUM_TRK-1:0] job_done;
  output wire job_idle;
  output wire fill_waiting;  // a fill waits for a free line

  // slots
  output wire [LINE_W-1:0] job_line;
  input wire job_hit;
  input wire [AMO_SLOT_W-1:0] job_slot;
  input wire free_any;
  input wire [AMO_SLOT_W-1:0] free_slot;
  output wire take_valid;
  output wire fill_valid;
  output wire [AMO_SLOT_W-1:0] fill_slot;
  output wire [LINE_W-1:0] fill_line;
  output wire release_valid;
  output wire [AMO_SLOT_W-1:0] release_slot;
  output wire bind_valid;
  output wire [TRK_W-1:0] bind_trk;
  output wire [AMO_SLOT_W-1:0] bind_slot;
  input wire [AMO_LINES-1:0] slot_busy;
  output wire rd_want;

  // home buffer ports
  output wire m_wr_valid;
  input wire m_wr_ready;
  output wire [AMO_SLOT_W-1:0] m_wr_slot;
  output wire m_wr_beat;
  output wire [DATA_W-1:0] m_wr_data;
  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [AMO_SLOT_W-1:0] m_rd_slot;
  output wire m_rd_beat;
  output wire [TRK_W-1:0] m_rd_tag;
  input wire s_rd_valid;
  input wire [DATA_W-1:0] s_rd_data;
  input wire [TRK_W-1:0] s_rd_tag;

  // data buffer ports
  output wire m_erd_valid;
  input wire m_erd_ready;
  output wire [TRK_W-1:0] m_erd_trk;
  output wire m_erd_beat;
  input wire s_erd_valid;
  output wire s_erd_ready;
  input wire [DATA_W-1:0] s_erd_data;
  output wire m_ewr_valid;
  input wire m_ewr_ready;
  output wire [TRK_W-1:0] m_ewr_trk;
  output wire m_ewr_beat;
  output wire [DATA_W-1:0] m_ewr_data;

  // REQUEST PICK
  // A fill is passed over while every line is taken, so it never blocks the
  // copy that frees one. While fills wait in the fill queue, only its head may
  // take a line.
  reg [NUM_TRK-1:0] is_fill;
  wire [NUM_TRK-1:0] fill_allowed;
  integer t;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      is_fill[t] = job_kind[t*AJOB_W+:AJOB_W] == AJOB_FILL;
    end
  end

  wire [NUM_TRK-1:0] eligible = job_req & ~(is_fill & ~fill_allowed);

  reg [STATE_W2-1:0] state_reg;
  reg [TRK_W-1:0] base_reg;
  reg [TRK_W-1:0] trk_reg;
  reg [AJOB_W-1:0] kind_reg;
  reg [LINE_W-1:0] line_reg;
  reg [AMO_SLOT_W-1:0] slot_reg;
  reg [1:0] req_cnt_reg;  // beats requested
  reg [1:0] put_cnt_reg;  // beats written
  wire pick_found;
  wire [TRK_W-1:0] pick_idx;

  mkh_find_first #(
      .N(NUM_TRK)
  ) u_pick (
      .req  (eligible),
      .base (base_reg),
      .found(pick_found),
      .idx  (pick_idx)
  );

  wire start = (state_reg == ST_IDLE) && pick_found;
  wire kind_bind = kind_reg == AJOB_BIND;
  wire kind_fill = kind_reg == AJOB_FILL;
  wire kind_merge = kind_reg == AJOB_MERGE;
  wire kind_release = kind_reg == AJOB_COPY_RELEASE;
  wire to_home = kind_fill || kind_merge;  // data buffer to home buffer

  // DATA MOVES
  wire moving = state_reg == ST_MOVE;
  wire want_beat = moving && (req_cnt_reg != 2'd2);

  assign m_erd_valid = want_beat && to_home;
  assign m_erd_trk = trk_reg;
  assign m_erd_beat = req_cnt_reg[0];
  assign m_wr_valid = s_erd_valid;
  assign m_wr_slot = slot_reg;
  assign m_wr_beat = put_cnt_reg[0];
  assign m_wr_data = s_erd_data;
  assign s_erd_ready = m_wr_ready;

  assign m_rd_valid = want_beat && !to_home;
  assign m_rd_slot = slot_reg;
  assign m_rd_beat = req_cnt_reg[0];
  assign m_rd_tag = {{(TRK_W - 1) {1'b0}}, req_cnt_reg[0]};
  assign rd_want = m_rd_valid;

  // Read data arrives a fixed time after the read and cannot wait, so it lands
  // in a skid queue with room for the two beats of one job.
  wire skid_valid;
  wire [DATA_W:0] skid_head;
  // verilator lint_off UNUSEDSIGNAL
  wire skid_ready;
  wire [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  wire [TRK_W-2:0] unused_tag = s_rd_tag[TRK_W-1:1];
  // verilator lint_on UNUSEDSIGNAL

  mkh_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rd_valid),
      .s_ready(skid_ready),
      .s_data ({s_rd_tag[0], s_rd_data}),
      .m_valid(skid_valid),
      .m_ready(m_ewr_ready),
      .m_data (skid_head),
      .count  (skid_count)
  );

  assign m_ewr_valid = skid_valid;
  assign m_ewr_trk = trk_reg;
  assign m_ewr_beat = skid_head[DATA_W];
  assign m_ewr_data = skid_head[DATA_W-1:0];

  wire beat_req = (m_erd_valid && m_erd_ready) || (m_rd_valid && m_rd_ready);
  wire beat_put = (m_wr_valid && m_wr_ready) || (m_ewr_valid && m_ewr_ready);
  wire move_done = moving && (put_cnt_reg == 2'd2);

  // STATE
  wire look = state_reg == ST_LOOK;
  wire slot_idle = !slot_busy[slot_reg];

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      base_reg <= {TRK_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (pick_found) begin
            state_reg <= ST_LINE;
            base_reg  <= pick_idx + 1'b1;
          end
        end
        ST_LINE: state_reg <= ST_LOOK;
        ST_LOOK: begin
          if (kind_bind || (!kind_fill && !job_hit)) begin
            state_reg <= ST_DONE;
          end else if (kind_fill) begin
            state_reg <= ST_MOVE;
          end else begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (slot_idle) state_reg <= ST_MOVE;
        end
        ST_MOVE: begin
          if (move_done) state_reg <= ST_DONE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      trk_reg  <= pick_idx;
      kind_reg <= job_kind[pick_idx*AJOB_W+:AJOB_W];
    end
    if (state_reg == ST_LINE) begin
      line_reg <= trk_line[trk_reg*LINE_W+:LINE_W];
    end
    if (look) begin
      slot_reg <= kind_fill ? free_slot : job_slot;
    end
  end

  always @(posedge clk) begin
    if (rst || look) begin
      req_cnt_reg <= 2'd0;
      put_cnt_reg <= 2'd0;
    end else begin
      if (beat_req) req_cnt_reg <= req_cnt_reg + 2'd1;
      if (beat_put) put_cnt_reg <= put_cnt_reg + 2'd1;
    end
  end

  // SLOT UPDATES
  assign job_line = line_reg;
  assign take_valid = look && kind_fill;
  assign fill_valid = move_done && kind_fill;
  assign fill_slot = slot_reg;
  assign fill_line = line_reg;
  assign release_valid = move_done && kind_release;
  assign release_slot = slot_reg;
  assign bind_valid = (look && kind_bind && job_hit) || fill_valid;
  assign bind_trk = trk_reg;
  assign bind_slot = look ? job_slot : slot_reg;

  // DONE
  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      job_done[t] = (state_reg == ST_DONE) && (trk_reg == t[TRK_W-1:0]);
    end
  end

  assign job_idle = state_reg == ST_IDLE;

  // A fill that has been started holds its line, so it no longer waits for one. Counted
  // as waiting, it would send a replacement whenever it took the last free line.
  reg [NUM_TRK-1:0] serving;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      serving[t] = !job_idle && (trk_reg == t[TRK_W-1:0]);
    end
  end

  assign fill_waiting = |(job_req & is_fill & ~serving);

  // FILL QUEUE
  // A fill that finds no free line, or finds fills already waiting, joins the queue,
  // one per cycle. A line that frees then goes to the head's fill, so the line that a
  // replacement frees serves the oldest waiting fill.
  reg [NUM_TRK-1:0] fill_queued_reg;
  reg [TRK_W-1:0] join_base_reg;
  reg [NUM_TRK-1:0] fill_head;
  wire fill_head_valid;
  wire [TRK_W-1:0] fill_head_trk;
  wire fill_queue_ready;
  wire [$clog2(NUM_TRK+1)-1:0] fill_queue_count;
  wire [NUM_TRK-1:0] fill_new = job_req & is_fill & ~fill_queued_reg & ~serving;
  wire join_found;
  wire [TRK_W-1:0] join_idx;

  mkh_find_first #(
      .N(NUM_TRK)
  ) u_join (
      .req  (fill_new),
      .base (join_base_reg),
      .found(join_found),
      .idx  (join_idx)
  );

  // A fill picked in this cycle needs no place.
  wire join_push = join_found && (!free_any || fill_head_valid) && !(start && (pick_idx == join_idx));
  wire fill_pop = fill_head_valid && start && (pick_idx == fill_head_trk);

  mkh_fifo #(
      .WIDTH   (TRK_W),
      .DEPTH   (NUM_TRK),
      .HEAD_REG(1)
  ) u_fill_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(join_push),
      .s_ready(fill_queue_ready),
      .s_data (join_idx),
      .m_valid(fill_head_valid),
      .m_ready(fill_pop),
      .m_data (fill_head_trk),
      .count  (fill_queue_count)
  );

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      fill_head[t] = fill_head_trk == t[TRK_W-1:0];
    end
  end

  assign fill_allowed = {NUM_TRK{free_any}} & (fill_head_valid ? fill_head : {NUM_TRK{1'b1}});

  always @(posedge clk) begin
    if (rst) begin
      fill_queued_reg <= {NUM_TRK{1'b0}};
      join_base_reg <= {TRK_W{1'b0}};
    end else begin
      for (t = 0; t < NUM_TRK; t = t + 1) begin
        if (join_push && (join_idx == t[TRK_W-1:0])) begin
          fill_queued_reg[t] <= 1'b1;
        end else if (fill_pop && fill_head[t]) begin
          fill_queued_reg[t] <= 1'b0;
        end
      end
      if (join_push) begin
        join_base_reg <= join_idx + 1'b1;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The queue has a place for every tracker, and the checker reads the count.
  wire unused_fill_queue = fill_queue_ready ^ (^fill_queue_count);
  // verilator lint_on UNUSEDSIGNAL

endmodule
