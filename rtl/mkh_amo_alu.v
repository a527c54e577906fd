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
    new_lane,
    old_masked
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam LANE_BYTES = AMO_LANE_W / 8;
  localparam WORD_W = 32;

  input wire [AMO_OP_W-1:0] op;
  input wire cas;
  input wire [AMO_SIZE_W-1:0] size;
  input wire [1:0] word;  // 32-bit word of the lane that holds the operand
  input wire [LANE_BYTES-1:0] lane_mask;
  input wire [AMO_LANE_W-1:0] old_lane;
  input wire [AMO_LANE_W-1:0] operand_lane;  // operand or swap value in place
  input wire [AMO_LANE_W-1:0] compare_lane;  // compare value moved onto the operand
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

  // ARITHMETIC
  // Add and compare work on the lane in place, one 64-bit half at a time, so
  // no word is moved before or after the carries. A gap bit between the two
  // words of a half ends the carry of a 32-bit op (0 + 0) or passes it on for
  // a 64-bit one (1 + 0). In the difference a gap of 1 - 0 starts the high
  // word of a 32-bit op afresh and leaves the low word's borrow in the gap,
  // and 1 - 1 passes the borrow on for a 64-bit one.
  localparam HALF_W = 2 * WORD_W;
  localparam HALVES = AMO_LANE_W / HALF_W;
  localparam GAP = WORD_W;

  wire signed_op = !cas && ((op == AMO_MIN) || (op == AMO_MAX));
  wire is_64 = (size == AMO_SIZE_64);

  reg [AMO_LANE_W-1:0] sum_lane;
  reg [HALVES-1:0] high_less;  // high word, or double word, below the operand
  reg [HALVES-1:0] low_less;  // low word below the operand, 32-bit ops only
  // The gap of the sum and most of the difference go unread.
  // verilator lint_off UNUSEDSIGNAL
  reg [HALF_W:0] half_sum;
  reg [HALF_W+1:0] half_difference;
  // verilator lint_on UNUSEDSIGNAL
  integer half;

  always @(*) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      half_sum = {old_lane[half*HALF_W+WORD_W+:WORD_W], is_64, old_lane[half*HALF_W+:WORD_W]}
          + {operand_lane[half*HALF_W+WORD_W+:WORD_W], 1'b0, operand_lane[half*HALF_W+:WORD_W]};
      sum_lane[half*HALF_W+:HALF_W] = {half_sum[HALF_W:GAP+1], half_sum[GAP-1:0]};

      half_difference = {1'b0, old_lane[half*HALF_W+WORD_W+:WORD_W], 1'b1,
                         old_lane[half*HALF_W+:WORD_W]}
          - {1'b0, operand_lane[half*HALF_W+WORD_W+:WORD_W], is_64,
             operand_lane[half*HALF_W+:WORD_W]};
      high_less[half] = half_difference[HALF_W+1];
      low_less[half] = !half_difference[GAP];
    end
  end

  wire [1:0] sign_word = is_64 ? {word[1], 1'b1} : word;
  wire unsigned_less = (is_64 || word[0]) ? high_less[word[1]] : low_less[word[1]];

  // Signs differ: the negative one is smaller. Else the unsigned order holds.
  wire old_sign = old_lane[sign_word*WORD_W+WORD_W-1];
  wire operand_sign = operand_lane[sign_word*WORD_W+WORD_W-1];
  wire old_less = (signed_op && (old_sign != operand_sign)) ? old_sign : unsigned_less;

  wire compare_equal = ((old_lane ^ compare_lane) & bit_mask) == {AMO_LANE_W{1'b0}};

  // RESULT
  reg [AMO_LANE_W-1:0] candidate;

  always @(*) begin
    if (cas) begin
      candidate = compare_equal ? operand_lane : old_lane;
    end else begin
      case (op)
        AMO_SWAP: candidate = operand_lane;
        AMO_ADD: candidate = sum_lane;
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
