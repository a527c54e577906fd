module mkh_sharer_enc_fv_sva #(
    parameter NUM_CA   = 4,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 4,
    parameter NUM_WAYS = 2,
    parameter MAX_RD   = 14
) (
    clk,
    rst,
    op_add,
    op_remove,
    op_owner,
    overflow_mode,
    agent_valid,
    agent,
    member,
    frees,
    list_mode,
    duplicate,
    state,
    mode,
    listed,
    holders,
    holder,
    targets,
    others,
    owner_form,
    count,
    count_expected,
    holder_count,
    slot_valid,
    tgt_bcast,
    tgt_coarse,
    tgt_any,
    offer,
    slot_mode,
    tgt_excl_valid,
    tgt_excl,
    tgt_list,
    offer_kept,
    groups,
    groups_expected,
    groups_held,
    agent_group,
    state_next,
    shr_next
);
  `include "mkh_defs.vh"

  localparam [NUM_GROUPS-1:0] GROUPS_LIVE = {NUM_GROUPS{1'b1}} >> (NUM_GROUPS - GROUPS_USED);

  input wire clk;
  input wire rst;
  input wire op_add;
  input wire op_remove;
  input wire op_owner;
  input wire overflow_mode;
  input wire agent_valid;  // a caching agent that the encoder may leave out
  input wire [PTR_W-1:0] agent;
  input wire member;
  input wire frees;
  input wire list_mode;
  input wire duplicate;
  input wire [STATE_W-1:0] state;
  input wire [STATE_W-1:0] mode;
  input wire [NUM_CA-1:0] listed;
  input wire [NUM_CA-1:0] holders;
  input wire holder;
  input wire [NUM_CA-1:0] targets;
  input wire [NUM_CA-1:0] others;
  input wire owner_form;
  input wire [CNT_W-1:0] count;
  input wire [CNT_W+1:0] count_expected;
  input wire [CNT_W+1:0] holder_count;
  input wire [NUM_PTRS-1:0] slot_valid;
  input wire tgt_bcast;
  input wire tgt_coarse;
  input wire tgt_any;
  input wire offer;  // a stash offer is made to the agent
  input wire slot_mode;  // pointer, owned or offered
  input wire tgt_excl_valid;
  input wire [PTR_W-1:0] tgt_excl;
  input wire [SHR_W-1:0] tgt_list;
  input wire offer_kept;  // the encoder leaves an offered entry as it is
  input wire [NUM_GROUPS-1:0] groups;
  input wire [NUM_GROUPS-1:0] groups_expected;
  input wire [NUM_CA-1:0] groups_held;  // agents of the set groups
  input wire [NUM_GROUPS-1:0] agent_group;
  input wire [STATE_W-1:0] state_next;
  input wire [SHR_W-1:0] shr_next;

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  wire many = state == DIR_CNT || state == DIR_COARSE;
  wire coarse = state == DIR_COARSE;
  wire [SHR_W-1:0] group_list = {{(SHR_W - NUM_GROUPS) {1'b0}}, groups};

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
  assert property (many |-> count == count_expected);

  a_count_holders :
  assert property (many |-> count == holder_count);

  a_free_at_zero :
  assert property (holders == 0 && mode != DIR_HOME |-> state == DIR_INV);

  a_free_only_at_zero :
  assert property (state == DIR_INV |-> holders == 0);

  // COARSE ENTRIES
  a_groups :
  assert property (coarse |-> groups == groups_expected);

  a_groups_cover :
  assert property (coarse |-> (holders & ~groups_held) == 0);

  a_groups_used :
  assert property (coarse |-> (groups & ~GROUPS_LIVE) == 0);

  a_coarse_count :
  assert property (coarse |-> count != 0);

  a_coarse_written :
  assert property (state_next == DIR_COARSE |-> shr_next[CNT_W-1:0] != 0 &&
      (shr_next[SHR_GROUP_LSB+:NUM_GROUPS] & ~GROUPS_LIVE) == 0);

  // OPERATIONS
  a_frees :
  assert property (frees |=> state == DIR_INV && holders == 0);

  a_overflow :
  assert property (op_add && state == DIR_PTR && !member && &slot_valid |=>
      state == ($past(overflow_mode) ? DIR_COARSE : DIR_CNT) && count == NUM_PTRS + 1);

  a_coarse_add :
  assert property (op_add && coarse |=> coarse && count == $past(count) + 1 &&
      groups == ($past(groups) | $past(agent_group)));

  a_coarse_remove :
  assert property (op_remove && coarse && count > 1 |=> coarse && count == $past(count) - 1 &&
      groups == $past(groups));

  a_coarse_free :
  assert property (op_remove && coarse && count == 1 |-> frees);

  a_owner :
  assert property (op_owner && !offer |=> state == DIR_OWN && owner_form);

  a_member :
  assert property (agent_valid && list_mode |-> member == holder);

  a_coarse_member :
  assert property (coarse |-> !member);

  a_targets :
  assert property (agent_valid && list_mode |-> targets == others);

  a_bcast :
  assert property (tgt_bcast == (state == DIR_CNT) && tgt_coarse == coarse);

  a_any_target :
  assert property (agent_valid |-> tgt_any == (many || (list_mode && others != 0)));

  // A coarse job names the groups and leaves out the requester as a broadcast does.
  a_coarse_targets :
  assert property (coarse |-> tgt_coarse && !tgt_bcast && tgt_any && tgt_list == group_list &&
      tgt_excl_valid == agent_valid && (!agent_valid || tgt_excl == agent));

  a_count_targets :
  assert property (state == DIR_CNT |-> tgt_excl_valid == agent_valid && (!agent_valid || tgt_excl == agent));

  // STASH OFFERS
  a_offer_targets :
  assert property (offer |-> !tgt_excl_valid && (!list_mode || targets == holders) &&
      (!coarse || tgt_list == group_list) && tgt_any == (many || (list_mode && holders != 0)));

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
    .clk            (clk),
    .rst            (!checking),
    .op_add         (op_add),
    .op_remove      (op_remove),
    .op_owner       (op_owner),
    .overflow_mode  (overflow_mode),
    .agent_valid    (agent_valid),
    .agent          (agent_pick),
    .member         (member),
    .frees          (frees),
    .list_mode      (list_mode),
    .duplicate      (duplicate),
    .state          (state_reg),
    .mode           (mode_reg),
    .listed         (listed),
    .holders        (holders_reg),
    .holder         (holder),
    .targets        (targets),
    .others         (others),
    .owner_form     (owner_form),
    .count          (count),
    .count_expected (count_expected),
    .holder_count   (holder_count),
    .slot_valid     (slot_valid),
    .tgt_bcast      (tgt_bcast),
    .tgt_coarse     (tgt_coarse),
    .tgt_any        (tgt_any),
    .offer          (offer),
    .slot_mode      (slot_mode),
    .tgt_excl_valid (tgt_excl_valid),
    .tgt_excl       (tgt_excl),
    .tgt_list       (tgt_list),
    .offer_kept     (state_next == DIR_STASH && shr_next == shr_reg),
    .groups         (groups),
    .groups_expected(groups_reg),
    .groups_held    (agents_of(groups)),
    .agent_group    (groups_of(agent_bit)),
    .state_next     (state_next),
    .shr_next       (shr_next)
);
