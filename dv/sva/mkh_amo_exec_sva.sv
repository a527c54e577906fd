module mkh_amo_exec_sva #(
    parameter NUM_CA      = 64,
    parameter NUM_IO      = 16,
    parameter NUM_PTRS    = 4,
    parameter NUM_TRK     = 64,
    parameter NUM_SETS    = 4096,
    parameter NUM_WAYS    = 16,
    parameter MAX_RD      = 48,
    parameter AMO_RES_LAT = 3,
    parameter AMO_RD_LAT  = 2
) (
    clk,
    rst,
    s_iss_valid,
    s_iss_slot,
    s_iss_offset,
    s_iss_cas,
    s_iss_op,
    s_iss_size,
    s_iss_trk,
    m_res_valid,
    m_res_trk,
    m_res_beat,
    m_res_be,
    m_res_data,
    s_wr_valid,
    s_wr_ready,
    s_wr_slot,
    s_wr_beat,
    s_wr_data,
    s_rd_valid,
    s_rd_ready,
    s_rd_slot,
    s_rd_beat,
    s_rd_tag,
    m_rd_valid,
    m_rd_tag,
    busy,
    ram_rd_en,
    ram_rd_addr,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_mask,
    exec_valid_reg,
    exec_op_reg,
    exec_cas_reg,
    exec_size_reg,
    exec_pos_reg,
    exec_mask_reg,
    exec_old_lane,
    exec_operand_reg,
    exec_compare_reg,
    commit_valid_reg,
    commit_lane
);
  `include "mkh_defs.vh"

  localparam BUF_ROW_W = AMO_SLOT_W + 1;

  input wire clk;
  input wire rst;
  input wire s_iss_valid;
  input wire [AMO_SLOT_W-1:0] s_iss_slot;
  input wire [OFFSET_W-1:0] s_iss_offset;
  input wire s_iss_cas;
  input wire [AMO_OP_W-1:0] s_iss_op;
  input wire [AMO_SIZE_W-1:0] s_iss_size;
  input wire [TRK_W-1:0] s_iss_trk;
  input wire m_res_valid;
  input wire [TRK_W-1:0] m_res_trk;
  input wire m_res_beat;
  input wire [BE_W-1:0] m_res_be;
  input wire [DATA_W-1:0] m_res_data;
  input wire s_wr_valid;
  input wire s_wr_ready;
  input wire [AMO_SLOT_W-1:0] s_wr_slot;
  input wire s_wr_beat;
  input wire [DATA_W-1:0] s_wr_data;
  input wire s_rd_valid;
  input wire s_rd_ready;
  input wire [AMO_SLOT_W-1:0] s_rd_slot;
  input wire s_rd_beat;
  input wire [TRK_W-1:0] s_rd_tag;
  input wire m_rd_valid;
  input wire [TRK_W-1:0] m_rd_tag;
  input wire [AMO_LINES-1:0] busy;
  input wire ram_rd_en;
  input wire [BUF_ROW_W-1:0] ram_rd_addr;
  input wire ram_wr_en;
  input wire [BUF_ROW_W-1:0] ram_wr_addr;
  input wire [DATA_W-1:0] ram_wr_mask;
  input wire exec_valid_reg;
  input wire [AMO_OP_W-1:0] exec_op_reg;
  input wire exec_cas_reg;
  input wire [AMO_SIZE_W-1:0] exec_size_reg;
  input wire [OFFSET_W-3:0] exec_pos_reg;
  input wire [AMO_LANE_W/8-1:0] exec_mask_reg;
  input wire [AMO_LANE_W-1:0] exec_old_lane;
  input wire [AMO_LANE_W-1:0] exec_operand_reg;
  input wire [AMO_LANE_W-1:0] exec_compare_reg;
  input wire commit_valid_reg;
  input wire [AMO_LANE_W-1:0] commit_lane;

  wire wr_take = s_wr_valid && s_wr_ready;
  wire rd_take = s_rd_valid && s_rd_ready;

  // EXPECTED BYTE ENABLES of the issued atomic
  wire [4:0] iss_bytes = (s_iss_size == AMO_SIZE_32) ? 5'd4 :
      (s_iss_size == AMO_SIZE_64) ? 5'd8 : 5'd16;
  wire [BE_W-1:0] iss_be = ((BE_W'(1) << iss_bytes) - 1'b1) << s_iss_offset[4:0];

  reg [DATA_W-1:0] res_bit_mask;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < BE_W; byte_index = byte_index + 1) begin
      res_bit_mask[byte_index*8+:8] = {8{m_res_be[byte_index]}};
    end
  end

  // ISSUE RULES
  // op is ignored with CAS, 128 bits only with CAS, natural alignment
  a_iss_op :
  assert property (@(posedge clk) disable iff (rst)
      s_iss_valid |-> s_iss_cas || (s_iss_op <= AMO_MAXU));

  a_iss_size :
  assert property (@(posedge clk) disable iff (rst)
      s_iss_valid |-> (s_iss_size == AMO_SIZE_32) || (s_iss_size == AMO_SIZE_64) ||
      (s_iss_cas && (s_iss_size == AMO_SIZE_128)));

  a_iss_aligned :
  assert property (@(posedge clk) disable iff (rst)
      s_iss_valid |-> (s_iss_offset[3:0] & (iss_bytes[3:0] - 1'b1)) == 4'd0);

  a_iss_known :
  assert property (@(posedge clk) disable iff (rst) s_iss_valid |-> !$isunknown(
      {s_iss_slot, s_iss_offset, s_iss_cas, s_iss_size, s_iss_trk}
  ));

  // ONE RESULT PER ISSUE
  // A reset before the lane write drops the atomic, and disable iff ends
  // the attempt with it.
  a_result_follows_issue :
  assert property (@(posedge clk) disable iff (rst)
      s_iss_valid |-> ##AMO_RES_LAT m_res_valid && (m_res_trk == $past(
      s_iss_trk, AMO_RES_LAT
  )) && (m_res_beat == $past(
      s_iss_offset[5], AMO_RES_LAT
  )) && (m_res_be == $past(
      iss_be, AMO_RES_LAT
  )));

  a_result_has_issue :
  assert property (@(posedge clk) disable iff (rst) m_res_valid |-> $past(
      s_iss_valid && !rst, AMO_RES_LAT
  ) && !$past(
      rst, 1
  ) && !$past(
      rst, 2
  ));

  a_result_zero_elsewhere :
  assert property (@(posedge clk) disable iff (rst)
      m_res_valid |-> (m_res_data & ~res_bit_mask) == {DATA_W{1'b0}});

  a_result_known :
  assert property (@(posedge clk) disable iff (rst) m_res_valid |-> !$isunknown(m_res_data));

  // LANE WRITE
  // Each atomic writes exactly its own bytes in the result cycle, and a beat
  // write waits in that cycle.
  a_lane_write :
  assert property (@(posedge clk) disable iff (rst)
      m_res_valid |-> ram_wr_en && !s_wr_ready && (ram_wr_addr[0] == m_res_beat) &&
      (ram_wr_mask == res_bit_mask));

  a_wr_ready_only_for_lane :
  assert property (@(posedge clk) disable iff (rst) !s_wr_ready |-> m_res_valid);

  a_beat_write :
  assert property (@(posedge clk) disable iff (rst)
      wr_take |-> ram_wr_en && (ram_wr_addr == {s_wr_slot, s_wr_beat}) &&
      (ram_wr_mask == {DATA_W{1'b1}}));

  // READ PORT
  a_rd_ready :
  assert property (@(posedge clk) s_rd_ready == (!rst && !s_iss_valid));

  a_issue_reads_row :
  assert property (@(posedge clk) disable iff (rst)
      s_iss_valid |-> ram_rd_en && (ram_rd_addr == {s_iss_slot, s_iss_offset[5]}));

  a_read_row :
  assert property (@(posedge clk) disable iff (rst)
      rd_take |-> ram_rd_en && (ram_rd_addr == {s_rd_slot, s_rd_beat}));

  a_read_data :
  assert property (@(posedge clk) disable iff (rst)
      rd_take |-> ##AMO_RD_LAT m_rd_valid && (m_rd_tag == $past(
      s_rd_tag, AMO_RD_LAT
  )));

  a_read_has_request :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> $past(
      rd_take, AMO_RD_LAT
  ) && !$past(
      rst, 1
  ));

  // INPUT HANDSHAKES
  a_wr_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_wr_valid && !s_wr_ready |=> s_wr_valid && $stable(
      s_wr_slot
  ) && $stable(
      s_wr_beat
  ) && $stable(
      s_wr_data
  ));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_rd_valid && !s_rd_ready |=> s_rd_valid && $stable(
      s_rd_slot
  ) && $stable(
      s_rd_beat
  ) && $stable(
      s_rd_tag
  ));

  // ENGINE ORDERING RULES
  // No beat write to a line with an atomic in the pipeline, nor to the row
  // an atomic reads in the same cycle.
  a_wr_line_idle :
  assert property (@(posedge clk) disable iff (rst)
      wr_take |-> !busy[s_wr_slot] &&
      !(s_iss_valid && ({s_iss_slot, s_iss_offset[5]} == {s_wr_slot, s_wr_beat})));

  // BUSY LINES
  // busy is set from the cycle after issue up to the lane write, and falls
  // only after a lane write to that line. The history is kept in registers
  // because Verilator 5.052 returned zero for $past of per-line nets declared
  // in the generate loop.
  wire [AMO_LINES-1:0] issued_now = (s_iss_valid && !rst) ? ({{(AMO_LINES - 1) {1'b0}}, 1'b1} <<
                                                              s_iss_slot) : {AMO_LINES{1'b0}};
  wire [AMO_LINES-1:0] lane_write_now = m_res_valid ?
      ({{(AMO_LINES - 1) {1'b0}}, 1'b1} << ram_wr_addr[BUF_ROW_W-1:1]) : {AMO_LINES{1'b0}};
  reg [AMO_LINES-1:0] issued_1;
  reg [AMO_LINES-1:0] issued_2;
  reg [AMO_LINES-1:0] issued_3;
  reg [AMO_LINES-1:0] lane_write_1;
  reg [AMO_LINES-1:0] busy_1;

  always @(posedge clk) begin
    issued_1 <= issued_now;
    issued_2 <= issued_1;
    issued_3 <= issued_2;
    lane_write_1 <= lane_write_now;
    busy_1 <= rst ? {AMO_LINES{1'b0}} : busy;
  end

  genvar line;
  generate
    for (line = 0; line < AMO_LINES; line = line + 1) begin : g_line
      a_busy_after_issue :
      assert property (@(posedge clk) disable iff (rst)
          issued_now[line] |=> busy[line] [* AMO_RES_LAT]);

      a_busy_has_issue :
      assert property (@(posedge clk) disable iff (rst)
          busy[line] |-> issued_1[line] || issued_2[line] || issued_3[line]);

      a_busy_falls_after_write :
      assert property (@(posedge clk) disable iff (rst)
          busy_1[line] && !busy[line] |-> lane_write_1[line]);
    end
  endgenerate

  // REFERENCE LANE
  // The lane each op must commit, from whole-word arithmetic on the execute
  // stage's inputs, against the engine's lane built from 16-bit blocks.
  reg [AMO_LANE_W-1:0] reference_lane;
  reg [AMO_LANE_W-1:0] reference_reg;
  reg [AMO_LANE_W-1:0] reference_bits;
  reg [AMO_LANE_W-1:0] reference_candidate;
  reg [63:0] reference_old;
  reg [63:0] reference_operand;
  reg [63:0] reference_value;
  reg reference_below;
  integer reference_base;
  integer reference_byte;
  wire [AMO_LANE_W+31:0] old_padded = {32'd0, exec_old_lane};  // a 64-bit view of the top word
  wire [AMO_LANE_W+31:0] operand_padded = {32'd0, exec_operand_reg};

  always @(*) begin
    for (
        reference_byte = 0; reference_byte < AMO_LANE_W / 8; reference_byte = reference_byte + 1
    ) begin
      reference_bits[reference_byte*8+:8] = {8{exec_mask_reg[reference_byte]}};
    end
    reference_base = (exec_size_reg == AMO_SIZE_64) ? 64 * exec_pos_reg[1] : 32 * exec_pos_reg[1:0];
    reference_old = old_padded[reference_base+:64];
    reference_operand = operand_padded[reference_base+:64];
    if (exec_size_reg != AMO_SIZE_64) begin
      reference_old = {
        {32{reference_old[31] && (exec_op_reg == AMO_MIN || exec_op_reg == AMO_MAX)}},
        reference_old[31:0]
      };
      reference_operand = {
        {32{reference_operand[31] && (exec_op_reg == AMO_MIN || exec_op_reg == AMO_MAX)}},
        reference_operand[31:0]
      };
    end
    reference_below = (exec_op_reg == AMO_MIN || exec_op_reg == AMO_MAX) ?
        ($signed(reference_old) < $signed(reference_operand)) : (reference_old < reference_operand);
    case (exec_op_reg)
      AMO_ADD: reference_value = reference_old + reference_operand;
      AMO_MIN, AMO_MINU: reference_value = reference_below ? reference_old : reference_operand;
      AMO_MAX, AMO_MAXU: reference_value = reference_below ? reference_operand : reference_old;
      default: reference_value = reference_old;
    endcase

    reference_candidate = exec_old_lane;
    if (exec_cas_reg) begin
      if (((exec_old_lane ^ exec_compare_reg) & reference_bits) == '0) begin
        reference_candidate = exec_operand_reg;
      end
    end else begin
      case (exec_op_reg)
        AMO_SWAP: reference_candidate = exec_operand_reg;
        AMO_AND:  reference_candidate = exec_old_lane & exec_operand_reg;
        AMO_OR:   reference_candidate = exec_old_lane | exec_operand_reg;
        AMO_XOR:  reference_candidate = exec_old_lane ^ exec_operand_reg;
        AMO_ADD, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU: begin
          if (exec_size_reg == AMO_SIZE_64) begin
            reference_candidate[reference_base+:64] = reference_value;
          end else begin
            reference_candidate[reference_base+:32] = reference_value[31:0];
          end
        end
        default:  reference_candidate = exec_old_lane;
      endcase
    end
    reference_lane = (reference_candidate & reference_bits) | (exec_old_lane & ~reference_bits);
  end

  always @(posedge clk) begin
    if (exec_valid_reg) begin
      reference_reg <= reference_lane;
    end
  end

  a_commit_lane :
  assert property (@(posedge clk) disable iff (rst) commit_valid_reg |-> commit_lane == reference_reg);

  // RESET
  a_idle_in_reset :
  assert property (@(posedge clk)
      rst |-> !m_res_valid && !m_rd_valid && !s_wr_ready && !s_rd_ready &&
      (busy == {AMO_LINES{1'b0}}) && !ram_wr_en);

  a_outputs_known :
  assert property (@(posedge clk) !$isunknown(
      {m_res_valid, m_rd_valid, s_wr_ready, s_rd_ready, busy}
  ));

endmodule

bind mkh_amo_exec mkh_amo_exec_sva #(
    .NUM_CA     (NUM_CA),
    .NUM_IO     (NUM_IO),
    .NUM_PTRS   (NUM_PTRS),
    .NUM_TRK    (NUM_TRK),
    .NUM_SETS   (NUM_SETS),
    .NUM_WAYS   (NUM_WAYS),
    .MAX_RD     (MAX_RD),
    .AMO_RES_LAT(AMO_RES_LAT),
    .AMO_RD_LAT (AMO_RD_LAT)
) u_amo_exec_sva (.*);
