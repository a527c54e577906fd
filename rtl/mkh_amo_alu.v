// Far-atomic execute stage: one 128-bit lane in, two candidate lanes and block terms out.
// The shared include and parameter list carry values this unit does not use.
// verilator lint_off UNUSEDPARAM
module mkh_amo_alu #(
    parameter NUM_CA   = 64,
    parameter NUM_IO   = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK  = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD   = 48
) (
    op,
    cas,
    size,
    word,
    lane_mask,
    old_lane,
    operand_lane,
    compare_lane,
    keep_lane,
    pick_lane,
    block_generate,
    block_propagate,
    sign_decides,
    old_negative,
    old_masked
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam LANE_BYTES = AMO_LANE_W / 8;
  localparam WORD_W = 32;
  localparam BLOCK_W = AMO_BLOCK_W;
  localparam BLOCKS = AMO_LANE_W / BLOCK_W;

  input wire [AMO_OP_W-1:0] op;
  input wire cas;
  input wire [AMO_SIZE_W-1:0] size;
  input wire [1:0] word;  // 32-bit word of the lane that holds the operand
  input wire [LANE_BYTES-1:0] lane_mask;
  input wire [AMO_LANE_W-1:0] old_lane;
  input wire [AMO_LANE_W-1:0] operand_lane;  // operand or swap value in place
  input wire [AMO_LANE_W-1:0] compare_lane;  // compare value moved onto the operand
  output reg [AMO_LANE_W-1:0] keep_lane;  // new lane where no block picks
  output wire [AMO_LANE_W-1:0] pick_lane;  // new lane where every block picks
  output wire [BLOCKS-1:0] block_generate;
  output wire [BLOCKS-1:0] block_propagate;
  output wire sign_decides;  // signed order whose signs differ
  output wire old_negative;
  output wire [AMO_LANE_W-1:0] old_masked;

  // BIT MASK
  reg [AMO_LANE_W-1:0] bit_mask;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < LANE_BYTES; byte_index = byte_index + 1) begin
      bit_mask[byte_index*8+:8] = {8{lane_mask[byte_index]}};
    end
  end

  assign old_masked = old_lane & bit_mask;

  // OPERATION
  wire op_add = !cas && (op == AMO_ADD);
  wire op_order = !cas && ((op == AMO_MIN) || (op == AMO_MAX) || (op == AMO_MINU) ||
      (op == AMO_MAXU));
  wire signed_op = !cas && ((op == AMO_MIN) || (op == AMO_MAX));
  wire is_64 = (size == AMO_SIZE_64);

  // BLOCK TERMS
  // Sums and compares stop at block edges. Each block gives its sum
  // without and with a carry in, and its carry out for both. For MIN and MAX
  // the same pair is the borrow out of old minus operand without and with a
  // borrow in, and for CAS the first term is the block's masked equality. The
  // commit stage chains the terms, so no carry in the forwarding loop runs
  // past one block, whatever adder synthesis builds.
  wire [AMO_LANE_W-1:0] sum_without_lane;
  wire [AMO_LANE_W-1:0] sum_with_lane;
  wire [AMO_LANE_W-1:0] compare_difference = (old_lane ^ compare_lane) & bit_mask;

  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      wire [BLOCK_W-1:0] old_block = old_lane[block*BLOCK_W+:BLOCK_W];
      wire [BLOCK_W-1:0] operand_block = operand_lane[block*BLOCK_W+:BLOCK_W];
      wire [BLOCK_W:0] sum_without = {1'b0, old_block} + {1'b0, operand_block};
      wire [BLOCK_W:0] sum_with = {1'b0, old_block} + {1'b0, operand_block} + 1'b1;
      wire below = old_block < operand_block;
      wire below_or_equal = old_block <= operand_block;
      wire compare_equal = compare_difference[block*BLOCK_W+:BLOCK_W] == {BLOCK_W{1'b0}};

      assign sum_without_lane[block*BLOCK_W+:BLOCK_W] = sum_without[BLOCK_W-1:0];
      assign sum_with_lane[block*BLOCK_W+:BLOCK_W] = sum_with[BLOCK_W-1:0];
      assign block_generate[block] = op_add ? sum_without[BLOCK_W] : op_order ? below : cas &&
          compare_equal;
      assign block_propagate[block] = op_add ? sum_with[BLOCK_W] : op_order && below_or_equal;
    end
  endgenerate

  // SIGNS
  // Signs differ: the negative one is smaller. Else the unsigned order holds.
  wire [1:0] sign_word = is_64 ? {word[1], 1'b1} : word;
  wire old_sign = old_lane[sign_word*WORD_W+WORD_W-1];
  wire operand_sign = operand_lane[sign_word*WORD_W+WORD_W-1];

  assign sign_decides = signed_op && (old_sign != operand_sign);
  assign old_negative = old_sign;

  // CANDIDATE LANES
  // The commit stage takes pick_lane in the blocks that receive a carry, or
  // in every block when the operand wins the order or the compare matches.
  reg [AMO_LANE_W-1:0] plain;

  always @(*) begin
    case (op)
      AMO_SWAP: plain = operand_lane;
      AMO_AND:  plain = old_lane & operand_lane;
      AMO_OR:   plain = old_lane | operand_lane;
      AMO_XOR:  plain = old_lane ^ operand_lane;
      default:  plain = old_lane;
    endcase

    if (op_add) begin
      keep_lane = (sum_without_lane & bit_mask) | (old_lane & ~bit_mask);
    end else if (op_order || cas) begin
      keep_lane = old_lane;
    end else begin
      keep_lane = (plain & bit_mask) | (old_lane & ~bit_mask);
    end
  end

  assign pick_lane = ((op_add ? sum_with_lane : operand_lane) & bit_mask) | (old_lane & ~bit_mask);

endmodule
