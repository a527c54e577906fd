// Far-atomic home buffer with its load, execute and commit pipeline.
// The shared include and parameter list carry values this unit does not use.
// verilator lint_off UNUSEDPARAM
module mkh_amo_exec #(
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
    s_iss_valid,
    s_iss_slot,
    s_iss_offset,
    s_iss_cas,
    s_iss_op,
    s_iss_size,
    s_iss_operand,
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
    m_rd_data,
    m_rd_tag,
    busy
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Issue in cycle 0 gives the result in cycle 3, a read accepted in cycle 0
  // gives its data in cycle 2. The engine and the checker read these, the
  // stages below fix them.
  // verilator lint_off UNUSEDPARAM
  localparam AMO_RES_LAT = 3;
  localparam AMO_RD_LAT = 2;
  // verilator lint_on UNUSEDPARAM

  localparam BUF_ROWS = 2 * AMO_LINES;
  localparam BUF_ROW_W = AMO_SLOT_W + 1;
  localparam LANE_BYTES = AMO_LANE_W / 8;
  localparam VALUE_W = 64;
  localparam WORD_W = 32;
  localparam POS_W = OFFSET_W - 2;  // beat, lane half, 32-bit word
  localparam POS_BEAT = 3;
  localparam POS_HALF = 2;
  localparam BEAT_BIT = OFFSET_W - 1;  // addr[5] of the atomic
  localparam WORD_BYTES = WORD_W / 8;
  localparam VALUE_BYTES = VALUE_W / 8;
  localparam [LANE_BYTES-1:0] WORD_MASK = {{(LANE_BYTES - WORD_BYTES) {1'b0}}, {WORD_BYTES{1'b1}}};
  localparam [LANE_BYTES-1:0] DWORD_MASK = {
    {(LANE_BYTES - VALUE_BYTES) {1'b0}}, {VALUE_BYTES{1'b1}}
  };
  localparam BLOCK_W = AMO_BLOCK_W;
  localparam BLOCKS = AMO_LANE_W / BLOCK_W;
  localparam DWORD_BLOCKS = VALUE_W / BLOCK_W;
  localparam WORD_BLOCKS = WORD_W / BLOCK_W;
  localparam LANE_WORDS = AMO_LANE_W / WORD_W;
  localparam LANE_DWORDS = AMO_LANE_W / VALUE_W;
  localparam ORDER_SPANS = LANE_WORDS + LANE_DWORDS;

  input wire clk;
  input wire rst;

  // issue
  input wire s_iss_valid;
  input wire [AMO_SLOT_W-1:0] s_iss_slot;
  // The two low address bits are zero for every aligned atomic.
  // verilator lint_off UNUSEDSIGNAL
  input wire [OFFSET_W-1:0] s_iss_offset;
  // verilator lint_on UNUSEDSIGNAL
  input wire s_iss_cas;
  input wire [AMO_OP_W-1:0] s_iss_op;
  input wire [AMO_SIZE_W-1:0] s_iss_size;
  input wire [DATA_W-1:0] s_iss_operand;
  input wire [TRK_W-1:0] s_iss_trk;

  // result
  output wire m_res_valid;
  output wire [TRK_W-1:0] m_res_trk;
  output wire m_res_beat;
  output wire [BE_W-1:0] m_res_be;
  output wire [DATA_W-1:0] m_res_data;

  // beat write
  input wire s_wr_valid;
  output wire s_wr_ready;
  input wire [AMO_SLOT_W-1:0] s_wr_slot;
  input wire s_wr_beat;
  input wire [DATA_W-1:0] s_wr_data;

  // beat read
  input wire s_rd_valid;
  output wire s_rd_ready;
  input wire [AMO_SLOT_W-1:0] s_rd_slot;
  input wire s_rd_beat;
  input wire [TRK_W-1:0] s_rd_tag;
  output wire m_rd_valid;
  output wire [DATA_W-1:0] m_rd_data;
  output wire [TRK_W-1:0] m_rd_tag;

  output wire [AMO_LINES-1:0] busy;

  // PORT HANDSHAKES
  wire iss_take = s_iss_valid && !rst;
  wire wr_take = s_wr_valid && s_wr_ready;
  wire rd_take = s_rd_valid && s_rd_ready;

  // HOME BUFFER
  wire ram_rd_en;
  wire [BUF_ROW_W-1:0] ram_rd_addr;
  wire [DATA_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [BUF_ROW_W-1:0] ram_wr_addr;
  wire [DATA_W-1:0] ram_wr_data;
  wire [DATA_W-1:0] ram_wr_mask;

  mkh_ram_1r1w #(
      .DEPTH(BUF_ROWS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask)
  );

  // LOAD STAGE
  // The buffer row arrives in this stage. An atomic issued two or three
  // cycles after an older one on the same lane read the row before that
  // one was written, so the commit and retire lanes are merged in here.
  reg load_valid_reg;
  reg [AMO_SLOT_W-1:0] load_slot_reg;
  reg [POS_W-1:0] load_pos_reg;
  reg load_cas_reg;
  reg [AMO_OP_W-1:0] load_op_reg;
  reg [AMO_SIZE_W-1:0] load_size_reg;
  reg [DATA_W-1:0] load_operand_reg;
  reg [TRK_W-1:0] load_trk_reg;

  // EXECUTE STAGE
  reg exec_valid_reg;
  reg [AMO_SLOT_W-1:0] exec_slot_reg;
  reg [POS_W-1:0] exec_pos_reg;
  reg exec_cas_reg;
  reg [AMO_OP_W-1:0] exec_op_reg;
  reg [AMO_SIZE_W-1:0] exec_size_reg;
  reg [TRK_W-1:0] exec_trk_reg;
  reg [LANE_BYTES-1:0] exec_mask_reg;
  reg [LANE_BYTES-1:0] exec_forward_reg;  // bytes taken from the commit lane
  reg [AMO_LANE_W-1:0] exec_lane_reg;
  reg [AMO_LANE_W-1:0] exec_operand_reg;
  reg [AMO_LANE_W-1:0] exec_compare_reg;

  // COMMIT STAGE
  reg commit_valid_reg;
  reg [AMO_SLOT_W-1:0] commit_slot_reg;
  reg commit_beat_reg;
  reg commit_half_reg;
  reg [TRK_W-1:0] commit_trk_reg;
  reg [LANE_BYTES-1:0] commit_mask_reg;
  reg [AMO_LANE_W-1:0] commit_old_reg;
  reg [AMO_LANE_W-1:0] commit_keep_reg;
  reg [AMO_LANE_W-1:0] commit_pick_reg;
  reg [BLOCKS-1:0] commit_generate_reg;
  reg [BLOCKS-1:0] commit_propagate_reg;
  reg commit_add_reg;
  reg commit_is_64_reg;
  reg commit_cas_reg;
  reg commit_by_order_reg;  // MIN or MAX decided by the unsigned order
  reg commit_max_reg;
  reg [ORDER_SPANS-1:0] commit_span_reg;  // the op's word, or double word, of that order
  reg commit_sign_pick_reg;  // MIN or MAX decided by the signs, for the operand
  wire [AMO_LANE_W-1:0] commit_lane;  // the op's new lane, resolved from the block terms

  // RETIRE STAGE
  reg retire_valid_reg;
  reg [BUF_ROW_W-1:0] retire_row_reg;
  reg retire_half_reg;
  reg [LANE_BYTES-1:0] retire_mask_reg;
  reg [AMO_LANE_W-1:0] retire_lane_reg;

  // READ OUTPUT
  reg read_valid_reg;
  reg [TRK_W-1:0] read_tag_reg;
  reg out_valid_reg;
  reg [TRK_W-1:0] out_tag_reg;
  reg [DATA_W-1:0] out_data_reg;

  // ISSUE AND READ PORT
  // Issue owns the read port, so a beat read waits in any cycle with an issue.
  assign s_rd_ready  = !rst && !s_iss_valid;
  assign ram_rd_en   = iss_take || rd_take;
  assign ram_rd_addr = s_iss_valid ? {s_iss_slot, s_iss_offset[BEAT_BIT]} : {s_rd_slot, s_rd_beat};

  always @(posedge clk) begin
    if (rst) begin
      load_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= s_iss_valid;
    end
  end

  always @(posedge clk) begin
    if (iss_take) begin
      load_slot_reg <= s_iss_slot;
      load_pos_reg <= s_iss_offset[OFFSET_W-1:2];
      load_cas_reg <= s_iss_cas;
      load_op_reg <= s_iss_op;
      load_size_reg <= s_iss_size;
      load_operand_reg <= s_iss_operand;
      load_trk_reg <= s_iss_trk;
    end
  end

  // LANE OF THE LOADED ROW
  wire [BUF_ROW_W-1:0] load_row = {load_slot_reg, load_pos_reg[POS_BEAT]};
  wire load_half = load_pos_reg[POS_HALF];
  wire [AMO_LANE_W-1:0] ram_lane = load_half ? ram_rd_data[DATA_W-1:AMO_LANE_W] :
      ram_rd_data[AMO_LANE_W-1:0];

  wire [BUF_ROW_W-1:0] commit_row = {commit_slot_reg, commit_beat_reg};
  wire [BUF_ROW_W-1:0] exec_row = {exec_slot_reg, exec_pos_reg[POS_BEAT]};
  wire exec_half = exec_pos_reg[POS_HALF];

  wire retire_hit = retire_valid_reg && (retire_row_reg == load_row) &&
      (retire_half_reg == load_half);
  wire commit_hit = commit_valid_reg && (commit_row == load_row) && (commit_half_reg == load_half);
  wire exec_hit = exec_valid_reg && (exec_row == load_row) && (exec_half == load_half);

  // older write first, the commit lane is the newer one
  reg [AMO_LANE_W-1:0] load_lane;
  integer byte_index;

  always @(*) begin
    load_lane = ram_lane;
    for (byte_index = 0; byte_index < LANE_BYTES; byte_index = byte_index + 1) begin
      if (retire_hit && retire_mask_reg[byte_index]) begin
        load_lane[byte_index*8+:8] = retire_lane_reg[byte_index*8+:8];
      end
      if (commit_hit && commit_mask_reg[byte_index]) begin
        load_lane[byte_index*8+:8] = commit_lane[byte_index*8+:8];
      end
    end
  end

  // OPERAND ALIGNMENT
  // The compare value sits in the other half of the 2n-byte block, so a
  // swap of words, double words or lanes moves it onto the operand.
  wire load_is_64 = (load_size_reg == AMO_SIZE_64);
  wire load_is_128 = (load_size_reg == AMO_SIZE_128);
  wire [AMO_LANE_W-1:0] operand_low = load_operand_reg[AMO_LANE_W-1:0];
  wire [AMO_LANE_W-1:0] operand_high = load_operand_reg[DATA_W-1:AMO_LANE_W];
  wire [AMO_LANE_W-1:0] load_operand_lane = load_half ? operand_high : operand_low;
  wire [AMO_LANE_W-1:0] load_other_lane = load_half ? operand_low : operand_high;
  wire [AMO_LANE_W-1:0] dword_swapped = {
    load_operand_lane[0+:VALUE_W], load_operand_lane[VALUE_W+:VALUE_W]
  };
  wire [AMO_LANE_W-1:0] word_swapped = {
    load_operand_lane[2*WORD_W+:WORD_W],
    load_operand_lane[3*WORD_W+:WORD_W],
    load_operand_lane[0+:WORD_W],
    load_operand_lane[WORD_W+:WORD_W]
  };
  wire [AMO_LANE_W-1:0] load_compare_lane = load_is_128 ? load_other_lane :
      load_is_64 ? dword_swapped : word_swapped;

  wire [1:0] load_word = load_pos_reg[1:0];

  // BYTES OF THE OPERAND
  reg [LANE_BYTES-1:0] load_mask;

  always @(*) begin
    if (load_is_128) begin
      load_mask = {LANE_BYTES{1'b1}};
    end else if (load_is_64) begin
      load_mask = DWORD_MASK << (load_word[1] * VALUE_BYTES);
    end else begin
      load_mask = WORD_MASK << (load_word * WORD_BYTES);
    end
  end

  // Same lane in execute now means same lane in commit next cycle, where
  // the execute stage takes those bytes from.
  wire [LANE_BYTES-1:0] load_forward = exec_hit ? exec_mask_reg : {LANE_BYTES{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      exec_valid_reg <= 1'b0;
    end else begin
      exec_valid_reg <= load_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (load_valid_reg) begin
      exec_slot_reg <= load_slot_reg;
      exec_pos_reg <= load_pos_reg;
      exec_cas_reg <= load_cas_reg;
      exec_op_reg <= load_op_reg;
      exec_size_reg <= load_size_reg;
      exec_trk_reg <= load_trk_reg;
      exec_mask_reg <= load_mask;
      exec_forward_reg <= load_forward;
      exec_lane_reg <= load_lane;
      exec_operand_reg <= load_operand_lane;
      exec_compare_reg <= load_compare_lane;
    end
  end

  // EXECUTE
  reg [AMO_LANE_W-1:0] exec_old_lane;

  always @(*) begin
    for (byte_index = 0; byte_index < LANE_BYTES; byte_index = byte_index + 1) begin
      exec_old_lane[byte_index*8+:8] = exec_forward_reg[byte_index] ?
          commit_lane[byte_index*8+:8] : exec_lane_reg[byte_index*8+:8];
    end
  end

  wire [AMO_LANE_W-1:0] exec_keep_lane;
  wire [AMO_LANE_W-1:0] exec_pick_lane;
  wire [BLOCKS-1:0] exec_generate;
  wire [BLOCKS-1:0] exec_propagate;
  wire exec_sign_decides;
  wire exec_old_negative;
  wire [AMO_LANE_W-1:0] exec_old_masked;

  mkh_amo_alu #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_alu (
      .op             (exec_op_reg),
      .cas            (exec_cas_reg),
      .size           (exec_size_reg),
      .word           (exec_pos_reg[1:0]),
      .lane_mask      (exec_mask_reg),
      .old_lane       (exec_old_lane),
      .operand_lane   (exec_operand_reg),
      .compare_lane   (exec_compare_reg),
      .keep_lane      (exec_keep_lane),
      .pick_lane      (exec_pick_lane),
      .block_generate (exec_generate),
      .block_propagate(exec_propagate),
      .sign_decides   (exec_sign_decides),
      .old_negative   (exec_old_negative),
      .old_masked     (exec_old_masked)
  );

  wire exec_add = !exec_cas_reg && (exec_op_reg == AMO_ADD);
  wire exec_order = !exec_cas_reg && ((exec_op_reg == AMO_MIN) || (exec_op_reg == AMO_MAX) ||
      (exec_op_reg == AMO_MINU) || (exec_op_reg == AMO_MAXU));
  wire exec_max = (exec_op_reg == AMO_MAX) || (exec_op_reg == AMO_MAXU);
  wire exec_is_64 = exec_size_reg == AMO_SIZE_64;
  wire exec_by_order = exec_order && !exec_sign_decides;
  wire [LANE_WORDS-1:0] exec_word_span = (exec_by_order && !exec_is_64) ?
      ({{(LANE_WORDS - 1) {1'b0}}, 1'b1} << exec_pos_reg[1:0]) : {LANE_WORDS{1'b0}};
  wire [LANE_DWORDS-1:0] exec_dword_span = (exec_by_order && exec_is_64) ?
      ({{(LANE_DWORDS - 1) {1'b0}}, 1'b1} << exec_pos_reg[1]) : {LANE_DWORDS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      commit_valid_reg <= 1'b0;
    end else begin
      commit_valid_reg <= exec_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (exec_valid_reg) begin
      commit_slot_reg <= exec_slot_reg;
      commit_beat_reg <= exec_pos_reg[POS_BEAT];
      commit_half_reg <= exec_pos_reg[POS_HALF];
      commit_trk_reg <= exec_trk_reg;
      commit_mask_reg <= exec_mask_reg;
      commit_old_reg <= exec_old_masked;
      commit_keep_reg <= exec_keep_lane;
      commit_pick_reg <= exec_pick_lane;
      commit_generate_reg <= exec_generate;
      commit_propagate_reg <= exec_propagate;
      commit_add_reg <= exec_add;
      commit_is_64_reg <= exec_is_64;
      commit_cas_reg <= exec_cas_reg;
      commit_by_order_reg <= exec_by_order;
      commit_max_reg <= exec_max;
      commit_span_reg <= {exec_dword_span, exec_word_span};
      commit_sign_pick_reg <= exec_order && exec_sign_decides &&
          (exec_max ? exec_old_negative : !exec_old_negative);
    end
  end

  // COMMIT LANE
  // Block carries, or borrows for MIN and MAX, are chained here within a
  // double word, and the high word of a 32-bit op starts afresh. The carry or
  // borrow out of every word and double word is formed side by side, and an
  // order op takes its own by its span.
  wire [BLOCKS-1:0] word_chain;  // out of each block, from the start of its word
  wire [LANE_WORDS-1:0] word_out;
  wire [LANE_DWORDS-1:0] dword_out;
  wire [BLOCKS-1:0] block_carry_in;
  wire [BLOCKS-1:0] block_pick;

  genvar part;
  generate
    for (part = 0; part < BLOCKS; part = part + 1) begin : g_word_chain
      if (part % WORD_BLOCKS == 0) begin : g_first
        assign word_chain[part] = commit_generate_reg[part];
      end else begin : g_next
        assign word_chain[part] = commit_generate_reg[part] ||
            (commit_propagate_reg[part] && word_chain[part-1]);
      end
    end

    for (part = 0; part < LANE_WORDS; part = part + 1) begin : g_word_out
      assign word_out[part] = word_chain[part*WORD_BLOCKS+WORD_BLOCKS-1];
    end

    for (part = 0; part < LANE_DWORDS; part = part + 1) begin : g_dword_out
      wire high_through = &commit_propagate_reg[(2*part+1)*WORD_BLOCKS+:WORD_BLOCKS];
      assign dword_out[part] = word_out[2*part+1] || (high_through && word_out[2*part]);
    end

    for (part = 0; part < BLOCKS; part = part + 1) begin : g_carry
      if (part % DWORD_BLOCKS == 0) begin : g_first
        assign block_carry_in[part] = 1'b0;
      end else if (part % WORD_BLOCKS == 0) begin : g_word
        assign block_carry_in[part] = commit_is_64_reg && word_out[part/WORD_BLOCKS-1];
      end else begin : g_inner
        assign block_carry_in[part] = commit_generate_reg[part-1] ||
            (commit_propagate_reg[part-1] && block_carry_in[part-1]);
      end
    end
  endgenerate

  wire unsigned_below = |({dword_out, word_out} & commit_span_reg);
  wire order_pick = commit_by_order_reg && (unsigned_below == commit_max_reg);
  wire lane_pick = commit_sign_pick_reg || order_pick || (commit_cas_reg && (&commit_generate_reg));

  assign block_pick = commit_add_reg ? block_carry_in : {BLOCKS{lane_pick}};

  generate
    for (part = 0; part < BLOCKS; part = part + 1) begin : g_lane
      assign commit_lane[part*BLOCK_W+:BLOCK_W] = block_pick[part] ?
          commit_pick_reg[part*BLOCK_W+:BLOCK_W] : commit_keep_reg[part*BLOCK_W+:BLOCK_W];
    end
  endgenerate

  // COMMIT
  // The lane write takes the write port, so a beat write waits in that cycle.
  // Reset drops the write of an atomic caught in this stage.
  wire commit_write = commit_valid_reg && !rst;
  wire [BE_W-1:0] commit_be = commit_half_reg ? {commit_mask_reg, {LANE_BYTES{1'b0}}} :
      {{LANE_BYTES{1'b0}}, commit_mask_reg};
  reg [DATA_W-1:0] commit_bit_mask;

  always @(*) begin
    for (byte_index = 0; byte_index < BE_W; byte_index = byte_index + 1) begin
      commit_bit_mask[byte_index*8+:8] = {8{commit_be[byte_index]}};
    end
  end

  assign s_wr_ready = !rst && !commit_valid_reg;
  assign ram_wr_en = commit_write || wr_take;
  assign ram_wr_addr = commit_valid_reg ? commit_row : {s_wr_slot, s_wr_beat};
  assign ram_wr_data = commit_valid_reg ? {2{commit_lane}} : s_wr_data;
  assign ram_wr_mask = commit_valid_reg ? commit_bit_mask : {DATA_W{1'b1}};

  assign m_res_valid = commit_write;
  assign m_res_trk = commit_trk_reg;
  assign m_res_beat = commit_beat_reg;
  assign m_res_be = commit_be;
  assign m_res_data = commit_half_reg ? {commit_old_reg, {AMO_LANE_W{1'b0}}} :
      {{AMO_LANE_W{1'b0}}, commit_old_reg};

  // RETIRE
  always @(posedge clk) begin
    if (rst) begin
      retire_valid_reg <= 1'b0;
    end else begin
      retire_valid_reg <= commit_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (commit_valid_reg) begin
      retire_row_reg  <= commit_row;
      retire_half_reg <= commit_half_reg;
      retire_mask_reg <= commit_mask_reg;
      retire_lane_reg <= commit_lane;
    end
  end

  // BUSY LINES
  reg [AMO_LINES-1:0] busy_lines;

  always @(*) begin
    busy_lines = {AMO_LINES{1'b0}};
    if (load_valid_reg) begin
      busy_lines[load_slot_reg] = 1'b1;
    end
    if (exec_valid_reg) begin
      busy_lines[exec_slot_reg] = 1'b1;
    end
    if (commit_valid_reg) begin
      busy_lines[commit_slot_reg] = 1'b1;
    end
  end

  assign busy = rst ? {AMO_LINES{1'b0}} : busy_lines;

  // BEAT READ
  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      read_valid_reg <= rd_take;
      out_valid_reg  <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      read_tag_reg <= s_rd_tag;
    end
    if (read_valid_reg) begin
      out_tag_reg  <= read_tag_reg;
      out_data_reg <= ram_rd_data;
    end
  end

  assign m_rd_valid = out_valid_reg && !rst;
  assign m_rd_tag   = out_tag_reg;
  assign m_rd_data  = out_data_reg;

endmodule
