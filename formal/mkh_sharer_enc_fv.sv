module mkh_sharer_enc_fv #(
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
    input wire [2:0] op_pick,  // 1 add, 2 remove, 3 owner, 4 home, 5 clear, 6 offer, 7 idle
    input wire agent_io,  // the op comes from an I/O agent
    input wire [$clog2(NUM_CA)-1:0] agent_pick,
    input wire overflow_mode  // a full list overflows to coarse S
);
  `include "mkh_defs.vh"

  localparam [CNT_W-1:0] COUNT_OVERFLOW = NUM_PTRS + 1;
  localparam TALLY_W = CNT_W + 2;

  // ENTRY UNDER TEST
  reg [STATE_W-1:0] state_reg;
  reg [SHR_W-1:0] shr_reg;
  wire [STATE_W-1:0] state_next;
  wire [SHR_W-1:0] shr_next;
  wire frees;
  wire member;
  wire [SHR_W-1:0] tgt_list;
  wire tgt_bcast;
  wire tgt_coarse;
  wire tgt_excl_valid;
  wire [PTR_W-1:0] tgt_excl;
  wire tgt_any;

  // ABSTRACT ENTRY
  // The shadow knows which caching agents hold the line in every mode, and the groups
  // that a coarse entry must have set since its overflow.
  reg [STATE_W-1:0] mode_reg;
  reg [NUM_CA-1:0] holders_reg;
  reg [NUM_GROUPS-1:0] groups_reg;
  reg [TALLY_W-1:0] adds_reg;  // adds since the overflow
  reg [TALLY_W-1:0] removes_reg;  // removes since the overflow

  wire agent_ok = agent_pick < NUM_CA;
  wire holder = agent_ok && holders_reg[agent_pick];
  wire [NUM_CA-1:0] agent_bit = agent_ok ? ({{(NUM_CA - 1) {1'b0}}, 1'b1} << agent_pick) : {NUM_CA{1'b0}};

  // group of every caching agent, and the agents of a group vector
  function [NUM_GROUPS-1:0] groups_of;
    input [NUM_CA-1:0] agents;
    integer index;
    begin
      groups_of = {NUM_GROUPS{1'b0}};
      for (index = 0; index < NUM_CA; index = index + 1)
        if (agents[index]) groups_of[index>>GROUP_SHIFT] = 1'b1;
    end
  endfunction

  function [NUM_CA-1:0] agents_of;
    input [NUM_GROUPS-1:0] groups;
    integer index;
    begin
      agents_of = {NUM_CA{1'b0}};
      for (index = 0; index < NUM_CA; index = index + 1) agents_of[index] = groups[index>>GROUP_SHIFT];
    end
  endfunction

  // LEGAL OPS
  // Agents keep the protocol: a counted or coarse entry is added to only by a new sharer
  // and decremented only by a holder, and a home-owned line is recalled before any add.
  // A stash offer is made as the directory's D3 makes it, an owner op for the target
  // with no requester to leave out and the offered state written instead of owned.
  // While offered, the stash tracker's line lock lets only Evicts, the confirm (an
  // owner op) and the free (a clear) reach the entry.
  wire want_add = (op_pick == 3'd1);
  wire want_remove = (op_pick == 3'd2);
  wire want_owner = (op_pick == 3'd3);
  wire want_home = (op_pick == 3'd4);
  wire want_clear = (op_pick == 3'd5);
  wire want_offer = (op_pick == 3'd6);
  wire mode_cnt = (mode_reg == DIR_CNT);
  wire mode_coarse = (mode_reg == DIR_COARSE);
  wire mode_many = mode_cnt || mode_coarse;
  wire mode_home = (mode_reg == DIR_HOME);
  wire mode_offer = (mode_reg == DIR_STASH);
  wire caching = ~agent_io & agent_ok;

  wire offer = want_offer & caching & ~mode_home & ~mode_offer;
  wire op_add = want_add & caching & ~mode_home & ~mode_offer & ~(mode_many & holder);
  wire op_remove = want_remove & caching & ~(mode_many & ~holder);
  wire op_owner = (want_owner & caching) | offer;
  wire op_home = want_home & ~mode_offer;
  wire op_clear = want_clear;

  mkh_sharer_enc #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_enc (
      .op_add        (op_add),
      .op_remove     (op_remove),
      .op_owner      (op_owner),
      .op_home       (op_home),
      .op_clear      (op_clear),
      .overflow_mode (overflow_mode),
      .state_in      (state_reg),
      .shr_in        (shr_reg),
      .agent_valid   (caching & ~offer),
      .agent_ptr     (agent_pick),
      .state_out     (state_next),
      .shr_out       (shr_next),
      .frees         (frees),
      .member        (member),
      .tgt_list      (tgt_list),
      .tgt_bcast     (tgt_bcast),
      .tgt_coarse    (tgt_coarse),
      .tgt_excl_valid(tgt_excl_valid),
      .tgt_excl      (tgt_excl),
      .tgt_any       (tgt_any)
  );

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= DIR_INV;
      shr_reg   <= {SHR_W{1'b0}};
    end else begin
      state_reg <= offer ? DIR_STASH : state_next;
      shr_reg   <= shr_next;
    end
  end

  // SHADOW UPDATE
  function [TALLY_W-1:0] popcount;
    input [NUM_CA-1:0] bits;
    integer index;
    begin
      popcount = {TALLY_W{1'b0}};
      for (index = 0; index < NUM_CA; index = index + 1) popcount = popcount + bits[index];
    end
  endfunction

  reg [STATE_W-1:0] mode_next;
  reg [NUM_CA-1:0] holders_next;
  reg [NUM_GROUPS-1:0] groups_next;
  reg [TALLY_W-1:0] adds_next;
  reg [TALLY_W-1:0] removes_next;

  always @* begin
    mode_next = mode_reg;
    holders_next = holders_reg;
    groups_next = groups_reg;
    adds_next = adds_reg;
    removes_next = removes_reg;
    if (op_clear) begin
      mode_next = DIR_INV;
      holders_next = {NUM_CA{1'b0}};
    end else if (op_home) begin
      mode_next = DIR_HOME;
      holders_next = {NUM_CA{1'b0}};
    end else if (offer) begin
      mode_next = DIR_STASH;
      holders_next = agent_bit;
    end else if (op_owner) begin
      mode_next = DIR_OWN;
      holders_next = agent_bit;
    end else if (op_add) begin
      holders_next = holders_reg | agent_bit;
      if (mode_reg == DIR_INV) begin
        mode_next = DIR_PTR;
      end else if (mode_many) begin
        adds_next = adds_reg + 1'b1;
        if (mode_coarse) groups_next = groups_reg | groups_of(agent_bit);
      end else if (!holder) begin
        if (popcount(holders_reg) == NUM_PTRS) begin
          mode_next = overflow_mode ? DIR_COARSE : DIR_CNT;
          groups_next = groups_of(holders_next);
          adds_next = {TALLY_W{1'b0}};
          removes_next = {TALLY_W{1'b0}};
        end else begin
          mode_next = DIR_PTR;
        end
      end
    end else if (op_remove && holder && !mode_offer) begin
      holders_next = holders_reg & ~agent_bit;
      if (mode_many) removes_next = removes_reg + 1'b1;
      if (holders_next == {NUM_CA{1'b0}}) mode_next = DIR_INV;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mode_reg <= DIR_INV;
      holders_reg <= {NUM_CA{1'b0}};
      groups_reg <= {NUM_GROUPS{1'b0}};
      adds_reg <= {TALLY_W{1'b0}};
      removes_reg <= {TALLY_W{1'b0}};
    end else begin
      mode_reg <= mode_next;
      holders_reg <= holders_next;
      groups_reg <= groups_next;
      adds_reg <= adds_next;
      removes_reg <= removes_next;
    end
  end

  // SLOT VIEW OF THE ENTRY
  wire [NUM_PTRS-1:0] slot_valid;
  wire [PTR_W*NUM_PTRS-1:0] slot_ptr;
  reg [NUM_CA-1:0] listed;
  reg [NUM_CA-1:0] targets;
  reg duplicate;
  integer slot;
  integer other;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < NUM_PTRS; slot_index = slot_index + 1) begin : gen_slot
      assign slot_valid[slot_index] = shr_reg[slot_index*SLOT_W+SLOT_VALID_BIT];
      assign slot_ptr[slot_index*PTR_W+:PTR_W] = shr_reg[slot_index*SLOT_W+:PTR_W];
    end
  endgenerate

  always @* begin
    listed = {NUM_CA{1'b0}};
    targets = {NUM_CA{1'b0}};
    duplicate = 1'b0;
    for (slot = 0; slot < NUM_PTRS; slot = slot + 1) begin
      if (slot_valid[slot]) listed = listed | ({{(NUM_CA - 1) {1'b0}}, 1'b1} << slot_ptr[slot*PTR_W+:PTR_W]);
      if (tgt_list[slot*SLOT_W+SLOT_VALID_BIT])
        targets = targets | ({{(NUM_CA - 1) {1'b0}}, 1'b1} << tgt_list[slot*SLOT_W+:PTR_W]);
      for (other = slot + 1; other < NUM_PTRS; other = other + 1) begin
        if (slot_valid[slot] && slot_valid[other] &&
            slot_ptr[slot*PTR_W+:PTR_W] == slot_ptr[other*PTR_W+:PTR_W])
          duplicate = 1'b1;
      end
    end
  end

  // COARSE VIEW OF THE ENTRY
  localparam [NUM_GROUPS-1:0] GROUPS_LIVE = {NUM_GROUPS{1'b1}} >> (NUM_GROUPS - GROUPS_USED);
  wire [NUM_GROUPS-1:0] groups = shr_reg[SHR_GROUP_LSB+:NUM_GROUPS];
  wire [NUM_GROUPS-1:0] groups_written = shr_next[SHR_GROUP_LSB+:NUM_GROUPS];
  wire [SHR_W-1:0] group_list = {{(SHR_W - NUM_GROUPS) {1'b0}}, groups};
  wire agent_valid = caching & ~offer;

  // CHECKED FACTS
  wire list_mode = (state_reg == DIR_PTR) || (state_reg == DIR_OWN);
  wire slot_mode = list_mode || (state_reg == DIR_STASH);  // slot 0 holds the target
  wire many_mode = (state_reg == DIR_CNT) || (state_reg == DIR_COARSE);
  wire coarse_mode = state_reg == DIR_COARSE;
  wire [CNT_W-1:0] count = shr_reg[CNT_W-1:0];
  wire [TALLY_W-1:0] count_expected = COUNT_OVERFLOW + adds_reg - removes_reg;
  wire [TALLY_W-1:0] holder_count = popcount(holders_reg);
  wire [NUM_CA-1:0] others = holders_reg & ~agent_bit;
  wire owner_form = slot_valid == {{(NUM_PTRS - 1) {1'b0}}, 1'b1};
  wire any_op = op_add | op_remove | op_owner | op_home | op_clear;

  wire ok_no_duplicate = !slot_mode || !duplicate;
  wire ok_mode = state_reg == mode_reg;
  wire ok_pointer_exact = !slot_mode || listed == holders_reg;
  wire ok_owner_form = (state_reg != DIR_OWN && state_reg != DIR_STASH) || owner_form;
  wire ok_count_ops = !many_mode || {{(TALLY_W - CNT_W) {1'b0}}, count} == count_expected;
  wire ok_count_holders = !many_mode || {{(TALLY_W - CNT_W) {1'b0}}, count} == holder_count;
  wire ok_free_at_zero = (state_reg == DIR_INV) == (holders_reg == {NUM_CA{1'b0}} && !mode_home);
  wire ok_frees = frees == (any_op && state_reg != DIR_INV && mode_next == DIR_INV);
  wire ok_member = !agent_valid || !list_mode || member == holder;
  wire ok_targets = !agent_valid || !list_mode || targets == others;
  wire ok_bcast = tgt_bcast == (state_reg == DIR_CNT) && tgt_coarse == coarse_mode;
  wire ok_any = !agent_valid || tgt_any == (many_mode || (list_mode && others != {NUM_CA{1'b0}}));
  // an offer snoops every holder, the target too, and an offered entry lists nobody
  wire ok_offer_targets = !offer || (!tgt_excl_valid && (!list_mode || targets == holders_reg) &&
      (!coarse_mode || tgt_list == group_list) &&
      tgt_any == (many_mode || (list_mode && holders_reg != {NUM_CA{1'b0}})));
  wire ok_offer_quiet = state_reg != DIR_STASH || (!member && tgt_list == {SHR_W{1'b0}} && !tgt_any &&
      (!op_remove || (state_next == DIR_STASH && shr_next == shr_reg)));

  // coarse entries
  wire ok_groups = !coarse_mode || groups == groups_reg;
  wire ok_groups_cover = !coarse_mode || (holders_reg & ~agents_of(groups)) == {NUM_CA{1'b0}};
  wire ok_groups_used = !coarse_mode || (groups & ~GROUPS_LIVE) == {NUM_GROUPS{1'b0}};
  wire ok_coarse_count = !coarse_mode || count != {CNT_W{1'b0}};
  wire ok_coarse_member = !coarse_mode || !member;
  wire ok_coarse_targets = !coarse_mode || (tgt_coarse && !tgt_bcast && tgt_any &&
      tgt_list == group_list && tgt_excl_valid == agent_valid && (!agent_valid || tgt_excl == agent_pick));
  wire ok_count_targets = state_reg != DIR_CNT ||
      (tgt_excl_valid == agent_valid && (!agent_valid || tgt_excl == agent_pick));
  // every entry written as coarse, whatever the op
  wire ok_coarse_written = state_next != DIR_COARSE || (shr_next[CNT_W-1:0] != {CNT_W{1'b0}} &&
      (groups_written & ~GROUPS_LIVE) == {NUM_GROUPS{1'b0}});

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire checking = started & ~rst;

  // scenario flags for cover statements and the bench counters
  wire seen_overflow = op_add && state_reg == DIR_PTR && state_next == DIR_CNT;
  wire seen_overflow_coarse = op_add && state_next == DIR_COARSE && state_reg != DIR_COARSE;
  wire seen_coarse_add = op_add && coarse_mode;
  wire seen_coarse_new_group = seen_coarse_add && groups_written != groups;
  wire seen_coarse_same_group = seen_coarse_add && groups_written == groups;
  wire seen_coarse_remove = op_remove && coarse_mode && state_next == DIR_COARSE;
  wire seen_coarse_free = coarse_mode && op_remove && frees;
  wire seen_coarse_owner = coarse_mode && op_owner && !offer;
  wire seen_coarse_full = coarse_mode && count == NUM_CA;
  wire seen_coarse_clear_group = coarse_mode && (groups != GROUPS_LIVE);
  wire seen_coarse_snoop = coarse_mode && agent_valid && holder;
  wire seen_coarse_offer = coarse_mode && offer;

`ifdef FORMAL
  // PROPERTIES
  always @* if (!started) assume (rst);

  a_no_duplicate: assert property (@(posedge clk) !checking || ok_no_duplicate);
  a_mode: assert property (@(posedge clk) !checking || ok_mode);
  a_pointer_exact: assert property (@(posedge clk) !checking || ok_pointer_exact);
  a_owner_form: assert property (@(posedge clk) !checking || ok_owner_form);
  a_count_ops: assert property (@(posedge clk) !checking || ok_count_ops);
  a_count_holders: assert property (@(posedge clk) !checking || ok_count_holders);
  a_free_at_zero: assert property (@(posedge clk) !checking || ok_free_at_zero);
  a_frees: assert property (@(posedge clk) !checking || ok_frees);
  a_member: assert property (@(posedge clk) !checking || ok_member);
  a_targets: assert property (@(posedge clk) !checking || ok_targets);
  a_bcast: assert property (@(posedge clk) !checking || ok_bcast);
  a_any_target: assert property (@(posedge clk) !checking || ok_any);
  a_offer_targets: assert property (@(posedge clk) !checking || ok_offer_targets);
  a_offer_quiet: assert property (@(posedge clk) !checking || ok_offer_quiet);
  a_groups: assert property (@(posedge clk) !checking || ok_groups);
  a_groups_cover: assert property (@(posedge clk) !checking || ok_groups_cover);
  a_groups_used: assert property (@(posedge clk) !checking || ok_groups_used);
  a_coarse_count: assert property (@(posedge clk) !checking || ok_coarse_count);
  a_coarse_member: assert property (@(posedge clk) !checking || ok_coarse_member);
  a_coarse_targets: assert property (@(posedge clk) !checking || ok_coarse_targets);
  a_count_targets: assert property (@(posedge clk) !checking || ok_count_targets);
  a_coarse_written: assert property (@(posedge clk) !checking || ok_coarse_written);

  // REACHABILITY
  c_overflow: cover property (@(posedge clk) checking && seen_overflow);
  c_count_full: cover property (@(posedge clk) checking && state_reg == DIR_CNT && count == NUM_CA);
  c_count_free: cover property (@(posedge clk) checking && state_reg == DIR_CNT && frees);
  c_owner_from_count: cover property (@(posedge clk) checking && state_reg == DIR_CNT && state_next == DIR_OWN);
  c_list_free: cover property (@(posedge clk) checking && state_reg == DIR_PTR && frees);
  c_offer_from_count: cover property (@(posedge clk) checking && state_reg == DIR_CNT && offer);
  c_offer_evict: cover property (@(posedge clk) checking && state_reg == DIR_STASH && op_remove && holder);
  c_offer_confirm: cover property (@(posedge clk) checking && state_reg == DIR_STASH && op_owner);
  c_overflow_coarse: cover property (@(posedge clk) checking && seen_overflow_coarse);
  c_coarse_same_group: cover property (@(posedge clk) checking && seen_coarse_same_group);
  c_coarse_remove: cover property (@(posedge clk) checking && seen_coarse_remove);
  c_coarse_free: cover property (@(posedge clk) checking && seen_coarse_free);
  c_coarse_owner: cover property (@(posedge clk) checking && seen_coarse_owner);
  c_coarse_full: cover property (@(posedge clk) checking && seen_coarse_full);
  c_coarse_snoop: cover property (@(posedge clk) checking && seen_coarse_snoop);
  c_coarse_offer: cover property (@(posedge clk) checking && seen_coarse_offer);

  // A clear group needs an overflow set that fits in the agents below the last used
  // group, and an owned entry turns into a list only with a second slot.
  generate
    if (NUM_PTRS + 1 <= (GROUPS_USED - 1) * GROUP_SIZE) begin : gen_clear_group
      c_coarse_clear_group: cover property (@(posedge clk) checking && seen_coarse_clear_group);
      c_coarse_new_group: cover property (@(posedge clk) checking && seen_coarse_new_group);
    end
    if (NUM_PTRS > 1) begin : gen_list
      c_shared_from_owner: cover property (@(posedge clk) checking && state_reg == DIR_OWN && state_next == DIR_PTR);
    end
  endgenerate
`endif

endmodule
