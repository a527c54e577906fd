// Line data buffer: one line per tracker with requester-byte merge.
// Most of the shared parameters and definitions have no use in this unit.
// verilator lint_off UNUSEDPARAM
module mkh_dbuf #(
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
    alloc_valid,
    alloc_trk,
    alloc_amo,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_beat,
    s_dati_be,
    s_dati_data,
    s_cdreq_valid,
    s_cdreq_ready,
    s_cdreq_trk,
    s_cdreq_tgt,
    s_cdreq_txn,
    s_cdreq_state,
    s_cdreq_status,
    dbuf_busy,
    m_cdat_valid,
    m_cdat_ready,
    m_cdat_tgt,
    m_cdat_txn,
    m_cdat_htxn,
    m_cdat_beat,
    m_cdat_state,
    m_cdat_status,
    m_cdat_be,
    m_cdat_data,
    s_rdat_valid,
    s_rdat_ready,
    s_rdat_trk,
    s_rdat_beat,
    s_rdat_data,
    s_wrd_valid,
    s_wrd_ready,
    s_wrd_trk,
    s_wrd_beat,
    s_wrd_partial,
    m_wdat_valid,
    m_wdat_ready,
    m_wdat_data,
    m_wdat_strb,
    s_erd_valid,
    s_erd_ready,
    s_erd_trk,
    s_erd_beat,
    m_erd_valid,
    m_erd_ready,
    m_erd_data,
    s_ewr_valid,
    s_ewr_ready,
    s_ewr_trk,
    s_ewr_beat,
    s_ewr_data
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // allocation clears the requester-byte mask
  input wire alloc_valid;
  input wire [TRK_W-1:0] alloc_trk;
  input wire alloc_amo;  // the operand beat of an atomic goes to the engine

  // data in, always accepted
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [BE_W-1:0] s_dati_be;
  input wire [DATA_W-1:0] s_dati_data;

  // CompData requests from trackers
  input wire s_cdreq_valid;
  output wire s_cdreq_ready;
  input wire [TRK_W-1:0] s_cdreq_trk;
  input wire [AGENT_W-1:0] s_cdreq_tgt;
  input wire [TXN_W-1:0] s_cdreq_txn;
  input wire [LST_W-1:0] s_cdreq_state;
  input wire [STS_W-1:0] s_cdreq_status;
  output wire [NUM_TRK-1:0] dbuf_busy;

  // CompData beats to the mesh port
  output wire m_cdat_valid;
  input wire m_cdat_ready;
  output wire [AGENT_W-1:0] m_cdat_tgt;
  output wire [TXN_W-1:0] m_cdat_txn;
  output wire [TRK_W-1:0] m_cdat_htxn;
  output wire m_cdat_beat;
  output wire [LST_W-1:0] m_cdat_state;
  output wire [STS_W-1:0] m_cdat_status;
  output wire [BE_W-1:0] m_cdat_be;
  output wire [DATA_W-1:0] m_cdat_data;

  // memory read data
  input wire s_rdat_valid;
  output wire s_rdat_ready;
  input wire [TRK_W-1:0] s_rdat_trk;
  input wire s_rdat_beat;
  input wire [DATA_W-1:0] s_rdat_data;

  // memory write data
  input wire s_wrd_valid;
  output wire s_wrd_ready;
  input wire [TRK_W-1:0] s_wrd_trk;
  input wire s_wrd_beat;
  input wire s_wrd_partial;
  output wire m_wdat_valid;
  input wire m_wdat_ready;
  output wire [DATA_W-1:0] m_wdat_data;
  output wire [BE_W-1:0] m_wdat_strb;

  // far-atomic engine reads and writes
  input wire s_erd_valid;
  output wire s_erd_ready;
  input wire [TRK_W-1:0] s_erd_trk;
  input wire s_erd_beat;
  output wire m_erd_valid;
  input wire m_erd_ready;
  output wire [DATA_W-1:0] m_erd_data;
  input wire s_ewr_valid;
  output wire s_ewr_ready;
  input wire [TRK_W-1:0] s_ewr_trk;
  input wire s_ewr_beat;
  input wire [DATA_W-1:0] s_ewr_data;

  localparam BUF_ROWS = 2 * NUM_TRK;
  localparam ROW_ADDR_W = TRK_W + 1;
  localparam BUF_QUEUE_DEPTH = 2;  // requests waiting for the RAM
  localparam OUT_DEPTH = 4;  // beats waiting for the consumer
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_DEPTH;
  localparam PEND_W = $clog2(2 * BUF_QUEUE_DEPTH + 1);
  localparam CD_REQ_W = TRK_W + AGENT_W + TXN_W + LST_W + STS_W;
  localparam CD_META_W = CD_REQ_W + 1;
  localparam CD_OUT_W = CD_META_W + DATA_W;
  localparam WD_REQ_W = TRK_W + 2;
  localparam WD_OUT_W = BE_W + DATA_W;
  localparam ED_REQ_W = TRK_W + 1;
  localparam CLIENTS = 3;
  localparam [1:0] CLIENT_CD = 2'd0;
  localparam [1:0] CLIENT_WD = 2'd1;
  localparam [1:0] CLIENT_ED = 2'd2;

  // REQUESTER-BYTE MASK
  reg [BUF_ROWS*BE_W-1:0] mask_reg;
  wire [BUF_ROWS*BE_W-1:0] mask_next;

  // WRITE PORT
  wire [ROW_ADDR_W-1:0] dati_row;
  wire [ROW_ADDR_W-1:0] rdat_row;
  wire [ROW_ADDR_W-1:0] ewr_row;
  wire dati_is_write;
  wire dati_operand;  // an atomic operand, kept by the engine
  wire dati_line;
  reg [NUM_TRK-1:0] amo_reg;
  wire [BE_W-1:0] dati_held;
  wire [BE_W-1:0] rdat_held;
  wire write_en;
  wire [ROW_ADDR_W-1:0] write_row;
  wire [BE_W-1:0] write_bytes;
  wire [DATA_W-1:0] write_bits;
  wire [DATA_W-1:0] write_data;

  // REQUEST QUEUES
  wire cd_queue_ready;
  wire cd_head_valid;
  wire [CD_REQ_W-1:0] cd_head;
  wire [TRK_W-1:0] cd_head_trk;
  reg cd_beat_reg;
  wire cd_pop;
  wire wd_queue_ready;
  wire wd_head_valid;
  wire [WD_REQ_W-1:0] wd_head;
  wire [TRK_W-1:0] wd_head_trk;
  wire wd_head_beat;
  wire wd_head_partial;
  wire wd_pop;
  // Queue occupancy is only watched by the checker.
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(BUF_QUEUE_DEPTH+1)-1:0] cd_queue_count;
  wire [$clog2(BUF_QUEUE_DEPTH+1)-1:0] wd_queue_count;
  wire cd_out_ready;
  wire wd_out_ready;
  // verilator lint_on UNUSEDSIGNAL

  // READ ARBITRATION
  wire [ROW_ADDR_W-1:0] cd_row;
  wire [ROW_ADDR_W-1:0] wd_row;
  wire [BE_W-1:0] wd_strb;
  wire cd_inflight;
  wire wd_inflight;
  wire cd_room;
  wire wd_room;
  wire cd_eligible;
  wire wd_eligible;
  wire ed_head_valid;
  wire [ED_REQ_W-1:0] ed_head;
  wire [ROW_ADDR_W-1:0] ed_row;
  wire ed_inflight;
  wire ed_room;
  wire ed_eligible;
  wire ed_pop;
  wire [CLIENTS-1:0] read_grant;
  wire [1:0] read_grant_idx;
  wire read_en;
  wire [ROW_ADDR_W-1:0] read_row;
  wire [DATA_W-1:0] read_data;

  // READ PIPELINE
  reg read_valid_reg;
  reg [1:0] read_client_reg;
  reg [CD_META_W-1:0] read_meta_reg;
  reg read_error_reg;  // CompData beat of a failed memory read
  reg [BE_W-1:0] read_strb_reg;
  wire [DATA_W-1:0] cd_data;
  wire [DATA_W-1:0] wd_data;

  // OUTPUT QUEUES
  wire cd_out_valid;
  wire [CD_OUT_W-1:0] cd_out;
  wire [OUT_COUNT_W-1:0] cd_out_count;
  wire wd_out_valid;
  wire [WD_OUT_W-1:0] wd_out;
  wire [OUT_COUNT_W-1:0] wd_out_count;
  wire [OUT_COUNT_W-1:0] ed_out_count;

  // BUSY
  reg [NUM_TRK*PEND_W-1:0] pend_reg;
  wire [NUM_TRK*PEND_W-1:0] pend_next;
  wire cd_accept;
  wire wd_accept;

  genvar row;
  genvar trk;
  genvar byte_idx;

  // MASK UPDATE
  // The allocation clear wins, because data for a new tracker cannot arrive
  // in its allocation cycle.
  generate
    for (row = 0; row < BUF_ROWS; row = row + 1) begin : g_mask
      localparam [ROW_ADDR_W-1:0] ROW_ID = row;
      wire clear = alloc_valid && (alloc_trk == ROW_ID[ROW_ADDR_W-1:1]);
      wire set = s_dati_valid && dati_line && (dati_row == ROW_ID);
      assign mask_next[row*BE_W+:BE_W] = clear ? {BE_W{1'b0}} :
          set ? (mask_reg[row*BE_W+:BE_W] | s_dati_be) : mask_reg[row*BE_W+:BE_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {BUF_ROWS * BE_W{1'b0}};
    end else begin
      mask_reg <= mask_next;
    end
  end

  // ATOMIC TRACKERS
  always @(posedge clk) begin
    if (rst) begin
      amo_reg <= {NUM_TRK{1'b0}};
    end else if (alloc_valid) begin
      amo_reg[alloc_trk] <= alloc_amo;
    end
  end

  // WRITE SELECT
  // Data in always takes the port, and memory read data waits with ready low.
  // Engine copies take the cycles left over. An atomic operand is not written
  // here and leaves the mask empty, so the fill that follows writes the whole
  // line, and it does not hold memory read data back.
  assign dati_is_write = s_dati_opcode == DATI_WRITE;
  assign dati_operand = dati_is_write && amo_reg[s_dati_htxn];
  assign dati_line = dati_is_write && !dati_operand;
  wire dati_take = s_dati_valid && !dati_operand;
  wire ewr_take = s_ewr_valid && s_ewr_ready;
  wire rdat_take = s_rdat_valid && s_rdat_ready;
  wire [BE_W-1:0] ewr_held;

  assign dati_row = {s_dati_htxn, s_dati_beat};
  assign rdat_row = {s_rdat_trk, s_rdat_beat};
  assign ewr_row = {s_ewr_trk, s_ewr_beat};
  assign dati_held = mask_reg[dati_row*BE_W+:BE_W];
  assign rdat_held = mask_reg[rdat_row*BE_W+:BE_W];
  assign ewr_held = mask_reg[ewr_row*BE_W+:BE_W];
  assign s_rdat_ready = !rst && !dati_take;
  assign s_ewr_ready = !rst && !dati_take && !s_rdat_valid;

  assign write_en = dati_take || rdat_take || ewr_take;
  assign write_row = dati_take ? dati_row : rdat_take ? rdat_row : ewr_row;
  assign write_data = dati_take ? s_dati_data : rdat_take ? s_rdat_data : s_ewr_data;
  assign write_bytes = dati_take ? (dati_line ? s_dati_be : (s_dati_be & ~dati_held)) :
      rdat_take ? ~rdat_held : ~ewr_held;

  generate
    for (byte_idx = 0; byte_idx < BE_W; byte_idx = byte_idx + 1) begin : g_bits
      assign write_bits[byte_idx*8+:8] = {8{write_bytes[byte_idx]}};
    end
  endgenerate

  // LINE STORE
  mkh_ram_1r1w #(
      .DEPTH(BUF_ROWS),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk(clk),
      .rd_en(read_en),
      .rd_addr(read_row),
      .rd_data(read_data),
      .wr_en(write_en),
      .wr_addr(write_row),
      .wr_data(write_data),
      .wr_mask(write_bits)
  );

  // COMPDATA REQUESTS
  mkh_fifo #(
      .WIDTH(CD_REQ_W),
      .DEPTH(BUF_QUEUE_DEPTH)
  ) u_cd_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_cdreq_valid),
      .s_ready(cd_queue_ready),
      .s_data({s_cdreq_trk, s_cdreq_tgt, s_cdreq_txn, s_cdreq_state, s_cdreq_status}),
      .m_valid(cd_head_valid),
      .m_ready(cd_pop),
      .m_data(cd_head),
      .count(cd_queue_count)
  );

  assign s_cdreq_ready = cd_queue_ready;
  assign cd_accept = s_cdreq_valid && cd_queue_ready;
  assign cd_head_trk = cd_head[CD_REQ_W-1-:TRK_W];

  // WRITE-DATA REQUESTS
  mkh_fifo #(
      .WIDTH(WD_REQ_W),
      .DEPTH(BUF_QUEUE_DEPTH)
  ) u_wd_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_wrd_valid),
      .s_ready(wd_queue_ready),
      .s_data({s_wrd_trk, s_wrd_beat, s_wrd_partial}),
      .m_valid(wd_head_valid),
      .m_ready(wd_pop),
      .m_data(wd_head),
      .count(wd_queue_count)
  );

  assign s_wrd_ready = wd_queue_ready;
  assign wd_accept = s_wrd_valid && wd_queue_ready;
  assign {wd_head_trk, wd_head_beat, wd_head_partial} = wd_head;

  // ENGINE READ REQUESTS
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(BUF_QUEUE_DEPTH+1)-1:0] ed_queue_count;
  wire ed_out_ready;
  // verilator lint_on UNUSEDSIGNAL

  mkh_fifo #(
      .WIDTH(ED_REQ_W),
      .DEPTH(BUF_QUEUE_DEPTH)
  ) u_ed_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_erd_valid),
      .s_ready(s_erd_ready),
      .s_data({s_erd_trk, s_erd_beat}),
      .m_valid(ed_head_valid),
      .m_ready(ed_pop),
      .m_data(ed_head),
      .count(ed_queue_count)
  );

  // READ ARBITRATION
  // A read is held while the write port writes its row, because the RAM
  // returns the old contents for a same-cycle write. Output room counts the
  // beat still in the read pipeline.
  assign ed_row = ed_head;
  assign ed_inflight = read_valid_reg && (read_client_reg == CLIENT_ED);
  assign ed_room = (ed_out_count + {{OUT_COUNT_W - 1{1'b0}}, ed_inflight}) < OUT_LIMIT;
  assign ed_eligible = ed_head_valid && ed_room && !(write_en && (write_row == ed_row));
  assign cd_row = {cd_head_trk, cd_beat_reg};
  assign wd_row = {wd_head_trk, wd_head_beat};
  assign cd_inflight = read_valid_reg && (read_client_reg == CLIENT_CD);
  assign wd_inflight = read_valid_reg && (read_client_reg == CLIENT_WD);
  assign cd_room = (cd_out_count + {{OUT_COUNT_W - 1{1'b0}}, cd_inflight}) < OUT_LIMIT;
  assign wd_room = (wd_out_count + {{OUT_COUNT_W - 1{1'b0}}, wd_inflight}) < OUT_LIMIT;
  assign cd_eligible = cd_head_valid && cd_room && !(write_en && (write_row == cd_row));
  assign wd_eligible = wd_head_valid && wd_room && !(write_en && (write_row == wd_row));

  mkh_rr_arb #(
      .N(CLIENTS)
  ) u_read_arb (
      .clk(clk),
      .rst(rst),
      .req({ed_eligible, wd_eligible, cd_eligible}),
      .advance(read_en),
      .grant(read_grant),
      .grant_idx(read_grant_idx)
  );

  assign read_en  = |read_grant;
  assign read_row = read_grant[CLIENT_WD] ? wd_row : read_grant[CLIENT_ED] ? ed_row : cd_row;
  assign ed_pop = read_grant[CLIENT_ED];
  assign cd_pop   = read_grant[CLIENT_CD] && cd_beat_reg;
  assign wd_pop   = read_grant[CLIENT_WD];
  assign wd_strb  = wd_head_partial ? mask_reg[wd_row*BE_W+:BE_W] : {BE_W{1'b1}};

  always @(posedge clk) begin
    if (rst) begin
      cd_beat_reg <= 1'b0;
    end else if (read_grant[CLIENT_CD]) begin
      cd_beat_reg <= !cd_beat_reg;
    end
  end

  // READ PIPELINE
  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg  <= 1'b0;
      read_client_reg <= CLIENT_CD;
    end else begin
      read_valid_reg  <= read_en;
      read_client_reg <= read_grant_idx;
    end
  end

  always @(posedge clk) begin
    if (read_grant[CLIENT_CD]) begin
      read_meta_reg  <= {cd_head, cd_beat_reg};
      read_error_reg <= cd_head[STS_W-1:0] == STS_DATA_ERR;
    end
    if (read_grant[CLIENT_WD]) begin
      read_strb_reg <= wd_strb;
    end
  end

  // READ DATA CLEAR
  // CompData after a memory read error carries zero, and so does every write
  // byte under a low strobe. Both masks come from registers loaded with the
  // read, so their fanout settles during the RAM access and the RAM output
  // sees a single AND before the output queues.
  assign cd_data = read_data & {DATA_W{!read_error_reg}};

  generate
    for (byte_idx = 0; byte_idx < BE_W; byte_idx = byte_idx + 1) begin : g_wd_clear
      assign wd_data[byte_idx*8+:8] = read_data[byte_idx*8+:8] & {8{read_strb_reg[byte_idx]}};
    end
  endgenerate

  // COMPDATA OUT
  mkh_fifo #(
      .WIDTH(CD_OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_cd_out (
      .clk(clk),
      .rst(rst),
      .s_valid(cd_inflight),
      .s_ready(cd_out_ready),
      .s_data({read_meta_reg, cd_data}),
      .m_valid(cd_out_valid),
      .m_ready(m_cdat_ready),
      .m_data(cd_out),
      .count(cd_out_count)
  );

  assign m_cdat_valid = cd_out_valid;
  assign {m_cdat_htxn, m_cdat_tgt, m_cdat_txn, m_cdat_state, m_cdat_status, m_cdat_beat} =
      cd_out[CD_OUT_W-1:DATA_W];
  assign m_cdat_data = cd_out[DATA_W-1:0];
  assign m_cdat_be = {BE_W{1'b1}};

  // ENGINE DATA OUT
  mkh_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_ed_out (
      .clk(clk),
      .rst(rst),
      .s_valid(ed_inflight),
      .s_ready(ed_out_ready),
      .s_data(read_data),
      .m_valid(m_erd_valid),
      .m_ready(m_erd_ready),
      .m_data(m_erd_data),
      .count(ed_out_count)
  );

  // WRITE DATA OUT
  mkh_fifo #(
      .WIDTH(WD_OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_wd_out (
      .clk(clk),
      .rst(rst),
      .s_valid(wd_inflight),
      .s_ready(wd_out_ready),
      .s_data({read_strb_reg, wd_data}),
      .m_valid(wd_out_valid),
      .m_ready(m_wdat_ready),
      .m_data(wd_out),
      .count(wd_out_count)
  );

  assign m_wdat_valid = wd_out_valid;
  assign {m_wdat_strb, m_wdat_data} = wd_out;

  // BUSY
  // Each line counts its accepted requests until their last RAM read.
  generate
    for (trk = 0; trk < NUM_TRK; trk = trk + 1) begin : g_busy
      localparam [TRK_W-1:0] TRK_ID = trk;
      wire [PEND_W-1:0] count = pend_reg[trk*PEND_W+:PEND_W];
      wire cd_inc = cd_accept && (s_cdreq_trk == TRK_ID);
      wire wd_inc = wd_accept && (s_wrd_trk == TRK_ID);
      wire done = (cd_pop && (cd_head_trk == TRK_ID)) || (wd_pop && (wd_head_trk == TRK_ID));
      assign pend_next[trk*PEND_W+:PEND_W] = count + {{PEND_W - 1{1'b0}}, cd_inc} +
          {{PEND_W - 1{1'b0}}, wd_inc} - {{PEND_W - 1{1'b0}}, done};
      assign dbuf_busy[trk] = |count;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pend_reg <= {NUM_TRK * PEND_W{1'b0}};
    end else begin
      pend_reg <= pend_next;
    end
  end

endmodule
