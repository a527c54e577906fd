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

  localparam JOB_ENTRIES = 4;  // jobs past the lookup
  localparam JOB_ENTRY_W = 2;
  localparam SKID_DEPTH = 4;
  localparam CREDIT_W = 3;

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
  // copy that frees one. Only the oldest waiting fill may take a line. A fill
  // is not picked while another fill is ahead of its line take, because
  // free_any does not yet count that take.
  reg [NUM_TRK-1:0] req_reg;
  reg [NUM_TRK*AJOB_W-1:0] req_kind_reg;
  reg [NUM_TRK-1:0] is_fill;
  reg [NUM_TRK-1:0] serving_reg;  // picked, through the cycle after done
  reg [NUM_TRK-1:0] done_last_reg;  // done in the previous cycle
  wire [NUM_TRK-1:0] fill_allowed;
  wire fill_ahead;
  integer t;
  integer e;

  // The pick and the fill queue read the requests a cycle late, which keeps the
  // tracker state off them. A request drops in the cycle after its done pulse,
  // so the tracker counts as served for that cycle too.
  always @(posedge clk) begin
    if (rst) begin
      req_reg <= {NUM_TRK{1'b0}};
      done_last_reg <= {NUM_TRK{1'b0}};
    end else begin
      req_reg <= job_req;
      done_last_reg <= job_done;
    end
    req_kind_reg <= job_kind;
  end

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      is_fill[t] = req_kind_reg[t*AJOB_W+:AJOB_W] == AJOB_FILL;
    end
  end

  wire [NUM_TRK-1:0] eligible = req_reg & ~serving_reg & ~(is_fill & ~fill_allowed);

  reg [TRK_W-1:0] base_reg;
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

  // KIND OF THE PICK
  // The kind rides through find-first trees of its own, one mux level per
  // index bit beside the index, so the index does not select it out of every
  // tracker at the end of the path.
  localparam PICK_N = 1 << TRK_W;
  wire [PICK_N-1:0] pick_all;
  wire [PICK_N*AJOB_W-1:0] pick_kinds;

  generate
    if (PICK_N > NUM_TRK) begin : g_pick_pad
      assign pick_all   = {{(PICK_N - NUM_TRK) {1'b0}}, eligible};
      assign pick_kinds = {{((PICK_N - NUM_TRK) * AJOB_W) {1'b0}}, req_kind_reg};
    end else begin : g_pick_exact
      assign pick_all   = eligible;
      assign pick_kinds = req_kind_reg;
    end
  endgenerate

  wire [PICK_N-1:0] pick_upper = pick_all & ({PICK_N{1'b1}} << base_reg);

  // The full tree's found bit at the root repeats pick_found and goes unread.
  // verilator lint_off UNUSEDSIGNAL
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= TRK_W; level = level + 1) begin : g_kind_level
      localparam NODES = PICK_N >> level;
      wire [NODES-1:0] upper_found;
      wire [NODES-1:0] all_found;
      wire [NODES*AJOB_W-1:0] upper_kind;
      wire [NODES*AJOB_W-1:0] all_kind;

      if (level == 0) begin : g_leaf
        assign upper_found = pick_upper;
        assign all_found   = pick_all;
        assign upper_kind  = pick_kinds;
        assign all_kind    = pick_kinds;
      end else begin : g_inner
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire [1:0] upper_pair = g_kind_level[level-1].upper_found[2*node+:2];
          wire [1:0] all_pair = g_kind_level[level-1].all_found[2*node+:2];
          wire [2*AJOB_W-1:0] upper_kinds = g_kind_level[level-1].upper_kind[2*node*AJOB_W+:2*AJOB_W];
          wire [2*AJOB_W-1:0] all_kinds = g_kind_level[level-1].all_kind[2*node*AJOB_W+:2*AJOB_W];

          assign upper_found[node] = |upper_pair;
          assign all_found[node] = |all_pair;
          assign upper_kind[node*AJOB_W+:AJOB_W] = upper_pair[0] ? upper_kinds[0+:AJOB_W] :
              upper_kinds[AJOB_W+:AJOB_W];
          assign all_kind[node*AJOB_W+:AJOB_W] = all_pair[0] ? all_kinds[0+:AJOB_W] :
              all_kinds[AJOB_W+:AJOB_W];
        end
      end
    end
  endgenerate
  // verilator lint_on UNUSEDSIGNAL

  wire [AJOB_W-1:0] pick_kind = g_kind_level[TRK_W].upper_found[0] ?
      g_kind_level[TRK_W].upper_kind : g_kind_level[TRK_W].all_kind;

  // LOOKUP STAGES
  // The line stage reads the tracker's line, and the lookup stage probes the
  // resident lines and picks the free one for a fill.
  reg line_valid_reg;
  reg [TRK_W-1:0] line_trk_reg;
  reg [AJOB_W-1:0] line_kind_reg;
  reg look_valid_reg;
  reg [TRK_W-1:0] trk_reg;
  reg [AJOB_W-1:0] kind_reg;
  reg [LINE_W-1:0] line_reg;
  wire look_advance;

  wire look_free = !look_valid_reg || look_advance;
  wire line_free = !line_valid_reg || look_free;
  wire start = pick_found && line_free;

  assign fill_ahead = (line_valid_reg && (line_kind_reg == AJOB_FILL)) ||
      (look_valid_reg && (kind_reg == AJOB_FILL));

  always @(posedge clk) begin
    if (rst) begin
      line_valid_reg <= 1'b0;
      look_valid_reg <= 1'b0;
      base_reg <= {TRK_W{1'b0}};
    end else begin
      if (line_free) begin
        line_valid_reg <= start;
      end
      if (look_free) begin
        look_valid_reg <= line_valid_reg;
      end
      if (start) begin
        base_reg <= pick_idx + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      line_trk_reg  <= pick_idx;
      line_kind_reg <= pick_kind;
    end
    if (look_free && line_valid_reg) begin
      trk_reg  <= line_trk_reg;
      kind_reg <= line_kind_reg;
      line_reg <= trk_line[line_trk_reg*LINE_W+:LINE_W];
    end
  end

  // JOB TABLE
  // Fills, copies and merges wait here from the lookup until done. A copy or
  // merge stays until no atomic is in flight on its line, and other jobs pass it.
  reg [JOB_ENTRIES-1:0] entry_valid_reg;
  reg [JOB_ENTRIES-1:0] entry_issued_reg;  // beats requested or being requested
  reg [JOB_ENTRIES-1:0] entry_moved_reg;  // both beats written
  reg [TRK_W-1:0] entry_trk_reg[0:JOB_ENTRIES-1];
  reg [AJOB_W-1:0] entry_kind_reg[0:JOB_ENTRIES-1];
  reg [LINE_W-1:0] entry_line_reg[0:JOB_ENTRIES-1];
  reg [AMO_SLOT_W-1:0] entry_slot_reg[0:JOB_ENTRIES-1];
  reg [JOB_ENTRIES-1:0] entry_same_line;
  reg [JOB_ENTRIES-1:0] entry_ready;
  reg [JOB_ENTRIES-1:0] entry_to_home;

  always @(*) begin
    for (e = 0; e < JOB_ENTRIES; e = e + 1) begin
      entry_same_line[e] = entry_valid_reg[e] && (entry_line_reg[e] == line_reg);
      entry_to_home[e] = (entry_kind_reg[e] == AJOB_FILL) || (entry_kind_reg[e] == AJOB_MERGE);
      entry_ready[e] = entry_valid_reg[e] && !entry_issued_reg[e] &&
          ((entry_kind_reg[e] == AJOB_FILL) || !slot_busy[entry_slot_reg[e]]);
    end
  end

  reg [JOB_ENTRY_W-1:0] free_entry;

  always @(*) begin
    free_entry = {JOB_ENTRY_W{1'b0}};
    for (e = JOB_ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!entry_valid_reg[e]) free_entry = e[JOB_ENTRY_W-1:0];
    end
  end

  wire entry_room = !(&entry_valid_reg);

  // LOOKUP
  // A job waits in the lookup stage while an earlier job of its line is in the
  // table, which keeps the jobs of a line in order and the probe current. It
  // also waits for room in the table and in the short-job stage, whatever it
  // turns out to be, to keep the probe result off the stall.
  wire kind_bind = kind_reg == AJOB_BIND;
  wire kind_fill = kind_reg == AJOB_FILL;
  wire look_data = kind_fill || (!kind_bind && job_hit);
  wire quick_free;
  wire drain_fill;

  assign look_advance = look_valid_reg && !(|entry_same_line) && entry_room && quick_free &&
      !(kind_bind && drain_fill);

  wire look_entry = look_advance && look_data;
  wire look_quick = look_advance && !look_data;
  wire [AMO_SLOT_W-1:0] look_slot = kind_fill ? free_slot : job_slot;

  // SHORT JOBS
  // Binds, and copies or merges of a line that is not resident, end at the lookup.
  reg quick_valid_reg;
  reg [TRK_W-1:0] quick_trk_reg;
  wire drain_quick;

  assign quick_free = !quick_valid_reg || drain_quick;

  always @(posedge clk) begin
    if (rst) begin
      quick_valid_reg <= 1'b0;
    end else if (look_quick) begin
      quick_valid_reg <= 1'b1;
    end else if (drain_quick) begin
      quick_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (look_quick) begin
      quick_trk_reg <= trk_reg;
    end
  end

  // BEAT REQUESTS
  // One job at a time requests its two beats, one per cycle, from the data
  // buffer toward the home buffer or from the home buffer toward the data buffer.
  reg cur_valid_reg;
  reg [JOB_ENTRY_W-1:0] cur_reg;
  reg cur_beat_reg;
  reg [JOB_ENTRY_W-1:0] next_base_reg;
  reg [CREDIT_W-1:0] credit_reg;  // home buffer reads not yet written on
  wire next_found;
  wire [JOB_ENTRY_W-1:0] next_idx;

  mkh_find_first #(
      .N(JOB_ENTRIES)
  ) u_next (
      .req  (entry_ready),
      .base (next_base_reg),
      .found(next_found),
      .idx  (next_idx)
  );

  wire cur_to_home = entry_to_home[cur_reg];
  wire [AMO_SLOT_W-1:0] cur_slot = entry_slot_reg[cur_reg];
  wire credit_ok = credit_reg < SKID_DEPTH[CREDIT_W-1:0];

  assign m_erd_valid = cur_valid_reg && cur_to_home;
  assign m_erd_trk   = entry_trk_reg[cur_reg];
  assign m_erd_beat  = cur_beat_reg;

  // The issue block comes from registers alone, which keeps the exec pipeline's
  // busy lines off the issue pick. A read of a busy line blocks issue until its
  // line drains.
  wire read_turn = cur_valid_reg && !cur_to_home && credit_ok;

  assign m_rd_valid = read_turn && !slot_busy[cur_slot];
  assign m_rd_slot = cur_slot;
  assign m_rd_beat = cur_beat_reg;
  assign m_rd_tag = {{(TRK_W - 1) {1'b0}}, cur_beat_reg};
  assign rd_want = read_turn;

  wire erd_take = m_erd_valid && m_erd_ready;
  wire rd_take = m_rd_valid && m_rd_ready;
  wire beat_req = erd_take || rd_take;
  wire cur_free = !cur_valid_reg || (beat_req && cur_beat_reg);
  wire cur_start = cur_free && next_found;

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg <= 1'b0;
      cur_beat_reg  <= 1'b0;
      next_base_reg <= {JOB_ENTRY_W{1'b0}};
    end else begin
      if (cur_free) begin
        cur_valid_reg <= next_found;
      end
      if (cur_start) begin
        cur_beat_reg  <= 1'b0;
        next_base_reg <= next_idx + 1'b1;
      end else if (beat_req) begin
        cur_beat_reg <= !cur_beat_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (cur_start) begin
      cur_reg <= next_idx;
    end
  end

  // WRITES INTO THE HOME BUFFER
  // Data buffer reads return in request order, so a queue of jobs in that order
  // gives each beat its slot.
  wire [JOB_ENTRY_W-1:0] home_head;
  reg home_beat_reg;
  // verilator lint_off UNUSEDSIGNAL
  wire home_head_valid;
  wire home_queue_ready;
  wire [$clog2(JOB_ENTRIES+1)-1:0] home_queue_count;
  // verilator lint_on UNUSEDSIGNAL

  wire wr_take = m_wr_valid && m_wr_ready;
  wire home_last = wr_take && home_beat_reg;

  mkh_fifo #(
      .WIDTH(JOB_ENTRY_W),
      .DEPTH(JOB_ENTRIES)
  ) u_home_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(erd_take && !cur_beat_reg),
      .s_ready(home_queue_ready),
      .s_data (cur_reg),
      .m_valid(home_head_valid),
      .m_ready(home_last),
      .m_data (home_head),
      .count  (home_queue_count)
  );

  assign m_wr_valid  = s_erd_valid;
  assign m_wr_slot   = entry_slot_reg[home_head];
  assign m_wr_beat   = home_beat_reg;
  assign m_wr_data   = s_erd_data;
  assign s_erd_ready = m_wr_ready;

  always @(posedge clk) begin
    if (rst) begin
      home_beat_reg <= 1'b0;
    end else if (wr_take) begin
      home_beat_reg <= !home_beat_reg;
    end
  end

  // WRITES INTO THE DATA BUFFER
  // Read data arrives a fixed time after the read and cannot wait, so it lands
  // in a skid queue. Reads are only requested while the queue has room for
  // every read on its way.
  wire skid_valid;
  wire [DATA_W:0] skid_head;
  wire [JOB_ENTRY_W-1:0] copy_head;
  // verilator lint_off UNUSEDSIGNAL
  wire copy_head_valid;
  wire skid_ready;
  wire [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  wire copy_queue_ready;
  wire [$clog2(JOB_ENTRIES+1)-1:0] copy_queue_count;
  wire [TRK_W-2:0] unused_tag = s_rd_tag[TRK_W-1:1];
  // verilator lint_on UNUSEDSIGNAL

  wire ewr_take = m_ewr_valid && m_ewr_ready;
  wire copy_last = ewr_take && m_ewr_beat;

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

  mkh_fifo #(
      .WIDTH(JOB_ENTRY_W),
      .DEPTH(JOB_ENTRIES)
  ) u_copy_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_take && !cur_beat_reg),
      .s_ready(copy_queue_ready),
      .s_data (cur_reg),
      .m_valid(copy_head_valid),
      .m_ready(copy_last),
      .m_data (copy_head),
      .count  (copy_queue_count)
  );

  assign m_ewr_valid = skid_valid;
  assign m_ewr_trk   = entry_trk_reg[copy_head];
  assign m_ewr_beat  = skid_head[DATA_W];
  assign m_ewr_data  = skid_head[DATA_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= {CREDIT_W{1'b0}};
    end else if (rd_take && !ewr_take) begin
      credit_reg <= credit_reg + 1'b1;
    end else if (ewr_take && !rd_take) begin
      credit_reg <= credit_reg - 1'b1;
    end
  end

  // DONE
  // One job ends per cycle: its slot update goes out, and the tracker sees it
  // done one cycle later. Moved jobs go ahead of the short ones, which can
  // wait because moved jobs end at most every other cycle.
  wire drain_found;
  reg [JOB_ENTRY_W-1:0] drain_idx;

  always @(*) begin
    drain_idx = {JOB_ENTRY_W{1'b0}};
    for (e = JOB_ENTRIES - 1; e >= 0; e = e - 1) begin
      if (entry_moved_reg[e]) drain_idx = e[JOB_ENTRY_W-1:0];
    end
  end

  assign drain_found = |entry_moved_reg;
  assign drain_quick = quick_valid_reg && !drain_found;

  wire [AJOB_W-1:0] drain_kind = entry_kind_reg[drain_idx];
  assign drain_fill = drain_found && (drain_kind == AJOB_FILL);

  reg done_valid_reg;
  reg [TRK_W-1:0] done_trk_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= drain_found || drain_quick;
    end
    done_trk_reg <= drain_found ? entry_trk_reg[drain_idx] : quick_trk_reg;
  end

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      job_done[t] = done_valid_reg && (done_trk_reg == t[TRK_W-1:0]);
    end
  end

  // TABLE UPDATES
  always @(posedge clk) begin
    for (e = 0; e < JOB_ENTRIES; e = e + 1) begin
      if (rst) begin
        entry_valid_reg[e]  <= 1'b0;
        entry_issued_reg[e] <= 1'b0;
        entry_moved_reg[e]  <= 1'b0;
      end else begin
        if (look_entry && (free_entry == e[JOB_ENTRY_W-1:0])) begin
          entry_valid_reg[e] <= 1'b1;
        end else if (drain_found && (drain_idx == e[JOB_ENTRY_W-1:0])) begin
          entry_valid_reg[e] <= 1'b0;
        end
        if (cur_start && (next_idx == e[JOB_ENTRY_W-1:0])) begin
          entry_issued_reg[e] <= 1'b1;
        end else if (drain_found && (drain_idx == e[JOB_ENTRY_W-1:0])) begin
          entry_issued_reg[e] <= 1'b0;
        end
        if ((home_last && (home_head == e[JOB_ENTRY_W-1:0])) ||
            (copy_last && (copy_head == e[JOB_ENTRY_W-1:0]))) begin
          entry_moved_reg[e] <= 1'b1;
        end else if (drain_found && (drain_idx == e[JOB_ENTRY_W-1:0])) begin
          entry_moved_reg[e] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < JOB_ENTRIES; e = e + 1) begin
      if (look_entry && (free_entry == e[JOB_ENTRY_W-1:0])) begin
        entry_trk_reg[e]  <= trk_reg;
        entry_kind_reg[e] <= kind_reg;
        entry_line_reg[e] <= line_reg;
        entry_slot_reg[e] <= look_slot;
      end
    end
  end

  // SLOT UPDATES
  wire bind_look = look_advance && kind_bind && job_hit;

  assign job_line = line_reg;
  assign take_valid = look_advance && kind_fill;
  assign fill_valid = drain_fill;
  assign fill_slot = entry_slot_reg[drain_idx];
  assign fill_line = entry_line_reg[drain_idx];
  assign release_valid = drain_found && (drain_kind == AJOB_COPY_RELEASE);
  assign release_slot = entry_slot_reg[drain_idx];
  assign bind_valid = bind_look || drain_fill;
  assign bind_trk = bind_look ? trk_reg : entry_trk_reg[drain_idx];
  assign bind_slot = bind_look ? job_slot : fill_slot;

  // TRACKERS IN THE UNIT
  // A fill that has been started holds its line, so it no longer waits for one.
  // Counted as waiting, it would send a replacement whenever it took the last
  // free line.
  wire [NUM_TRK-1:0] serving = serving_reg;

  always @(posedge clk) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (rst) begin
        serving_reg[t] <= 1'b0;
      end else if (start && (pick_idx == t[TRK_W-1:0])) begin
        serving_reg[t] <= 1'b1;
      end else if (done_last_reg[t]) begin
        serving_reg[t] <= 1'b0;
      end
    end
  end

  assign job_idle = !(|serving_reg);
  assign fill_waiting = |(req_reg & is_fill & ~serving);

  // FILL ORDER
  // Fills that arrive in one cycle form a group with the next stamp. Groups are
  // served in stamp order and the fills of a group from the lowest tracker up.
  // Stamps are compared only for equality, and at most NUM_TRK groups are open,
  // so one bit above TRK_W keeps the oldest group apart from the next free stamp.
  // The groups are kept from registered state alone, off the pick path. A group
  // whose last fill was picked, or whose only fill was picked as it arrived, is
  // passed over in the next cycle, while fill_ahead holds back every fill anyway.
  localparam STAMP_W = TRK_W + 1;

  reg [NUM_TRK-1:0] fill_seen_reg;  // waited in the previous cycle
  reg [NUM_TRK*STAMP_W-1:0] stamp_reg;
  reg [NUM_TRK-1:0] in_head_reg;  // stamp equals head_stamp_reg
  reg [STAMP_W-1:0] head_stamp_reg;  // oldest open group
  reg [STAMP_W-1:0] next_stamp_reg;  // stamp of the next group
  reg [NUM_TRK-1:0] in_head_next;

  wire [NUM_TRK-1:0] fill_wait = req_reg & is_fill & ~serving;
  wire [NUM_TRK-1:0] fill_arrive = fill_wait & ~fill_seen_reg;
  wire [NUM_TRK-1:0] fill_queued = fill_wait & fill_seen_reg;
  reg queue_open_reg;  // head_stamp_reg differs from next_stamp_reg
  wire queue_open = queue_open_reg;
  wire [NUM_TRK-1:0] head_member = fill_queued & in_head_reg;

  // Each candidate is the lowest set bit of its vector, found by a prefix OR.
  wire [NUM_TRK-1:0] head_below;
  wire [NUM_TRK-1:0] arrive_below;

  mkh_rr_arb_below #(
      .N(NUM_TRK)
  ) u_head_below (
      .bits (head_member),
      .below(head_below)
  );

  mkh_rr_arb_below #(
      .N(NUM_TRK)
  ) u_arrive_below (
      .bits (fill_arrive),
      .below(arrive_below)
  );

  // oldest waiting fill
  wire [NUM_TRK-1:0] oldest = queue_open ? (head_member & ~head_below) : (fill_arrive & ~arrive_below);

  assign fill_allowed = {NUM_TRK{free_any && !fill_ahead}} & oldest;

  // groups
  wire head_pass = queue_open && !(|head_member);
  wire group_new = |fill_arrive;

  // The head flags of the next cycle are compared against both possible head
  // stamps, so the pass only selects between them.
  wire [STAMP_W-1:0] head_stamp_inc = head_stamp_reg + 1'b1;
  wire [STAMP_W-1:0] next_stamp_inc = next_stamp_reg + 1'b1;
  wire [STAMP_W-1:0] head_stamp_next = head_pass ? head_stamp_inc : head_stamp_reg;
  wire [STAMP_W-1:0] next_stamp_next = group_new ? next_stamp_inc : next_stamp_reg;
  wire next_is_head = next_stamp_reg == head_stamp_reg;
  wire next_is_head_inc = next_stamp_reg == head_stamp_inc;

  always @(*) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (fill_arrive[t]) begin
        in_head_next[t] = head_pass ? next_is_head_inc : next_is_head;
      end else begin
        in_head_next[t] = head_pass ? (stamp_reg[t*STAMP_W+:STAMP_W] == head_stamp_inc) : in_head_reg[t];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fill_seen_reg  <= {NUM_TRK{1'b0}};
      in_head_reg    <= {NUM_TRK{1'b0}};
      head_stamp_reg <= {STAMP_W{1'b0}};
      next_stamp_reg <= {STAMP_W{1'b0}};
      queue_open_reg <= 1'b0;
    end else begin
      fill_seen_reg  <= fill_wait;
      in_head_reg    <= in_head_next;
      head_stamp_reg <= head_stamp_next;
      next_stamp_reg <= next_stamp_next;
      queue_open_reg <= head_stamp_next != next_stamp_next;
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (fill_arrive[t]) begin
        stamp_reg[t*STAMP_W+:STAMP_W] <= next_stamp_reg;
      end
    end
  end

endmodule
