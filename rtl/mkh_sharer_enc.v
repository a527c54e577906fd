// Sharer field update, membership and snoop targets for one directory entry.
// The shared include and parameter list carry values this unit does not use.
// verilator lint_off UNUSEDPARAM
module mkh_sharer_enc #(
    parameter NUM_CA   = 64,
    parameter NUM_IO   = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK  = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD   = 48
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
    agent_ptr,
    state_out,
    shr_out,
    frees,
    member,
    tgt_list,
    tgt_bcast,
    tgt_coarse,
    tgt_excl_valid,
    tgt_excl,
    tgt_any
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // operation, at most one high
  input wire op_add;
  input wire op_remove;
  input wire op_owner;
  input wire op_home;
  input wire op_clear;
  input wire overflow_mode;  // 1 overflows to coarse S

  // entry and agent
  input wire [STATE_W-1:0] state_in;
  input wire [SHR_W-1:0] shr_in;
  input wire agent_valid;  // agent is a caching agent
  input wire [PTR_W-1:0] agent_ptr;

  // new entry
  output reg [STATE_W-1:0] state_out;
  output reg [SHR_W-1:0] shr_out;
  output wire frees;

  // membership and snoop targets of the old entry, agent excluded
  output wire member;
  output wire [SHR_W-1:0] tgt_list;
  output wire tgt_bcast;
  output wire tgt_coarse;  // group vector in the low bits of the list
  output wire tgt_excl_valid;
  output wire [PTR_W-1:0] tgt_excl;
  output wire tgt_any;

  localparam [CNT_W-1:0] COUNT_MAX = NUM_CA[CNT_W-1:0];
  localparam integer OVERFLOW = NUM_PTRS + 1;
  localparam [CNT_W-1:0] COUNT_OVERFLOW = OVERFLOW[CNT_W-1:0];
  localparam [CNT_W-1:0] COUNT_ONE = 1;
  localparam [NUM_GROUPS-1:0] GROUPS_LIVE = {NUM_GROUPS{1'b1}} >> (NUM_GROUPS - GROUPS_USED);

  wire is_ptr = (state_in == DIR_PTR);
  wire is_cnt = (state_in == DIR_CNT);
  wire is_own = (state_in == DIR_OWN);
  wire is_coarse = (state_in == DIR_COARSE);
  wire [CNT_W-1:0] count = shr_in[CNT_W-1:0];
  wire [CNT_W-1:0] count_up = (count != COUNT_MAX) ? count + COUNT_ONE : count;
  wire [NUM_GROUPS-1:0] groups = shr_in[SHR_GROUP_LSB+:NUM_GROUPS];

  // SLOT VIEW
  // An owned entry is read as a list holding its owner in slot 0.
  wire [SHR_W-1:0] list;
  wire [NUM_PTRS-1:0] slot_valid;
  wire [NUM_PTRS-1:0] slot_match;
  wire [NUM_PTRS-1:0] slot_free_first;
  wire [SHR_W-1:0] list_removed;
  wire [SHR_W-1:0] list_added;

  genvar slot;
  generate
    for (slot = 0; slot < NUM_PTRS; slot = slot + 1) begin : gen_slot
      if (slot == 0) begin : gen_first
        assign list[slot*SLOT_W+:SLOT_W] = (is_ptr | is_own) ? shr_in[slot*SLOT_W+:SLOT_W] : {SLOT_W{1'b0}};
        assign slot_free_first[slot] = ~slot_valid[slot];
      end else begin : gen_rest
        assign list[slot*SLOT_W+:SLOT_W] = is_ptr ? shr_in[slot*SLOT_W+:SLOT_W] : {SLOT_W{1'b0}};
        assign slot_free_first[slot] = ~slot_valid[slot] & (&slot_valid[slot-1:0]);
      end
      assign slot_valid[slot] = list[slot*SLOT_W+SLOT_VALID_BIT];
      assign slot_match[slot] = agent_valid & slot_valid[slot] &
          (list[slot*SLOT_W+:PTR_W] == agent_ptr);
      assign list_removed[slot*SLOT_W+:SLOT_W] =
          slot_match[slot] ? {SLOT_W{1'b0}} : list[slot*SLOT_W+:SLOT_W];
      assign list_added[slot*SLOT_W+:SLOT_W] =
          slot_free_first[slot] ? {1'b1, agent_ptr} : list[slot*SLOT_W+:SLOT_W];
    end
  endgenerate

  // GROUP DECODE
  // Overflow happens only with every slot valid, so the slot pointers are decoded
  // without their valid bits.
  wire [NUM_GROUPS-1:0] agent_group;
  wire [NUM_PTRS*NUM_GROUPS-1:0] slot_group;
  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : gen_group
      localparam [GROUP_LOG-1:0] GROUP = group;
      assign agent_group[group] = GROUPS_LIVE[group] & (agent_ptr[GROUP_SHIFT+:GROUP_LOG] == GROUP);
      for (slot = 0; slot < NUM_PTRS; slot = slot + 1) begin : gen_slot_group
        assign slot_group[slot*NUM_GROUPS+group] = GROUPS_LIVE[group] &
            (shr_in[slot*SLOT_W+GROUP_SHIFT+:GROUP_LOG] == GROUP);
      end
    end
  endgenerate

  reg [NUM_GROUPS-1:0] overflow_groups;
  integer index;
  always @* begin
    overflow_groups = agent_group;
    for (index = 0; index < NUM_PTRS; index = index + 1) begin
      overflow_groups = overflow_groups | slot_group[index*NUM_GROUPS+:NUM_GROUPS];
    end
  end

  // bits above the slots, present when the field is widened for the coarse groups
  generate
    if (SHR_W > LIST_W) begin : gen_pad
      assign list[SHR_W-1:LIST_W] = {(SHR_W - LIST_W) {1'b0}};
      assign list_removed[SHR_W-1:LIST_W] = {(SHR_W - LIST_W) {1'b0}};
      assign list_added[SHR_W-1:LIST_W] = {(SHR_W - LIST_W) {1'b0}};
    end
  endgenerate

  wire list_full = &slot_valid;
  wire removed_empty = ~(|(slot_valid & ~slot_match));

  // MEMBERSHIP AND TARGETS
  assign member = |slot_match;
  // A coarse entry lists nobody, so its group vector takes the list bits alone.
  wire [SHR_W-1:0] coarse_list = {{(SHR_W - NUM_GROUPS) {1'b0}}, is_coarse ? groups : {NUM_GROUPS{1'b0}}};
  assign tgt_list = list_removed | coarse_list;
  assign tgt_bcast = is_cnt;
  assign tgt_coarse = is_coarse;
  assign tgt_excl_valid = (is_cnt | is_coarse) & agent_valid;
  assign tgt_excl = agent_ptr;
  assign tgt_any = is_cnt | is_coarse | (|(slot_valid & ~slot_match));

  // UPDATE
  always @* begin
    state_out = state_in;
    shr_out   = shr_in;
    if (op_clear) begin
      state_out = DIR_INV;
      shr_out   = {SHR_W{1'b0}};
    end else if (op_home) begin
      state_out = DIR_HOME;
      shr_out   = {SHR_W{1'b0}};
    end else if (op_owner) begin
      state_out = DIR_OWN;
      shr_out = {SHR_W{1'b0}};
      shr_out[SLOT_W-1:0] = {1'b1, agent_ptr};
    end else if (op_add) begin
      if (is_cnt) begin
        shr_out[CNT_W-1:0] = count_up;
      end else if (is_coarse) begin
        shr_out[CNT_W-1:0] = count_up;
        shr_out[SHR_GROUP_LSB+:NUM_GROUPS] = groups | agent_group;
      end else if (is_ptr | is_own) begin
        if (!member) begin
          if (list_full) begin
            state_out = overflow_mode ? DIR_COARSE : DIR_CNT;
            shr_out = {SHR_W{1'b0}};
            shr_out[CNT_W-1:0] = COUNT_OVERFLOW;
            if (overflow_mode) shr_out[SHR_GROUP_LSB+:NUM_GROUPS] = overflow_groups;
          end else begin
            state_out = DIR_PTR;
            shr_out   = list_added;
          end
        end
      end else begin
        state_out = DIR_PTR;
        shr_out = {SHR_W{1'b0}};
        shr_out[SLOT_W-1:0] = {1'b1, agent_ptr};
      end
    end else if (op_remove) begin
      if (is_cnt | is_coarse) begin
        if (count <= COUNT_ONE) begin
          state_out = DIR_INV;
          shr_out   = {SHR_W{1'b0}};
        end else begin
          shr_out[CNT_W-1:0] = count - COUNT_ONE;
        end
      end else if ((is_ptr | is_own) && member) begin
        if (removed_empty) begin
          state_out = DIR_INV;
          shr_out   = {SHR_W{1'b0}};
        end else begin
          shr_out = list_removed;
        end
      end
    end
  end

  assign frees = (state_in != DIR_INV) & (state_out == DIR_INV);

endmodule
