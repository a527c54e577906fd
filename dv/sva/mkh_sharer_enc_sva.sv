module mkh_sharer_enc_sva #(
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
    active,
    op_add,
    op_remove,
    op_owner,
    op_home,
    op_clear,
    overflow_mode,
    state_in,
    shr_in,
    agent_valid,
    agent_ptr,
    state_out,
    shr_out,
    frees,
    member,
    tgt_list,
    tgt_bcast,
    tgt_coarse,
    tgt_excl_valid
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire active;  // an op is in D3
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
  input wire [STATE_W-1:0] state_out;
  input wire [SHR_W-1:0] shr_out;
  input wire frees;
  input wire member;
  input wire [SHR_W-1:0] tgt_list;
  input wire tgt_bcast;
  input wire tgt_coarse;
  input wire tgt_excl_valid;

  // SLOT VIEWS
  wire [NUM_PTRS-1:0] out_valid;
  wire [NUM_PTRS-1:0] out_match;
  wire [NUM_PTRS-1:0] tgt_match;
  wire [NUM_PTRS-1:0] in_valid;
  wire [NUM_PTRS*NUM_PTRS-1:0] out_same;
  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < NUM_PTRS; slot = slot + 1) begin : gen_slot
      assign out_valid[slot] = shr_out[slot*SLOT_W+SLOT_VALID_BIT];
      assign in_valid[slot] = shr_in[slot*SLOT_W+SLOT_VALID_BIT];
      assign out_match[slot] = out_valid[slot] && shr_out[slot*SLOT_W+:PTR_W] == agent_ptr;
      assign tgt_match[slot] = tgt_list[slot*SLOT_W+SLOT_VALID_BIT] &&
          tgt_list[slot*SLOT_W+:PTR_W] == agent_ptr;
      for (other = 0; other < NUM_PTRS; other = other + 1) begin : gen_other
        if (other > slot) begin : gen_pair
          assign out_same[slot*NUM_PTRS+other] = out_valid[slot] && out_valid[other] &&
              shr_out[slot*SLOT_W+:PTR_W] == shr_out[other*SLOT_W+:PTR_W];
        end else begin : gen_none
          assign out_same[slot*NUM_PTRS+other] = 1'b0;
        end
      end
    end
  endgenerate

  wire [CNT_W-1:0] count_in = shr_in[CNT_W-1:0];
  wire [CNT_W-1:0] count_out = shr_out[CNT_W-1:0];
  wire in_ptr_clean = (state_in != DIR_PTR) || in_valid != {NUM_PTRS{1'b0}};

  // COARSE VIEWS
  localparam [NUM_GROUPS-1:0] GROUPS_LIVE = (NUM_GROUPS)'((64'd1 << GROUPS_USED) - 1);

  wire [NUM_GROUPS-1:0] groups_in = shr_in[SHR_GROUP_LSB+:NUM_GROUPS];
  wire [NUM_GROUPS-1:0] groups_out = shr_out[SHR_GROUP_LSB+:NUM_GROUPS];
  wire [NUM_GROUPS-1:0] agent_group = (NUM_GROUPS)'(1) << (agent_ptr >> GROUP_SHIFT);
  wire [SHR_W-1:0] shr_above_out = shr_out >> (SHR_GROUP_LSB + NUM_GROUPS);
  wire [SHR_W-1:0] list_above_groups = tgt_list >> NUM_GROUPS;
  wire full_entry = (state_in == DIR_PTR || (state_in == DIR_OWN && NUM_PTRS == 1)) &&
      in_valid == {NUM_PTRS{1'b1}};

  // groups of the listed agents and the new one
  reg [NUM_GROUPS-1:0] overflow_groups;
  always @* begin
    overflow_groups = agent_group;
    for (int k = 0; k < NUM_PTRS; k++)
    if (in_valid[k]) overflow_groups |= (NUM_GROUPS)'(1) << (shr_in[k*SLOT_W+:PTR_W] >> GROUP_SHIFT);
  end

  // OPERATIONS
  a_one_op :
  assert property (@(posedge clk) disable iff (rst || !active) $onehot0(
      {op_add, op_remove, op_owner, op_home, op_clear}
  ));

  a_frees :
  assert property (@(posedge clk) disable iff (rst || !active) frees == (state_in != DIR_INV && state_out == DIR_INV));

  a_free_is_empty :
  assert property (@(posedge clk) disable iff (rst || !active) state_out == DIR_INV |-> shr_out == {SHR_W{1'b0}} ||
      state_in == DIR_INV);

  a_owner :
  assert property (@(posedge clk) disable iff (rst || !active) op_owner |-> state_out == DIR_OWN &&
      shr_out[SLOT_W-1:0] == {1'b1, agent_ptr} && (shr_out >> SLOT_W) == 0);

  a_clear :
  assert property (@(posedge clk) disable iff (rst || !active) op_clear |-> state_out == DIR_INV && shr_out == 0);

  a_home :
  assert property (@(posedge clk) disable iff (rst || !active) op_home |-> state_out == DIR_HOME && shr_out == 0);

  a_add_lists :
  assert property (@(posedge clk) disable iff (rst || !active) op_add && agent_valid && state_out == DIR_PTR |->
      out_match != {NUM_PTRS{1'b0}});

  a_add_overflow :
  assert property (@(posedge clk) disable iff (rst || !active) op_add && full_entry && !member &&
      !overflow_mode |-> state_out == DIR_CNT && int'(count_out) == NUM_PTRS + 1);

  a_add_overflow_coarse :
  assert property (@(posedge clk) disable iff (rst || !active) op_add && full_entry && !member &&
      overflow_mode |-> state_out == DIR_COARSE && int'(count_out) == NUM_PTRS + 1 &&
      groups_out == overflow_groups && shr_above_out == 0);

  a_add_count :
  assert property (@(posedge clk) disable iff (rst || !active) op_add && state_in == DIR_CNT && int'(count_in) < NUM_CA |->
      state_out == DIR_CNT && count_out == count_in + 1);

  // A coarse add counts and sets the group whatever the group bits say.
  a_add_coarse :
  assert property (@(posedge clk) disable iff (rst || !active) op_add && state_in == DIR_COARSE |->
      state_out == DIR_COARSE && groups_out == (groups_in | agent_group) &&
      count_out == ((int'(count_in) < NUM_CA) ? count_in + 1'b1 : count_in));

  a_add_coarse_group :
  assert property (@(posedge clk) disable iff (rst || !active) op_add && agent_valid &&
      state_out == DIR_COARSE |-> (groups_out & agent_group) != 0);

  a_add_listed :
  assert property (@(posedge clk) disable iff (rst || !active) op_add && member && state_in == DIR_PTR |->
      state_out == state_in && shr_out == shr_in);

  a_remove_unlisted :
  assert property (@(posedge clk) disable iff (rst || !active) op_remove && !member && state_in == DIR_PTR |->
      state_out == state_in && shr_out == shr_in);

  a_remove_gone :
  assert property (@(posedge clk) disable iff (rst || !active) op_remove && state_out == DIR_PTR |->
      out_match == {NUM_PTRS{1'b0}});

  a_remove_count :
  assert property (@(posedge clk) disable iff (rst || !active) op_remove && state_in == DIR_CNT && count_in > 1 |->
      state_out == DIR_CNT && count_out == count_in - 1);

  a_remove_count_zero :
  assert property (@(posedge clk) disable iff (rst || !active) op_remove && state_in == DIR_CNT && count_in <= 1 |->
      state_out == DIR_INV);

  a_remove_coarse :
  assert property (@(posedge clk) disable iff (rst || !active) op_remove && state_in == DIR_COARSE &&
      count_in > 1 |-> state_out == DIR_COARSE && count_out == count_in - 1 && groups_out == groups_in);

  a_remove_coarse_zero :
  assert property (@(posedge clk) disable iff (rst || !active) op_remove && state_in == DIR_COARSE &&
      count_in <= 1 |-> state_out == DIR_INV);

  // INVARIANTS OF THE NEW ENTRY
  a_pointers_distinct :
  assert property (@(posedge clk) disable iff (rst || !active) in_ptr_clean && state_out == DIR_PTR |->
      out_same == 0 && out_valid != {NUM_PTRS{1'b0}});

  a_count_range :
  assert property (@(posedge clk) disable iff (rst || !active) state_out == DIR_CNT && state_in != DIR_INV |->
      count_out >= 1 && int'(count_out) <= NUM_CA);

  a_coarse_range :
  assert property (@(posedge clk) disable iff (rst || !active) state_out == DIR_COARSE |->
      count_out != 0 && int'(count_out) <= NUM_CA && groups_out != 0 &&
      (groups_out & ~GROUPS_LIVE) == 0 && shr_above_out == 0);

  // A coarse entry's list holds groups, not slots.
  a_targets_exclude_agent :
  assert property (@(posedge clk) disable iff (rst || !active) agent_valid && !tgt_coarse |->
      tgt_match == {NUM_PTRS{1'b0}});

  // An offered entry lists nobody, so a remove leaves it and it has no snoop targets.
  a_offer_remove :
  assert property (@(posedge clk) disable iff (rst || !active) op_remove && state_in == DIR_STASH |->
      state_out == DIR_STASH && shr_out == shr_in);

  a_offer_no_targets :
  assert property (@(posedge clk) disable iff (rst || !active) state_in == DIR_STASH |->
      !member && tgt_list == {SHR_W{1'b0}} && !tgt_bcast);

  a_bcast_counted :
  assert property (@(posedge clk) disable iff (rst || !active) tgt_bcast == (state_in == DIR_CNT));

  // COARSE TARGETS
  // No membership, the group vector in the low list bits, and the exclusion of counted mode.
  a_coarse_targets :
  assert property (@(posedge clk) disable iff (rst || !active) tgt_coarse == (state_in == DIR_COARSE));

  a_coarse_no_member :
  assert property (@(posedge clk) disable iff (rst || !active) state_in == DIR_COARSE |-> !member &&
      tgt_list == {{(SHR_W - NUM_GROUPS) {1'b0}}, groups_in} && tgt_excl_valid == agent_valid);

  a_coarse_list_width :
  assert property (@(posedge clk) disable iff (rst || !active) tgt_coarse |-> list_above_groups == 0);

endmodule

bind mkh_dir_resolve mkh_sharer_enc_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_sharer_enc_sva (
    .clk        (clk),
    .rst        (rst),
    .active     (d3_valid),
    .op_add     (u_enc.op_add),
    .op_remove  (u_enc.op_remove),
    .op_owner   (u_enc.op_owner),
    .op_home    (u_enc.op_home),
    .op_clear   (u_enc.op_clear),
    .overflow_mode(u_enc.overflow_mode),
    .state_in   (u_enc.state_in),
    .shr_in     (u_enc.shr_in),
    .agent_valid(u_enc.agent_valid),
    .agent_ptr  (u_enc.agent_ptr),
    .state_out  (u_enc.state_out),
    .shr_out    (u_enc.shr_out),
    .frees      (u_enc.frees),
    .member     (u_enc.member),
    .tgt_list   (u_enc.tgt_list),
    .tgt_bcast  (u_enc.tgt_bcast),
    .tgt_coarse (u_enc.tgt_coarse),
    .tgt_excl_valid(u_enc.tgt_excl_valid)
);
