// Sharer encoder lemma: a pointer-mode entry keeps at least one valid slot.
module enc_slot #(
    parameter NUM_CA   = 8,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14
) (
    op_add,
    op_remove,
    op_owner,
    op_home,
    op_clear,
    overflow_mode,
    state_in,
    shr_in,
    agent_valid,
    agent_ptr
);
  `include "mkh_defs.vh"

  input wire op_add;
  input wire op_remove;
  input wire op_owner;
  input wire op_home;
  input wire op_clear;
  input wire overflow_mode;
  input wire [STATE_W-1:0] state_in;
  input wire [SHR_W-1:0] shr_in;
  input wire agent_valid;
  input wire [PTR_W-1:0] agent_ptr;

  wire [STATE_W-1:0] state_out;
  wire [SHR_W-1:0] shr_out;
  wire frees;
  wire member;
  wire [SHR_W-1:0] tgt_list;
  wire tgt_bcast;
  wire tgt_coarse;
  wire tgt_excl_valid;
  wire [PTR_W-1:0] tgt_excl;
  wire tgt_any;

  mkh_sharer_enc #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) dut (.*);

  // SLOTS IN AND OUT
  reg any_in;
  reg any_out;
  integer s;
  always @(*) begin
    any_in  = 1'b0;
    any_out = 1'b0;
    for (s = 0; s < NUM_PTRS; s = s + 1) begin
      any_in  = any_in | shr_in[s*SLOT_W+SLOT_VALID_BIT];
      any_out = any_out | shr_out[s*SLOT_W+SLOT_VALID_BIT];
    end
  end

  // Every op, agent and entry is allowed, with at most one op at a time as in D3.
  always @(*) begin
    assume ((op_add + op_remove + op_owner + op_home + op_clear) <= 3'd1);
    assume (state_in != DIR_PTR || any_in);
    assert (state_out != DIR_PTR || any_out);
  end

endmodule
