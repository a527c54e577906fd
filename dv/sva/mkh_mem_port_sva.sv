module mkh_mem_port_sva #(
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
    s_mreq_valid,
    s_mreq_ready,
    s_mreq_write,
    s_mreq_partial,
    s_mreq_trk,
    s_mreq_line,
    mrd_done_valid,
    mrd_done_trk,
    mwr_done_valid,
    mwr_done_trk,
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
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    merr_valid,
    merr_resp,
    entry_valid_reg,
    entry_write_reg,
    entry_wait_reg,
    entry_pred_reg,
    entry_line_reg,
    mreq_accept,
    mrd_push,
    mrd_queue_ready,
    mrd_queue_count,
    mreq_queue_count,
    wfetch_count,
    rbuf_count,
    bbuf_count,
    ar_grant,
    ar_load,
    ar_trk,
    ar_line,
    aw_load,
    mreq_head_trk,
    mreq_head_line,
    rd_count_reg,
    rd_complete,
    wr_complete,
    r_id,
    b_id
);
  `include "mkh_defs.vh"

  localparam MREQ_DEPTH = 4;
  localparam WFETCH_DEPTH = 2;
  localparam RBUF_DEPTH = 2;
  localparam BBUF_DEPTH = 2;
  localparam RD_COUNT_W = $clog2(MAX_RD + 1);
  localparam OWED_W = $clog2(NUM_TRK + 1);

  input wire clk;
  input wire rst;
  input wire s_mrd_valid;
  input wire [TRK_W-1:0] s_mrd_trk;
  input wire s_mreq_valid;
  input wire s_mreq_ready;
  input wire s_mreq_write;
  input wire s_mreq_partial;
  input wire [TRK_W-1:0] s_mreq_trk;
  input wire [LINE_W-1:0] s_mreq_line;
  input wire mrd_done_valid;
  input wire [TRK_W-1:0] mrd_done_trk;
  input wire mwr_done_valid;
  input wire [TRK_W-1:0] mwr_done_trk;
  input wire m_rdat_valid;
  input wire m_rdat_ready;
  input wire [TRK_W-1:0] m_rdat_trk;
  input wire m_rdat_beat;
  input wire [DATA_W-1:0] m_rdat_data;
  input wire m_wrd_valid;
  input wire m_wrd_ready;
  input wire [TRK_W-1:0] m_wrd_trk;
  input wire m_wrd_beat;
  input wire m_wrd_partial;
  input wire s_wdat_valid;
  input wire s_wdat_ready;
  input wire [DATA_W-1:0] s_wdat_data;
  input wire [BE_W-1:0] s_wdat_strb;
  input wire [AXI_ID_W-1:0] m_axi_awid;
  input wire [ADDR_W-1:0] m_axi_awaddr;
  input wire [8-1:0] m_axi_awlen;
  input wire [3-1:0] m_axi_awsize;
  input wire [2-1:0] m_axi_awburst;
  input wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire [DATA_W-1:0] m_axi_wdata;
  input wire [BE_W-1:0] m_axi_wstrb;
  input wire m_axi_wlast;
  input wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire m_axi_bvalid;
  input wire m_axi_bready;
  input wire [AXI_ID_W-1:0] m_axi_arid;
  input wire [ADDR_W-1:0] m_axi_araddr;
  input wire [8-1:0] m_axi_arlen;
  input wire [3-1:0] m_axi_arsize;
  input wire [2-1:0] m_axi_arburst;
  input wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire m_axi_rready;
  input wire merr_valid;
  input wire [2-1:0] merr_resp;
  input wire [NUM_TRK-1:0] entry_valid_reg;
  input wire [NUM_TRK-1:0] entry_write_reg;
  input wire [NUM_TRK-1:0] entry_wait_reg;
  input wire [NUM_TRK*TRK_W-1:0] entry_pred_reg;
  input wire [NUM_TRK*LINE_W-1:0] entry_line_reg;
  input wire mreq_accept;
  input wire mrd_push;
  input wire mrd_queue_ready;
  input wire [$clog2(NUM_TRK+1)-1:0] mrd_queue_count;
  input wire [$clog2(MREQ_DEPTH+1)-1:0] mreq_queue_count;
  input wire [$clog2(WFETCH_DEPTH+1)-1:0] wfetch_count;
  input wire [$clog2(RBUF_DEPTH+1)-1:0] rbuf_count;
  input wire [$clog2(BBUF_DEPTH+1)-1:0] bbuf_count;
  input wire [1:0] ar_grant;
  input wire ar_load;
  input wire [TRK_W-1:0] ar_trk;
  input wire [LINE_W-1:0] ar_line;
  input wire aw_load;
  input wire [TRK_W-1:0] mreq_head_trk;
  input wire [LINE_W-1:0] mreq_head_line;
  input wire [RD_COUNT_W-1:0] rd_count_reg;
  input wire rd_complete;
  input wire wr_complete;
  input wire [TRK_W-1:0] r_id;
  input wire [TRK_W-1:0] b_id;

  // CHECKER STATE
  // Issued entries, AXI reads in flight and write lines still owed on W are
  // kept here apart from the design.
  reg [NUM_TRK-1:0] issued_reg;
  reg [RD_COUNT_W-1:0] axi_reads_reg;
  reg [OWED_W-1:0] w_owed_reg;
  reg [NUM_TRK-1:0] ar_sent_reg;
  reg [NUM_TRK-1:0] aw_sent_reg;
  reg [NUM_TRK-1:0] open_entry;
  reg ar_conflict;
  reg aw_conflict;
  integer i;

  // An entry whose last beat or B is taken this cycle no longer blocks.
  always @(*) begin
    ar_conflict = 1'b0;
    aw_conflict = 1'b0;
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      open_entry[i] = issued_reg[i] && !(rd_complete && (r_id == i)) && !(wr_complete && (b_id == i));
      if (open_entry[i] && entry_write_reg[i] && (entry_line_reg[i*LINE_W+:LINE_W] == ar_line)) begin
        ar_conflict = 1'b1;
      end
      if (open_entry[i] && (entry_line_reg[i*LINE_W+:LINE_W] == mreq_head_line)) begin
        aw_conflict = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      issued_reg    <= {NUM_TRK{1'b0}};
      axi_reads_reg <= {RD_COUNT_W{1'b0}};
      w_owed_reg    <= {OWED_W{1'b0}};
      ar_sent_reg   <= {NUM_TRK{1'b0}};
      aw_sent_reg   <= {NUM_TRK{1'b0}};
    end else begin
      if (rd_complete) begin
        issued_reg[r_id] <= 1'b0;
      end
      if (wr_complete) begin
        issued_reg[b_id] <= 1'b0;
      end
      if (ar_load) begin
        issued_reg[ar_trk] <= 1'b1;
      end
      if (aw_load) begin
        issued_reg[mreq_head_trk] <= 1'b1;
      end
      axi_reads_reg <= axi_reads_reg + (m_axi_arvalid && m_axi_arready) -
          (m_axi_rvalid && m_axi_rready && m_axi_rlast);
      w_owed_reg <= w_owed_reg + aw_load - (m_axi_wvalid && m_axi_wready && m_axi_wlast);
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        ar_sent_reg[m_axi_rid] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        ar_sent_reg[m_axi_arid] <= 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        aw_sent_reg[m_axi_bid] <= 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_sent_reg[m_axi_awid] <= 1'b1;
      end
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
      !m_axi_rready);

  // AXI HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> (m_axi_arlen == AXI_LEN) && (m_axi_arsize == AXI_SIZE) &&
      (m_axi_arburst == AXI_BURST_INCR) && (m_axi_araddr[OFFSET_W-1:0] == 0));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> (m_axi_awlen == AXI_LEN) && (m_axi_awsize == AXI_SIZE) &&
      (m_axi_awburst == AXI_BURST_INCR) && (m_axi_awaddr[OFFSET_W-1:0] == 0));
  a_r_known_id :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_rvalid && m_axi_rready |-> ar_sent_reg[m_axi_rid]);
  a_b_known_id :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_bvalid && m_axi_bready |-> aw_sent_reg[m_axi_bid]);
  a_w_owed :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && m_axi_wready |-> w_owed_reg != 0);

  // READ LIMIT
  a_axi_reads :
  assert property (@(posedge clk) disable iff (rst) axi_reads_reg <= MAX_RD);
  a_rd_count :
  assert property (@(posedge clk) disable iff (rst) rd_count_reg <= MAX_RD);
  a_rd_count_covers :
  assert property (@(posedge clk) disable iff (rst) axi_reads_reg <= rd_count_reg);

  // LINE ORDER
  a_read_after_write :
  assert property (@(posedge clk) disable iff (rst) ar_load |-> !ar_conflict);
  a_write_after_any :
  assert property (@(posedge clk) disable iff (rst) aw_load |-> !aw_conflict);
  a_one_ar_source :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ar_grant));

  genvar e;
  generate
    for (e = 0; e < NUM_TRK; e = e + 1) begin : g_entry
      a_pred_open :
      assert property (@(posedge clk) disable iff (rst)
          entry_valid_reg[e] && entry_wait_reg[e] |->
          entry_valid_reg[entry_pred_reg[e*TRK_W+:TRK_W]] &&
          (entry_pred_reg[e*TRK_W+:TRK_W] != e) &&
          (entry_line_reg[entry_pred_reg[e*TRK_W+:TRK_W]*LINE_W+:LINE_W] ==
           entry_line_reg[e*LINE_W+:LINE_W]));
      a_issued_open :
      assert property (@(posedge clk) disable iff (rst) issued_reg[e] |-> entry_valid_reg[e]);
    end
  endgenerate

  // REQUESTS
  a_mrd_new_entry :
  assert property (@(posedge clk) disable iff (rst) s_mrd_valid |-> !entry_valid_reg[s_mrd_trk]);
  a_mreq_new_entry :
  assert property (@(posedge clk) disable iff (rst) mreq_accept |-> !entry_valid_reg[s_mreq_trk]);
  a_two_trackers :
  assert property (@(posedge clk) disable iff (rst)
      s_mrd_valid && s_mreq_valid |-> s_mrd_trk != s_mreq_trk);
  a_mreq_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_mreq_valid && !s_mreq_ready |=> s_mreq_valid && $stable(
      s_mreq_write
  ) && $stable(
      s_mreq_partial
  ) && $stable(
      s_mreq_trk
  ) && $stable(
      s_mreq_line
  ));
  a_mrd_queue_room :
  assert property (@(posedge clk) disable iff (rst) mrd_push |-> mrd_queue_ready);

  // QUEUES
  a_mrd_queue_count :
  assert property (@(posedge clk) disable iff (rst) mrd_queue_count <= NUM_TRK);
  a_mreq_queue_count :
  assert property (@(posedge clk) disable iff (rst) mreq_queue_count <= MREQ_DEPTH);
  a_wfetch_count :
  assert property (@(posedge clk) disable iff (rst) wfetch_count <= WFETCH_DEPTH);
  a_rbuf_count :
  assert property (@(posedge clk) disable iff (rst) rbuf_count <= RBUF_DEPTH);
  a_bbuf_count :
  assert property (@(posedge clk) disable iff (rst) bbuf_count <= BBUF_DEPTH);

  // DATA BUFFER SIDE
  a_rdat_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_rdat_valid && !m_rdat_ready |=> m_rdat_valid && $stable(
      m_rdat_trk
  ) && $stable(
      m_rdat_beat
  ) && $stable(
      m_rdat_data
  ));
  a_wrd_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_wrd_valid && !m_wrd_ready |=> m_wrd_valid && $stable(
      m_wrd_trk
  ) && $stable(
      m_wrd_beat
  ) && $stable(
      m_wrd_partial
  ));
  a_wdat_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_wdat_valid && !s_wdat_ready |=> s_wdat_valid && $stable(
      s_wdat_data
  ) && $stable(
      s_wdat_strb
  ));

  // COMPLETIONS
  a_rd_complete_entry :
  assert property (@(posedge clk) disable iff (rst)
      rd_complete |-> entry_valid_reg[r_id] && !entry_write_reg[r_id]);
  a_wr_complete_entry :
  assert property (@(posedge clk) disable iff (rst)
      wr_complete |-> entry_valid_reg[b_id] && entry_write_reg[b_id]);
  a_rd_done_closed :
  assert property (@(posedge clk) disable iff (rst)
      mrd_done_valid |-> !entry_valid_reg[mrd_done_trk]);
  a_wr_done_closed :
  assert property (@(posedge clk) disable iff (rst)
      mwr_done_valid |-> !entry_valid_reg[mwr_done_trk]);
  a_merr_is_error :
  assert property (@(posedge clk) disable iff (rst) merr_valid |-> merr_resp[1]);

endmodule

bind mkh_mem_port mkh_mem_port_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mem_port_sva (.*);
