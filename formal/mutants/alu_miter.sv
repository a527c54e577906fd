module alu_miter #(
    parameter NUM_CA   = 8,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 64,
    parameter NUM_WAYS = 4,
    parameter MAX_RD   = 14
) (
    op,
    cas,
    size,
    word,
    lane_mask,
    old_lane,
    operand_lane,
    compare_lane,
    operand_value
);
  `include "mkh_defs.vh"

  localparam LANE_BYTES = AMO_LANE_W / 8;
  localparam VALUE_W = 64;

  input wire [AMO_OP_W-1:0] op;
  input wire cas;
  input wire [AMO_SIZE_W-1:0] size;
  input wire [1:0] word;
  input wire [LANE_BYTES-1:0] lane_mask;
  input wire [AMO_LANE_W-1:0] old_lane;
  input wire [AMO_LANE_W-1:0] operand_lane;
  input wire [AMO_LANE_W-1:0] compare_lane;
  input wire [VALUE_W:0] operand_value;

  // COPIES
  wire [AMO_LANE_W-1:0] new_lane_orig;
  wire [AMO_LANE_W-1:0] new_lane_mut;
  wire [AMO_LANE_W-1:0] old_masked_orig;
  wire [AMO_LANE_W-1:0] old_masked_mut;

  mkh_amo_alu #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) orig (
      .*,
      .new_lane  (new_lane_orig),
      .old_masked(old_masked_orig)
  );

  `MUTANT #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) mut (
      .*,
      .new_lane  (new_lane_mut),
      .old_masked(old_masked_mut)
  );

  // OUTPUTS MATCH
  // The unit has no state, so every input is free and one step covers all of them.
  always @(*) begin
    assert ((new_lane_orig == new_lane_mut) && (old_masked_orig == old_masked_mut));
  end

endmodule
