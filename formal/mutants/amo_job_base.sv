module amo_job_base (
    clk,
    rst,
    job_req,
    job_kind,
    trk_line,
    job_hit,
    job_slot,
    free_any,
    free_slot,
    slot_busy,
    m_wr_ready,
    m_rd_ready,
    s_rd_valid,
    s_rd_data,
    s_rd_tag,
    m_erd_ready,
    s_erd_valid,
    s_erd_data,
    m_ewr_ready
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
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK*AJOB_W-1:0] job_kind;
  input wire [NUM_TRK*LINE_W-1:0] trk_line;
  wire [NUM_TRK-1:0] job_done;
  wire job_idle;
  wire fill_waiting;
  wire [LINE_W-1:0] job_line;
  input wire job_hit;
  input wire [AMO_SLOT_W-1:0] job_slot;
  input wire free_any;
  input wire [AMO_SLOT_W-1:0] free_slot;
  wire take_valid;
  wire fill_valid;
  wire [AMO_SLOT_W-1:0] fill_slot;
  wire [LINE_W-1:0] fill_line;
  wire release_valid;
  wire [AMO_SLOT_W-1:0] release_slot;
  wire bind_valid;
  wire [TRK_W-1:0] bind_trk;
  wire [AMO_SLOT_W-1:0] bind_slot;
  input wire [AMO_LINES-1:0] slot_busy;
  wire rd_want;
  wire m_wr_valid;
  input wire m_wr_ready;
  wire [AMO_SLOT_W-1:0] m_wr_slot;
  wire m_wr_beat;
  wire [DATA_W-1:0] m_wr_data;
  wire m_rd_valid;
  input wire m_rd_ready;
  wire [AMO_SLOT_W-1:0] m_rd_slot;
  wire m_rd_beat;
  wire [TRK_W-1:0] m_rd_tag;
  input wire s_rd_valid;
  input wire [DATA_W-1:0] s_rd_data;
  input wire [TRK_W-1:0] s_rd_tag;
  wire m_erd_valid;
  input wire m_erd_ready;
  wire [TRK_W-1:0] m_erd_trk;
  wire m_erd_beat;
  input wire s_erd_valid;
  wire s_erd_ready;
  input wire [DATA_W-1:0] s_erd_data;
  wire m_ewr_valid;
  input wire m_ewr_ready;
  wire [TRK_W-1:0] m_ewr_trk;
  wire m_ewr_beat;
  wire [DATA_W-1:0] m_ewr_data;

  mkh_amo_job #(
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
      .job_req(job_req),
      .job_kind(job_kind),
      .trk_line(trk_line),
      .job_done(job_done),
      .job_idle(job_idle),
      .fill_waiting(fill_waiting),
      .job_line(job_line),
      .job_hit(job_hit),
      .job_slot(job_slot),
      .free_any(free_any),
      .free_slot(free_slot),
      .take_valid(take_valid),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_line(fill_line),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .bind_valid(bind_valid),
      .bind_trk(bind_trk),
      .bind_slot(bind_slot),
      .slot_busy(slot_busy),
      .rd_want(rd_want),
      .m_wr_valid(m_wr_valid),
      .m_wr_ready(m_wr_ready),
      .m_wr_slot(m_wr_slot),
      .m_wr_beat(m_wr_beat),
      .m_wr_data(m_wr_data),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_slot(m_rd_slot),
      .m_rd_beat(m_rd_beat),
      .m_rd_tag(m_rd_tag),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .m_erd_valid(m_erd_valid),
      .m_erd_ready(m_erd_ready),
      .m_erd_trk(m_erd_trk),
      .m_erd_beat(m_erd_beat),
      .s_erd_valid(s_erd_valid),
      .s_erd_ready(s_erd_ready),
      .s_erd_data(s_erd_data),
      .m_ewr_valid(m_ewr_valid),
      .m_ewr_ready(m_ewr_ready),
      .m_ewr_trk(m_ewr_trk),
      .m_ewr_beat(m_ewr_beat),
      .m_ewr_data(m_ewr_data)
  );

  // RESET AND POWER-UP
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (rst);
  end

  // LINE HITS FOLLOW A FILL
  // The line table starts empty after a reset and gains a line only through a
  // fill, which is proved in amo_slots_hit.sv.
  reg filled_reg;

  always @(posedge clk) begin
    if (rst) begin
      filled_reg <= 1'b0;
    end else if (fill_valid) begin
      filled_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!first && !filled_reg) assume (!job_hit);
  end

  // FIRST BEAT PICK
  // Until the first pick after a reset, the base held in reset is the only
  // difference. The pick made from a base of all ones must match the one taken.
  reg started_reg;

  always @(posedge clk) begin
    if (rst) begin
      started_reg <= 1'b0;
    end else if (u.cur_start) begin
      started_reg <= 1'b1;
    end
  end

  wire other_found;
  wire [1:0] other_idx;

  mkh_find_first #(
      .N(4)
  ) u_other (
      .req  (u.entry_ready),
      .base (2'b11),
      .found(other_found),
      .idx  (other_idx)
  );

  // NO READ DATA BEFORE A READ
  // Neither buffer returns data before its first accepted read since the
  // reset, which amo_read_return.sv proves of mkh_amo_exec and mkh_dbuf.
  reg rd_asked_reg;
  reg erd_asked_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_asked_reg  <= 1'b0;
      erd_asked_reg <= 1'b0;
    end else begin
      if (m_rd_valid && m_rd_ready) rd_asked_reg <= 1'b1;
      if (m_erd_valid && m_erd_ready) erd_asked_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!first && !rd_asked_reg) assume (!s_rd_valid);
    if (!first && !erd_asked_reg) assume (!s_erd_valid);
  end

  always @(*) begin
    if (!first && !started_reg && u.cur_start) begin
      assert (other_found && (other_idx == u.next_idx));
    end
  end

endmodule
