// Far-atomic execute stage: one 128-bit lane in, the updated lane out.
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
    operand_value,
    new_lane,
    old_masked
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam LANE_BYTES = AMO_LANE_W / 8;
  localparam VALUE_W = 64;
  localparam WORD_W = 32;

  input wire [AMO_OP_W-1:0] op;
  input wire cas;
  input wire [AMO_SIZE_W-1:0] size;
  input wire [1:0] word;  // 32-bit word of the lane that holds the operand
  input wire [LANE_BYTES-1:0] lane_mask;
  input wire [AMO_LANE_W-1:0] old_lane;
  input wire [AMO_LANE_W-1:0] operand_lane;  // operand or swap value in place
  input wire [AMO_LANE_W-1:0] compare_lane;  // compare value moved onto the operand
  input wire [VALUE_W:0] operand_value;  // operand at bit 0, extended by one bit
  output reg [AMO_LANE_W-1:0] new_lane;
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

  // OLD VALUE AT BIT 0
  // MIN and MAX sign-extend, the rest zero-extend, so one signed compare
  // of 65 bits orders both kinds at either size.
  wire signed_op = !cas && ((op == AMO_MIN) || (op == AMO_MAX));
  wire is_64 = (size == AMO_SIZE_64);
  wire [WORD_W-1:0] old_word = old_lane[word*WORD_W+:WORD_W];
  wire [VALUE_W-1:0] old_dword = old_lane[word[1]*VALUE_W+:VALUE_W];
  wire [VALUE_W-1:0] old_value = is_64 ? old_dword :
      {{WORD_W{signed_op & old_word[WORD_W-1]}}, old_word};
  wire [VALUE_W:0] old_extended = {signed_op & old_value[VALUE_W-1], old_value};

  // ARITHMETIC
  // Add and compare in 16-bit chunks. Each chunk adds with and without a
  // carry in and the carries only select, so no carry chain is longer than
  // one chunk and the forwarded lane still fits the stage.
  localparam CHUNK_W = 16;
  localparam CHUNKS = VALUE_W / CHUNK_W;

  reg [VALUE_W-1:0] sum;
  reg [CHUNKS-1:0] carry;
  reg [CHUNK_W:0] chunk_sum_plain;
  reg [CHUNK_W:0] chunk_sum_carry;
  reg [CHUNKS-1:0] chunk_less;
  reg [CHUNKS-1:0] chunk_equal;
  reg old_less;
  reg decided;
  integer chunk;

  always @(*) begin
    carry[0] = 1'b0;
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      chunk_sum_plain = {1'b0, old_value[chunk*CHUNK_W+:CHUNK_W]}
          + {1'b0, operand_value[chunk*CHUNK_W+:CHUNK_W]};
      chunk_sum_carry = {1'b0, old_value[chunk*CHUNK_W+:CHUNK_W]}
          + {1'b0, operand_value[chunk*CHUNK_W+:CHUNK_W]} + {{CHUNK_W{1'b0}}, 1'b1};
      sum[chunk*CHUNK_W+:CHUNK_W] = carry[chunk] ? chunk_sum_carry[CHUNK_W-1:0] :
          chunk_sum_plain[CHUNK_W-1:0];
      if (chunk < CHUNKS - 1) begin
        carry[chunk+1] = carry[chunk] ? chunk_sum_carry[CHUNK_W] : chunk_sum_plain[CHUNK_W];
      end
      chunk_less[chunk] = old_extended[chunk*CHUNK_W+:CHUNK_W] < operand_value[chunk*CHUNK_W+:CHUNK_W];
      chunk_equal[chunk] = old_extended[chunk*CHUNK_W+:CHUNK_W] == operand_value[chunk*CHUNK_W+:CHUNK_W];
    end

    // bit 64 carries the sign of signed ops, so it orders the other way
    old_less = old_extended[VALUE_W] && !operand_value[VALUE_W];
    decided = old_extended[VALUE_W] != operand_value[VALUE_W];
    for (chunk = CHUNKS - 1; chunk >= 0; chunk = chunk - 1) begin
      if (!decided && !chunk_equal[chunk]) begin
        old_less = chunk_less[chunk];
        decided = 1'b1;
      end
    end
  end

  wire compare_equal = ((old_lane ^ compare_lane) & bit_mask) == {AMO_LANE_W{1'b0}};

  // RESULT
  reg [AMO_LANE_W-1:0] candidate;

  always @(*) begin
    if (cas) begin
      candidate = compare_equal ? operand_lane : old_lane;
    end else begin
      case (op)
        AMO_SWAP: candidate = operand_lane;
        AMO_ADD: candidate = is_64 ? {2{sum}} : {4{sum[WORD_W-1:0]}};
        AMO_AND: candidate = old_lane & operand_lane;
        AMO_OR: candidate = old_lane | operand_lane;
        AMO_XOR: candidate = old_lane ^ operand_lane;
        AMO_MIN, AMO_MINU: candidate = old_less ? old_lane : operand_lane;
        AMO_MAX, AMO_MAXU: candidate = old_less ? operand_lane : old_lane;
        default: candidate = old_lane;
      endcase
    end
    new_lane = (candidate & bit_mask) | (old_lane & ~bit_mask);
  end

endmodule
