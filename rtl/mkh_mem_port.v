// Memory port: AXI4 master with per-line ordering.
// Most of the shared parameters and definitions have no use in this unit.
// verilator lint_off UNUSEDPARAM
module mkh_mem_port #(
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
    s_mrd_valid,
    s_mrd_trk,
    s_mrd_line,
    s_mreq_valid,
    s_mreq_ready,
    s_mreq_write,
    s_mreq_partial,
    s_mreq_trk,
    s_mreq_line,
    mrd_done_valid,
    mrd_done_trk,
    mrd_done_err,
    mwr_done_valid,
    mwr_done_trk,
    mwr_done_err,
    m_rdat_valid,
    m_rdat_ready,
    m_rdat_trk,
    m_rdat_beat,
    m_rdat_data,
    m_wrd_valid,
    m_wrd_ready,
    m_wrd_trk,
    m_wrd_beat,
    m_wrd_partial,
    s_wdat_valid,
    s_wdat_ready,
    s_wdat_data,
    s_wdat_strb,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    merr_valid,
    merr_write,
    merr_resp,
    merr_trk,
    merr_line
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // D3 reads, always accepted
  input wire s_mrd_valid;
  input wire [TRK_W-1:0] s_mrd_trk;
  input wire [LINE_W-1:0] s_mrd_line;

  // tracker requests, accepted when held in order
  input wire s_mreq_valid;
  output wire s_mreq_ready;
  input wire s_mreq_write;
  input wire s_mreq_partial;
  input wire [TRK_W-1:0] s_mreq_trk;
  input wire [LINE_W-1:0] s_mreq_line;

  // completions
  output wire mrd_done_valid;
  output wire [TRK_W-1:0] mrd_done_trk;
  output wire mrd_done_err;
  output wire mwr_done_valid;
  output wire [TRK_W-1:0] mwr_done_trk;
  output wire mwr_done_err;

  // read data into the data buffer
  output wire m_rdat_valid;
  input wire m_rdat_ready;
  output wire [TRK_W-1:0] m_rdat_trk;
  output wire m_rdat_beat;
  output wire [DATA_W-1:0] m_rdat_data;

  // write data from the data buffer
  output wire m_wrd_valid;
  input wire m_wrd_ready;
  output wire [TRK_W-1:0] m_wrd_trk;
  output wire m_wrd_beat;
  output wire m_wrd_partial;
  input wire s_wdat_valid;
  output wire s_wdat_ready;
  input wire [DATA_W-1:0] s_wdat_data;
  input wire [BE_W-1:0] s_wdat_strb;

  // AXI4 master
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [8-1:0] m_axi_awlen;
  output wire [3-1:0] m_axi_awsize;
  output wire [2-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DATA_W-1:0] m_axi_wdata;
  output wire [BE_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [2-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [ADDR_W-1:0] m_axi_araddr;
  output wire [8-1:0] m_axi_arlen;
  output wire [3-1:0] m_axi_arsize;
  output wire [2-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [DATA_W-1:0] m_axi_rdata;
  input wire [2-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // error log
  output wire merr_valid;
  output wire merr_write;
  output wire [2-1:0] merr_resp;
  output wire [TRK_W-1:0] merr_trk;
  output wire [LINE_W-1:0] merr_line;

  localparam MREQ_DEPTH = 4;
  localparam MREQ_W = 2 + TRK_W + LINE_W;
  localparam WFETCH_DEPTH = 2;
  localparam WFETCH_W = TRK_W + 1;
  localparam RBUF_DEPTH = 2;
  localparam RBUF_W = TRK_W + 2 + 1 + DATA_W;
  localparam BBUF_DEPTH = 2;
  localparam BBUF_W = TRK_W + 2;
  localparam RD_COUNT_W = $clog2(MAX_RD + 1);
  localparam [31:0] MAX_RD_WORD = MAX_RD;
  localparam [RD_COUNT_W-1:0] RD_LIMIT = MAX_RD_WORD[RD_COUNT_W-1:0];
  localparam SRC_MRD = 0;
  localparam SRC_MREQ = 1;

  // ORDERING CAM, one entry per tracker
  reg [NUM_TRK-1:0] entry_valid_reg;
  reg [NUM_TRK-1:0] entry_write_reg;
  reg [NUM_TRK-1:0] entry_tail_reg;  // youngest entry of its line
  reg [NUM_TRK-1:0] entry_wait_reg;  // an older entry of the line is open
  reg [NUM_TRK*TRK_W-1:0] entry_pred_reg;  // that older entry
  reg [NUM_TRK*LINE_W-1:0] entry_line_reg;
  reg [NUM_TRK-1:0] entry_valid_next;
  reg [NUM_TRK-1:0] entry_write_next;
  reg [NUM_TRK-1:0] entry_tail_next;
  reg [NUM_TRK-1:0] entry_wait_next;
  reg [NUM_TRK*TRK_W-1:0] entry_pred_next;
  reg [NUM_TRK*LINE_W-1:0] entry_line_next;

  // INSERTION
  wire mreq_accept;
  wire [NUM_TRK-1:0] mreq_tail_hit;
  wire [NUM_TRK-1:0] mrd_tail_hit;
  reg [TRK_W-1:0] mreq_tail_idx;
  reg [TRK_W-1:0] mrd_tail_idx;
  wire same_line;
  wire mreq_wait;
  wire mrd_wait;
  wire [TRK_W-1:0] mrd_pred;

  // COMPLETION
  wire rd_complete;
  wire wr_complete;
  wire [NUM_TRK-1:0] complete_vec;

  // QUEUES
  wire mrd_push;
  wire mrd_head_valid;
  wire [TRK_W-1:0] mrd_head_trk;
  wire mrd_pop;
  wire mreq_queue_ready;
  wire mreq_head_valid;
  wire [MREQ_W-1:0] mreq_head;
  wire mreq_head_write;
  wire mreq_head_partial;
  wire [TRK_W-1:0] mreq_head_trk;
  wire [LINE_W-1:0] mreq_head_line;
  wire mreq_pop;
  // Queue occupancy and the D3 queue's ready are only watched by the checker.
  // verilator lint_off UNUSEDSIGNAL
  wire mrd_queue_ready;
  wire [$clog2(NUM_TRK+1)-1:0] mrd_queue_count;
  wire [$clog2(MREQ_DEPTH+1)-1:0] mreq_queue_count;
  wire [$clog2(WFETCH_DEPTH+1)-1:0] wfetch_count;
  wire [$clog2(RBUF_DEPTH+1)-1:0] rbuf_count;
  wire [$clog2(BBUF_DEPTH+1)-1:0] bbuf_count;
  // verilator lint_on UNUSEDSIGNAL

  // READ ADDRESS
  reg [RD_COUNT_W-1:0] rd_count_reg;
  reg [RD_COUNT_W-1:0] rd_count_next;
  wire rd_room;
  wire ar_free;
  wire mrd_ok;
  wire mreq_rd_ok;
  wire [1:0] ar_grant;
  wire ar_grant_idx;
  wire ar_load;
  wire mrd_bypass;
  wire [TRK_W-1:0] ar_trk;
  wire [LINE_W-1:0] ar_line;
  reg arvalid_reg;
  reg [TRK_W-1:0] arid_reg;
  reg [LINE_W-1:0] arline_reg;

  // WRITE ADDRESS AND DATA
  wire aw_free;
  wire aw_load;
  reg awvalid_reg;
  reg [TRK_W-1:0] awid_reg;
  reg [LINE_W-1:0] awline_reg;
  wire wfetch_ready;
  wire wfetch_valid;
  wire [WFETCH_W-1:0] wfetch_head;
  wire wfetch_pop;
  reg wrd_beat_reg;
  reg wbeat_reg;

  // READ DATA
  wire rbuf_ready;
  wire rbuf_valid;
  wire [RBUF_W-1:0] rbuf_head;
  wire [TRK_W-1:0] r_id;
  wire [1:0] r_resp;
  wire r_last;
  wire r_err;
  wire r_take;
  reg [NUM_TRK-1:0] rd_err_reg;

  // WRITE RESPONSE
  wire bbuf_ready;
  wire bbuf_valid;
  wire [BBUF_W-1:0] bbuf_head;
  wire [TRK_W-1:0] b_id;
  wire [1:0] b_resp;
  wire b_err;
  wire b_pop;

  // COMPLETIONS AND ERROR LOG
  reg mrd_done_valid_reg;
  reg [TRK_W-1:0] mrd_done_trk_reg;
  reg mrd_done_err_reg;
  reg mwr_done_valid_reg;
  reg [TRK_W-1:0] mwr_done_trk_reg;
  reg mwr_done_err_reg;
  reg merr_valid_reg;
  reg merr_write_reg;
  reg [1:0] merr_resp_reg;
  reg [TRK_W-1:0] merr_trk_reg;
  reg [LINE_W-1:0] merr_line_reg;
  wire r_log;
  wire b_log;

  integer i;
  genvar e;

  // TAIL MATCH
  // An entry that completes this cycle is not a predecessor, so a new
  // request never waits on an index that is about to be freed.
  generate
    for (e = 0; e < NUM_TRK; e = e + 1) begin : g_match
      wire open_tail = entry_valid_reg[e] && entry_tail_reg[e] && !complete_vec[e];
      wire [LINE_W-1:0] line = entry_line_reg[e*LINE_W+:LINE_W];
      assign mreq_tail_hit[e] = open_tail && (line == s_mreq_line);
      assign mrd_tail_hit[e]  = open_tail && (line == s_mrd_line);
    end
  endgenerate

  always @(*) begin
    mreq_tail_idx = {TRK_W{1'b0}};
    mrd_tail_idx  = {TRK_W{1'b0}};
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      if (mreq_tail_hit[i]) begin
        mreq_tail_idx = mreq_tail_idx | i[TRK_W-1:0];
      end
      if (mrd_tail_hit[i]) begin
        mrd_tail_idx = mrd_tail_idx | i[TRK_W-1:0];
      end
    end
  end

  // A tracker request and a D3 read in one cycle on one line are ordered
  // with the tracker request first.
  assign mreq_accept = s_mreq_valid && s_mreq_ready;
  assign same_line = mreq_accept && (s_mreq_line == s_mrd_line);
  assign mreq_wait = |mreq_tail_hit;
  assign mrd_wait = same_line || (|mrd_tail_hit);
  assign mrd_pred = same_line ? s_mreq_trk : mrd_tail_idx;

  // COMPLETION
  assign rd_complete = r_take && r_last;
  assign wr_complete = b_pop;

  generate
    for (e = 0; e < NUM_TRK; e = e + 1) begin : g_complete
      localparam [TRK_W-1:0] ENTRY_ID = e;
      assign complete_vec[e] = (rd_complete && (r_id == ENTRY_ID)) ||
          (wr_complete && (b_id == ENTRY_ID));
    end
  endgenerate

  // CAM UPDATE
  always @(*) begin
    entry_valid_next = entry_valid_reg & ~complete_vec;
    entry_write_next = entry_write_reg;
    entry_tail_next  = entry_tail_reg & ~complete_vec;
    entry_wait_next  = entry_wait_reg;
    entry_pred_next  = entry_pred_reg;
    entry_line_next  = entry_line_reg;

    for (i = 0; i < NUM_TRK; i = i + 1) begin
      if ((rd_complete && (entry_pred_reg[i*TRK_W+:TRK_W] == r_id)) ||
          (wr_complete && (entry_pred_reg[i*TRK_W+:TRK_W] == b_id))) begin
        entry_wait_next[i] = 1'b0;
      end
      if ((mreq_accept && mreq_tail_hit[i]) || (s_mrd_valid && mrd_tail_hit[i])) begin
        entry_tail_next[i] = 1'b0;
      end
    end

    if (mreq_accept) begin
      entry_valid_next[s_mreq_trk] = 1'b1;
      entry_write_next[s_mreq_trk] = s_mreq_write;
      entry_tail_next[s_mreq_trk] = !(s_mrd_valid && same_line);
      entry_wait_next[s_mreq_trk] = mreq_wait;
      entry_pred_next[s_mreq_trk*TRK_W+:TRK_W] = mreq_tail_idx;
      entry_line_next[s_mreq_trk*LINE_W+:LINE_W] = s_mreq_line;
    end

    if (s_mrd_valid) begin
      entry_valid_next[s_mrd_trk] = 1'b1;
      entry_write_next[s_mrd_trk] = 1'b0;
      entry_tail_next[s_mrd_trk] = 1'b1;
      entry_wait_next[s_mrd_trk] = mrd_wait;
      entry_pred_next[s_mrd_trk*TRK_W+:TRK_W] = mrd_pred;
      entry_line_next[s_mrd_trk*LINE_W+:LINE_W] = s_mrd_line;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {NUM_TRK{1'b0}};
      entry_tail_reg  <= {NUM_TRK{1'b0}};
      entry_wait_reg  <= {NUM_TRK{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
      entry_tail_reg  <= entry_tail_next;
      entry_wait_reg  <= entry_wait_next;
    end
  end

  always @(posedge clk) begin
    entry_write_reg <= entry_write_next;
    entry_pred_reg  <= entry_pred_next;
    entry_line_reg  <= entry_line_next;
  end

  // D3 READ QUEUE
  // Holds a D3 read that cannot go straight to AR. One read per tracker at
  // most, so NUM_TRK entries never overflow.
  assign mrd_push = s_mrd_valid && !mrd_bypass;

  mkh_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(NUM_TRK)
  ) u_mrd_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(mrd_push),
      .s_ready(mrd_queue_ready),
      .s_data(s_mrd_trk),
      .m_valid(mrd_head_valid),
      .m_ready(mrd_pop),
      .m_data(mrd_head_trk),
      .count(mrd_queue_count)
  );

  // TRACKER REQUEST QUEUE
  mkh_fifo #(
      .WIDTH(MREQ_W),
      .DEPTH(MREQ_DEPTH)
  ) u_mreq_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_mreq_valid),
      .s_ready(mreq_queue_ready),
      .s_data({s_mreq_write, s_mreq_partial, s_mreq_trk, s_mreq_line}),
      .m_valid(mreq_head_valid),
      .m_ready(mreq_pop),
      .m_data(mreq_head),
      .count(mreq_queue_count)
  );

  assign s_mreq_ready = !rst && mreq_queue_ready;
  assign {mreq_head_write, mreq_head_partial, mreq_head_trk, mreq_head_line} = mreq_head;

  // READ ADDRESS ARBITRATION
  // A D3 read with an empty queue and no older entry on its line loads AR
  // in its own cycle.
  assign rd_room = rd_count_reg < RD_LIMIT;
  assign ar_free = !arvalid_reg || m_axi_arready;
  assign mrd_ok = mrd_head_valid ? !entry_wait_reg[mrd_head_trk] : (s_mrd_valid && !mrd_wait);
  assign mreq_rd_ok = mreq_head_valid && !mreq_head_write && !entry_wait_reg[mreq_head_trk];

  mkh_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .clk(clk),
      .rst(rst),
      .req({mreq_rd_ok && ar_free && rd_room, mrd_ok && ar_free && rd_room}),
      .advance(ar_load),
      .grant(ar_grant),
      .grant_idx(ar_grant_idx)
  );

  assign ar_load = |ar_grant;
  assign mrd_bypass = ar_grant[SRC_MRD] && !mrd_head_valid;
  assign mrd_pop = ar_grant[SRC_MRD] && mrd_head_valid;
  assign ar_trk = (ar_grant_idx == SRC_MREQ) ? mreq_head_trk :
      mrd_head_valid ? mrd_head_trk : s_mrd_trk;
  assign ar_line = (ar_grant_idx == SRC_MREQ) ? mreq_head_line :
      mrd_head_valid ? entry_line_reg[mrd_head_trk*LINE_W+:LINE_W] : s_mrd_line;

  always @(posedge clk) begin
    if (rst) begin
      arvalid_reg <= 1'b0;
      arid_reg    <= {TRK_W{1'b0}};
      arline_reg  <= {LINE_W{1'b0}};
    end else if (ar_load) begin
      arvalid_reg <= 1'b1;
      arid_reg    <= ar_trk;
      arline_reg  <= ar_line;
    end else if (m_axi_arready) begin
      arvalid_reg <= 1'b0;
    end
  end

  // OUTSTANDING READS
  always @(*) begin
    rd_count_next = rd_count_reg;
    if (ar_load && !rd_complete) begin
      rd_count_next = rd_count_reg + 1'b1;
    end else if (rd_complete && !ar_load) begin
      rd_count_next = rd_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_count_reg <= {RD_COUNT_W{1'b0}};
    end else begin
      rd_count_reg <= rd_count_next;
    end
  end

  assign m_axi_arvalid = !rst && arvalid_reg;
  assign m_axi_arid = arid_reg;
  assign m_axi_araddr = {arline_reg, {OFFSET_W{1'b0}}};
  assign m_axi_arlen = AXI_LEN;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;

  // WRITE ADDRESS
  // AW loads together with the fetch of its two data beats, so W never
  // waits on AWREADY.
  assign aw_free = !awvalid_reg || m_axi_awready;
  assign aw_load = aw_free && wfetch_ready && mreq_head_valid && mreq_head_write &&
      !entry_wait_reg[mreq_head_trk];
  assign mreq_pop = ar_grant[SRC_MREQ] || aw_load;

  always @(posedge clk) begin
    if (rst) begin
      awvalid_reg <= 1'b0;
      awid_reg    <= {TRK_W{1'b0}};
      awline_reg  <= {LINE_W{1'b0}};
    end else if (aw_load) begin
      awvalid_reg <= 1'b1;
      awid_reg    <= mreq_head_trk;
      awline_reg  <= mreq_head_line;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  assign m_axi_awvalid = !rst && awvalid_reg;
  assign m_axi_awid = awid_reg;
  assign m_axi_awaddr = {awline_reg, {OFFSET_W{1'b0}}};
  assign m_axi_awlen = AXI_LEN;
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;

  // WRITE DATA FETCH
  mkh_fifo #(
      .WIDTH(WFETCH_W),
      .DEPTH(WFETCH_DEPTH)
  ) u_wfetch (
      .clk(clk),
      .rst(rst),
      .s_valid(aw_load),
      .s_ready(wfetch_ready),
      .s_data({mreq_head_trk, mreq_head_partial}),
      .m_valid(wfetch_valid),
      .m_ready(wfetch_pop),
      .m_data(wfetch_head),
      .count(wfetch_count)
  );

  assign m_wrd_valid = wfetch_valid;
  assign {m_wrd_trk, m_wrd_partial} = wfetch_head;
  assign m_wrd_beat = wrd_beat_reg;
  assign wfetch_pop = m_wrd_valid && m_wrd_ready && wrd_beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      wrd_beat_reg <= 1'b0;
    end else if (m_wrd_valid && m_wrd_ready) begin
      wrd_beat_reg <= !wrd_beat_reg;
    end
  end

  // WRITE DATA
  // Beats come back from the data buffer in fetch order, which is AW order.
  assign m_axi_wvalid = !rst && s_wdat_valid;
  assign m_axi_wdata  = s_wdat_data;
  assign m_axi_wstrb  = s_wdat_strb;
  assign m_axi_wlast  = wbeat_reg;
  assign s_wdat_ready = !rst && m_axi_wready;

  always @(posedge clk) begin
    if (rst) begin
      wbeat_reg <= 1'b0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      wbeat_reg <= !wbeat_reg;
    end
  end

  // READ DATA BUFFER
  mkh_fifo #(
      .WIDTH(RBUF_W),
      .DEPTH(RBUF_DEPTH),
      .HEAD_REG(1)
  ) u_rbuf (
      .clk(clk),
      .rst(rst),
      .s_valid(m_axi_rvalid && m_axi_rready),
      .s_ready(rbuf_ready),
      .s_data({m_axi_rid, m_axi_rresp, m_axi_rlast, m_axi_rdata}),
      .m_valid(rbuf_valid),
      .m_ready(r_take),
      .m_data(rbuf_head),
      .count(rbuf_count)
  );

  assign m_axi_rready = !rst && rbuf_ready;
  assign r_id = rbuf_head[RBUF_W-1-:TRK_W];
  assign r_resp = rbuf_head[DATA_W+1+:2];
  assign r_last = rbuf_head[DATA_W];
  assign r_err = r_resp[1];

  // WRITE RESPONSE BUFFER
  mkh_fifo #(
      .WIDTH(BBUF_W),
      .DEPTH(BBUF_DEPTH)
  ) u_bbuf (
      .clk(clk),
      .rst(rst),
      .s_valid(m_axi_bvalid && m_axi_bready),
      .s_ready(bbuf_ready),
      .s_data({m_axi_bid, m_axi_bresp}),
      .m_valid(bbuf_valid),
      .m_ready(b_pop),
      .m_data(bbuf_head),
      .count(bbuf_count)
  );

  assign m_axi_bready = !rst && bbuf_ready;
  assign {b_id, b_resp} = bbuf_head;
  assign b_err = b_resp[1];

  // ERROR LOG ARBITRATION
  // The log takes one error a cycle. An R beat in error goes first and a B in
  // error waits with BREADY low, because R may only stall for mesh data. The
  // wait of a B is bounded by the beats of the reads outstanding.
  assign r_take = m_rdat_valid && m_rdat_ready;
  assign r_log = r_take && r_err;
  assign b_pop = bbuf_valid && !(b_err && rbuf_valid && r_err);
  assign b_log = b_pop && b_err;

  // READ DATA TO THE DATA BUFFER
  assign m_rdat_valid = rbuf_valid;
  assign m_rdat_trk   = r_id;
  assign m_rdat_beat  = r_last;
  assign m_rdat_data  = rbuf_head[DATA_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      rd_err_reg <= {NUM_TRK{1'b0}};
    end else if (r_take) begin
      rd_err_reg[r_id] <= !r_last && r_err;
    end
  end

  // COMPLETIONS
  always @(posedge clk) begin
    if (rst) begin
      mrd_done_valid_reg <= 1'b0;
      mrd_done_trk_reg   <= {TRK_W{1'b0}};
      mrd_done_err_reg   <= 1'b0;
      mwr_done_valid_reg <= 1'b0;
      mwr_done_trk_reg   <= {TRK_W{1'b0}};
      mwr_done_err_reg   <= 1'b0;
    end else begin
      mrd_done_valid_reg <= rd_complete;
      mwr_done_valid_reg <= wr_complete;
      if (rd_complete) begin
        mrd_done_trk_reg <= r_id;
        mrd_done_err_reg <= rd_err_reg[r_id] || r_err;
      end
      if (wr_complete) begin
        mwr_done_trk_reg <= b_id;
        mwr_done_err_reg <= b_err;
      end
    end
  end

  assign mrd_done_valid = mrd_done_valid_reg;
  assign mrd_done_trk   = mrd_done_trk_reg;
  assign mrd_done_err   = mrd_done_err_reg;
  assign mwr_done_valid = mwr_done_valid_reg;
  assign mwr_done_trk   = mwr_done_trk_reg;
  assign mwr_done_err   = mwr_done_err_reg;

  // ERROR LOG
  // A read is reported once, at its first failing beat.
  wire r_report = r_log && !rd_err_reg[r_id];

  always @(posedge clk) begin
    if (rst) begin
      merr_valid_reg <= 1'b0;
      merr_write_reg <= 1'b0;
      merr_resp_reg  <= AXI_RESP_OKAY;
      merr_trk_reg   <= {TRK_W{1'b0}};
      merr_line_reg  <= {LINE_W{1'b0}};
    end else begin
      merr_valid_reg <= r_report || b_log;
      if (r_report) begin
        merr_write_reg <= 1'b0;
        merr_resp_reg  <= r_resp;
        merr_trk_reg   <= r_id;
        merr_line_reg  <= entry_line_reg[r_id*LINE_W+:LINE_W];
      end else if (b_log) begin
        merr_write_reg <= 1'b1;
        merr_resp_reg  <= b_resp;
        merr_trk_reg   <= b_id;
        merr_line_reg  <= entry_line_reg[b_id*LINE_W+:LINE_W];
      end
    end
  end

  assign merr_valid = merr_valid_reg;
  assign merr_write = merr_write_reg;
  assign merr_resp  = merr_resp_reg;
  assign merr_trk   = merr_trk_reg;
  assign merr_line  = merr_line_reg;

endmodule
