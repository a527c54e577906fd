// Far-atomic issue: tracker pick, operand read, result queue and the CompData merge.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_amo_issue #(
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
    iss_req,
    iss_err,
    iss_block,
    pick_valid,
    pick_trk,
    trk_slot,
    opnd_rd_en,
    opnd_rd_row,
    opnd_rd_data,
    info_rd_data,
    m_iss_valid,
    m_iss_slot,
    m_iss_offset,
    m_iss_cas,
    m_iss_op,
    m_iss_size,
    m_iss_operand,
    m_iss_trk,
    s_res_valid,
    s_res_trk,
    s_res_beat,
    s_res_be,
    s_res_data,
    exec_busy,
    slot_busy,
    inflight,
    s_dcd_valid,
    s_dcd_ready,
    s_dcd_tgt,
    s_dcd_txn,
    s_dcd_htxn,
    s_dcd_beat,
    s_dcd_state,
    s_dcd_status,
    s_dcd_be,
    s_dcd_data,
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
    res_sent
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam INFO_W = OFFSET_W + AMO_OP_W + AMO_SIZE_W + 1 + AGENT_W + TXN_W;
  localparam RES_DEPTH = 8;
  localparam RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam [RES_CNT_W-1:0] RES_LIMIT = RES_DEPTH;
  localparam SIDE_W = AGENT_W + TXN_W;
  localparam OUT_W = AGENT_W + TXN_W + TRK_W + 1 + STS_W + BE_W + DATA_W;

  input wire clk;
  input wire rst;

  // tracker requests
  input wire [NUM_TRK-1:0] iss_req;
  input wire [NUM_TRK-1:0] iss_err;  // the fill failed, send the error reply instead
  input wire iss_block;  // no pick this cycle
  output wire pick_valid;
  output wire [TRK_W-1:0] pick_trk;
  input wire [AMO_SLOT_W-1:0] trk_slot;  // slot of pick_trk

  // operand and request fields, read with the pick
  output wire opnd_rd_en;
  output wire [TRK_W-1:0] opnd_rd_row;
  input wire [DATA_W-1:0] opnd_rd_data;
  input wire [INFO_W-1:0] info_rd_data;

  // issue to the ALU pipeline
  output wire m_iss_valid;
  output wire [AMO_SLOT_W-1:0] m_iss_slot;
  output wire [OFFSET_W-1:0] m_iss_offset;
  output wire m_iss_cas;
  output wire [AMO_OP_W-1:0] m_iss_op;
  output wire [AMO_SIZE_W-1:0] m_iss_size;
  output wire [DATA_W-1:0] m_iss_operand;
  output wire [TRK_W-1:0] m_iss_trk;

  // results, never stalled
  input wire s_res_valid;
  input wire [TRK_W-1:0] s_res_trk;
  input wire s_res_beat;
  input wire [BE_W-1:0] s_res_be;
  input wire [DATA_W-1:0] s_res_data;

  // lines with an atomic in flight
  input wire [AMO_LINES-1:0] exec_busy;
  output wire [AMO_LINES-1:0] slot_busy;
  output wire inflight;

  // CompData beats of the data buffer
  input wire s_dcd_valid;
  output wire s_dcd_ready;
  input wire [AGENT_W-1:0] s_dcd_tgt;
  input wire [TXN_W-1:0] s_dcd_txn;
  input wire [TRK_W-1:0] s_dcd_htxn;
  input wire s_dcd_beat;
  input wire [LST_W-1:0] s_dcd_state;
  input wire [STS_W-1:0] s_dcd_status;
  input wire [BE_W-1:0] s_dcd_be;
  input wire [DATA_W-1:0] s_dcd_data;

  // CompData to the mesh port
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
  output reg [NUM_TRK-1:0] res_sent;

  // RESERVATIONS
  // A pick reserves its place in the result queue until its result or error is pushed.
  reg [RES_CNT_W-1:0] resv_reg;
  wire [RES_CNT_W-1:0] res_count;
  wire res_push;
  wire room = (res_count + resv_reg) < RES_LIMIT;

  // PICK
  // An error reply has one register, so no error pick is made while one is in the
  // issue stage or waits for its cycle. It waits at most until the result slot
  // that its own pick left empty.
  reg [TRK_W-1:0] base_reg;
  wire pick_found;
  wire [TRK_W-1:0] pick_idx;
  wire err_hold;

  mkh_find_first #(
      .N(NUM_TRK)
  ) u_pick (
      .req  (iss_req | (err_hold ? {NUM_TRK{1'b0}} : iss_err)),
      .base (base_reg),
      .found(pick_found),
      .idx  (pick_idx)
  );

  assign pick_valid = pick_found && room && !iss_block;
  assign pick_trk = pick_idx;
  assign opnd_rd_en = pick_valid;
  assign opnd_rd_row = pick_idx;

  always @(posedge clk) begin
    if (rst) begin
      base_reg <= {TRK_W{1'b0}};
    end else if (pick_valid) begin
      base_reg <= pick_idx + 1'b1;
    end
  end

  // ISSUE STAGE
  reg stage_valid_reg;
  reg stage_err_reg;
  reg [TRK_W-1:0] stage_trk_reg;
  reg [AMO_SLOT_W-1:0] stage_slot_reg;
  reg last_valid_reg;
  reg [AMO_SLOT_W-1:0] last_slot_reg;
  wire [AMO_OP_W-1:0] stage_op;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
      last_valid_reg  <= 1'b0;
    end else begin
      stage_valid_reg <= pick_valid;
      last_valid_reg  <= stage_valid_reg && !stage_err_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      stage_err_reg  <= iss_err[pick_idx];
      stage_trk_reg  <= pick_idx;
      stage_slot_reg <= trk_slot;
    end
    last_slot_reg <= stage_slot_reg;
  end

  wire [OFFSET_W-1:0] info_offset;
  wire [AMO_SIZE_W-1:0] info_size;
  wire info_cas;
  wire [AGENT_W-1:0] info_src;
  wire [TXN_W-1:0] info_txn;

  assign {info_offset, stage_op, info_size, info_cas, info_src, info_txn} = info_rd_data;

  wire stage_issue = stage_valid_reg && !stage_err_reg;

  assign m_iss_valid = stage_issue;
  assign m_iss_slot = stage_slot_reg;
  assign m_iss_offset = info_offset;
  assign m_iss_cas = info_cas;
  assign m_iss_op = stage_op;
  assign m_iss_size = info_size;
  assign m_iss_operand = opnd_rd_data;
  assign m_iss_trk = stage_trk_reg;

  // The pipeline raises busy only from the cycle after an issue, so the issue
  // stage and the cycle after it count as busy here. An error reply holds no line.
  assign slot_busy = exec_busy
      | (stage_issue ? ({{(AMO_LINES - 1) {1'b0}}, 1'b1} << stage_slot_reg) : {AMO_LINES{1'b0}})
      | (last_valid_reg ? ({{(AMO_LINES - 1) {1'b0}}, 1'b1} << last_slot_reg) : {AMO_LINES{1'b0}});

  // REQUESTER OF EACH ISSUED ATOMIC
  // Results come back in issue order, so the requester fields wait in a queue.
  wire side_valid;
  wire [SIDE_W-1:0] side_head;
  // verilator lint_off UNUSEDSIGNAL
  wire side_ready;
  wire [$clog2(RES_DEPTH+1)-1:0] side_count;
  // verilator lint_on UNUSEDSIGNAL

  mkh_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(RES_DEPTH)
  ) u_side (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage_issue),
      .s_ready(side_ready),
      .s_data ({info_src, info_txn}),
      .m_valid(side_valid),
      .m_ready(s_res_valid),
      .m_data (side_head),
      .count  (side_count)
  );

  assign inflight = side_valid || stage_valid_reg || (resv_reg != {RES_CNT_W{1'b0}});

  // ERROR REPLY
  // One beat at the atomic's position with status STS_DATA_ERR. It waits for a
  // cycle without a result, and its place is already reserved.
  reg err_valid_reg;
  reg [OUT_W-1:0] err_flit_reg;
  reg [BE_W-1:0] err_be;

  always @(*) begin
    case (info_size)
      AMO_SIZE_32: err_be = {{(BE_W - 4) {1'b0}}, 4'hf} << info_offset[4:0];
      AMO_SIZE_64: err_be = {{(BE_W - 8) {1'b0}}, 8'hff} << info_offset[4:0];
      default: err_be = {{(BE_W - 16) {1'b0}}, 16'hffff} << info_offset[4:0];
    endcase
  end

  wire err_take = stage_valid_reg && stage_err_reg;
  wire err_push = err_valid_reg && !s_res_valid;

  assign err_hold = err_take || err_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= 1'b0;
    end else if (err_take) begin
      err_valid_reg <= 1'b1;
    end else if (err_push) begin
      err_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (err_take) begin
      err_flit_reg <= {
        info_src,
        info_txn,
        stage_trk_reg,
        info_offset[OFFSET_W-1],
        STS_DATA_ERR,
        err_be,
        {DATA_W{1'b0}}
      };
    end
  end

  // RESULT QUEUE
  wire [SIDE_W-1:0] res_req = side_head;
  wire [OUT_W-1:0] res_flit = {res_req, s_res_trk, s_res_beat, STS_OK, s_res_be, s_res_data};
  wire res_out_valid;
  wire res_out_ready;
  wire [OUT_W-1:0] res_out;
  // verilator lint_off UNUSEDSIGNAL
  wire res_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign res_push = s_res_valid || err_push;

  mkh_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(RES_DEPTH)
  ) u_res (
      .clk    (clk),
      .rst    (rst),
      .s_valid(res_push),
      .s_ready(res_in_ready),
      .s_data (s_res_valid ? res_flit : err_flit_reg),
      .m_valid(res_out_valid),
      .m_ready(res_out_ready),
      .m_data (res_out),
      .count  (res_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      resv_reg <= {RES_CNT_W{1'b0}};
    end else if (pick_valid && !res_push) begin
      resv_reg <= resv_reg + 1'b1;
    end else if (!pick_valid && res_push) begin
      resv_reg <= resv_reg - 1'b1;
    end
  end

  // COMPDATA MERGE
  // Line beats of the data buffer and atomic results take turns. A beat that
  // waits for the mesh port keeps its source until it is taken.
  reg turn_reg;  // 1: results first
  reg hold_reg;
  reg hold_res_reg;
  wire take_res = hold_reg ? hold_res_reg : (res_out_valid && (turn_reg || !s_dcd_valid));
  wire take_dcd = s_dcd_valid && !take_res;

  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= 1'b0;
      hold_reg <= 1'b0;
      hold_res_reg <= 1'b0;
    end else begin
      if (m_cdat_valid && m_cdat_ready) begin
        turn_reg <= take_dcd;
      end
      hold_reg <= m_cdat_valid && !m_cdat_ready;
      hold_res_reg <= take_res;
    end
  end

  assign m_cdat_valid = res_out_valid || s_dcd_valid;
  assign res_out_ready = m_cdat_ready && take_res;
  assign s_dcd_ready = m_cdat_ready && take_dcd;

  wire [AGENT_W-1:0] res_tgt;
  wire [TXN_W-1:0] res_txn;
  wire [TRK_W-1:0] res_htxn;
  wire res_beat;
  wire [STS_W-1:0] res_status;
  wire [BE_W-1:0] res_be;
  wire [DATA_W-1:0] res_data;

  assign {res_tgt, res_txn, res_htxn, res_beat, res_status, res_be, res_data} = res_out;

  assign m_cdat_tgt = take_res ? res_tgt : s_dcd_tgt;
  assign m_cdat_txn = take_res ? res_txn : s_dcd_txn;
  assign m_cdat_htxn = take_res ? res_htxn : s_dcd_htxn;
  assign m_cdat_beat = take_res ? res_beat : s_dcd_beat;
  assign m_cdat_state = take_res ? LST_I : s_dcd_state;
  assign m_cdat_status = take_res ? res_status : s_dcd_status;
  assign m_cdat_be = take_res ? res_be : s_dcd_be;
  assign m_cdat_data = take_res ? res_data : s_dcd_data;

  // RESULT SENT
  integer t;

  always @(posedge clk) begin
    for (t = 0; t < NUM_TRK; t = t + 1) begin
      if (rst) begin
        res_sent[t] <= 1'b0;
      end else begin
        res_sent[t] <= res_out_ready && (res_htxn == t[TRK_W-1:0]);
      end
    end
  end

endmodule
