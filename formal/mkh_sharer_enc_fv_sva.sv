module mkh_sharer_enc_fv_sva #(
    parameter NUM_CA   = 4,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14
) (
    input wire clk,
    input wire rst,
    input wire op_add,
    input wire op_remove,
    input wire op_owner,
    input wire agent_io,
    input wire member,
    input wire frees,
    input wire list_mode,
    input wire duplicate,
    input wire [2:0] state,
    input wire [2:0] mode,
    input wire [NUM_CA-1:0] listed,
    input wire [NUM_CA-1:0] holders,
    input wire holder,
    input wire [NUM_CA-1:0] targets,
    input wire [NUM_CA-1:0] others,
    input wire owner_form,
    input wire [$clog2(NUM_CA+1)-1:0] count,
    input wire [$clog2(NUM_CA+1)+1:0] count_expected,
    input wire [$clog2(NUM_CA+1)+1:0] holder_count,
    input wire [NUM_PTRS-1:0] slot_valid,
    input wire tgt_bcast,
    input wire tgt_any,
    input wire offer,  // a stash offer is made to the agent
    input wire slot_mode,  // pointer, owned or offered
    input wire tgt_excl_valid,
    input wire [NUM_PTRS*($clog2(NUM_CA)+1)-1:0] tgt_list,
    input wire offer_kept  // the encoder leaves an offered entry as it is
);
  `include "mkh_defs.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // ENTRY INVARIANTS
  a_no_duplicate :
  assert property (slot_mode |-> !duplicate);

  a_mode :
  assert property (state == mode);

  a_pointer_exact :
  assert property (slot_mode |-> listed == holders);

  a_owner_form :
  assert property (state == DIR_OWN || state == DIR_STASH |-> owner_form);

  a_count_ops :
  assert property (state == DIR_CNT |-> count == count_expected);

  a_count_holders :
  assert property (state == DIR_CNT |-> count == holder_count);

  a_free_at_zero :
  assert property (holders == 0 && mode != DIR_HOME |-> state == DIR_INV);

  a_free_only_at_zero :
  assert property (state == DIR_INV |-> holders == 0);

  // OPERATIONS
  a_frees :
  assert property (frees |=> state == DIR_INV && holders == 0);

  a_overflow :
  assert property (op_add && state == DIR_PTR && !member && &slot_valid |=> state == DIR_CNT &&
      count == NUM_PTRS + 1);

  a_owner :
  assert property (op_owner && !offer |=> state == DIR_OWN && owner_form);

  a_member :
  assert property (!agent_io && !offer && list_mode |-> member == holder);

  a_targets :
  assert property (!agent_io && !offer && list_mode |-> targets == others);

  a_bcast :
  assert property (tgt_bcast == (state == DIR_CNT));

  a_any_target :
  assert property (!agent_io && !offer |-> tgt_any == (state == DIR_CNT || (list_mode && others != 0)));

  // STASH OFFERS
  a_offer_targets :
  assert property (offer |-> !tgt_excl_valid && (!list_mode || targets == holders) &&
      tgt_any == (state == DIR_CNT || (list_mode && holders != 0)));

  a_offer_quiet :
  assert property (state == DIR_STASH |-> !member && tgt_list == 0 && !tgt_any &&
      (!op_remove || offer_kept));

  a_offer_written :
  assert property (offer |=> state == DIR_STASH && owner_form);

endmodule

bind mkh_sharer_enc_fv mkh_sharer_enc_fv_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_sva (
    .clk           (clk),
    .rst           (!checking),
    .op_add        (op_add),
    .op_remove     (op_remove),
    .op_owner      (op_owner),
    .agent_io      (agent_io),
    .member        (member),
    .frees         (frees),
    .list_mode     (list_mode),
    .duplicate     (duplicate),
    .state         (state_reg),
    .mode          (mode_reg),
    .listed        (listed),
    .holders       (holders_reg),
    .holder        (holder),
    .targets       (targets),
    .others        (others),
    .owner_form    (owner_form),
    .count         (count),
    .count_expected(count_expected),
    .holder_count  (popcount(holders_reg)),
    .slot_valid    (slot_valid),
    .tgt_bcast     (tgt_bcast),
    .tgt_any       (tgt_any),
    .offer         (offer),
    .slot_mode     (slot_mode),
    .tgt_excl_valid(tgt_excl_valid),
    .tgt_list      (tgt_list),
    .offer_kept    (state_next == DIR_STASH && shr_next == shr_reg)
);
