module mkh_amo_slots_refuse_sva #(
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
    cand_valid,
    cand_slot_reg,
    name_valid,
    refuse_match,
    taken_valid,
    named_slot_reg,
    refused_reg,
    eligible,
    valid_reg
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire cand_valid;
  input wire [AMO_SLOT_W-1:0] cand_slot_reg;
  input wire name_valid;
  input wire refuse_match;
  input wire taken_valid;
  input wire [AMO_SLOT_W-1:0] named_slot_reg;
  input wire [AMO_LINES-1:0] refused_reg;
  input wire [AMO_LINES-1:0] eligible;
  input wire [AMO_LINES-1:0] valid_reg;

  // REFUSED LINES PASSED OVER
  // A line refused for its entry is not named again until a replacement has been
  // taken or every other candidate has been refused as well.
  a_refused_passed_over :
  assert property (@(posedge clk) disable iff (rst) name_valid |-> cand_valid && !refused_reg[cand_slot_reg]);

  a_refusal_recorded :
  assert property (@(posedge clk) disable iff (rst) refuse_match |=> refused_reg[$past(named_slot_reg)] ||
      !valid_reg[$past(named_slot_reg)]);

  a_round_restarts :
  assert property (@(posedge clk) disable iff (rst) (eligible != {AMO_LINES{1'b0}}) &&
      ((eligible & ~refused_reg) == {AMO_LINES{1'b0}}) && !refuse_match |=> (refused_reg & $past(
      eligible)) == {AMO_LINES{1'b0}});

  c_refused_passed :
  cover property (@(posedge clk) disable iff (rst) name_valid && (refused_reg != {AMO_LINES{1'b0}}));

endmodule

bind mkh_amo_slots mkh_amo_slots_refuse_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_amo_slots_refuse_sva (
    .clk           (clk),
    .rst           (rst),
    .cand_valid    (cand_valid),
    .cand_slot_reg (cand_slot_reg),
    .name_valid    (name_valid),
    .refuse_match  (refuse_match),
    .taken_valid   (taken_valid),
    .named_slot_reg(named_slot_reg),
    .refused_reg   (refused_reg),
    .eligible      (eligible),
    .valid_reg     (valid_reg)
);
