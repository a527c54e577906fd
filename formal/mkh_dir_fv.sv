module mkh_dir_fv #(
    parameter NUM_CA    = 4,
    parameter NUM_IO    = 1,
    parameter NUM_PTRS  = 2,
    parameter NUM_TRK   = 16,
    parameter NUM_SETS  = 4,
    parameter NUM_WAYS  = 2,
    parameter MAX_RD    = 14,
    parameter TAG_BITS  = 2    // tag bits left free, the rest are zero
) (
    input wire clk,
    input wire rst,

    // tracker op
    input wire top_want,
    input wire [1:0] top_kind_pick,  // 1 remove, 2 clear, others lookup
    input wire [2:0] top_opcode_pick,  // with 1 or 2 above, 6 gives a stash confirm or free
    input wire [TAG_BITS-1:0] top_tag,
    input wire [$clog2(NUM_SETS)-1:0] top_set,
    input wire [$clog2(NUM_CA)-1:0] top_agent_pick,
    input wire [$clog2(NUM_TRK)-1:0] top_trk,
    input wire [7:0] top_txn,

    // admission op
    input wire aop_want,
    input wire aop_evict,
    input wire [2:0] aop_opcode_pick,
    input wire [TAG_BITS-1:0] aop_tag,
    input wire [$clog2(NUM_SETS)-1:0] aop_set,
    input wire [$clog2(NUM_CA)-1:0] aop_agent_pick,
    input wire [$clog2(NUM_TRK)-1:0] aop_trk,
    input wire [7:0] aop_txn,

    // tracker side
    input wire [NUM_WAYS-1:0] busy_pick,
    input wire [1:0] victim_done,
    input wire [1:0] resv_pick,
    input wire [2*$clog2(NUM_TRK)-1:0] resv_trk_pick,
    input wire held_pick,  // the op's tracker heads its set's queue, when that is open
    input wire overflow_mode  // FEATURE_CTRL OVERFLOW_MODE, free in every cycle
);
  `include "mkh_defs.vh"

  localparam ENTRIES = NUM_SETS * NUM_WAYS;
  localparam [AGENT_W-1:0] IO_AGENT = NUM_CA;
  localparam [CNT_W-1:0] COUNT_OVERFLOW = NUM_PTRS + 1;
  localparam TALLY_W = CNT_W + 2;

  // op record {kind, opcode, set, tag, agent, txn}
  localparam OP_W = DOP_W + REQ_OP_W + SET_W + TAG_BITS + AGENT_W + TXN_W;

  // DESIGN PORTS
  wire init_done;
  wire s_top_valid;
  wire s_top_ready;
  wire [DOP_W-1:0] s_top_kind;
  wire [REQ_OP_W-1:0] s_top_opcode;
  wire [LINE_W-1:0] s_top_line;
  wire [AGENT_W-1:0] s_top_agent;
  wire s_aop_valid;
  wire s_aop_ready;
  wire [DOP_W-1:0] s_aop_kind;
  wire [REQ_OP_W-1:0] s_aop_opcode;
  wire [LINE_W-1:0] s_aop_line;
  wire [AGENT_W-1:0] s_aop_agent;
  wire [TRK_W-1:0] s_aop_trk;
  wire [TXN_W-1:0] s_aop_txn;
  wire [SET_W-1:0] bw_set;
  wire [TRK_W-1:0] bw_trk;
  wire bw_held;
  wire bw_own_wait;
  wire [NUM_VIC-1:0] vic_free;
  wire [NUM_VIC-1:0] vic_resv_valid;
  wire [NUM_VIC-1:0] vic_live;
  wire [NUM_VIC*LINE_W-1:0] vic_line;
  wire m_djob_valid;
  wire [TRK_W-1:0] m_djob_trk;
  wire [SNP_OP_W-1:0] m_djob_opcode;
  wire [LINE_W-1:0] m_djob_line;
  wire [SJOB_MODE_W-1:0] m_djob_mode;
  wire [SHR_W-1:0] m_djob_list;
  wire m_djob_excl_valid;
  wire [AGENT_W-1:0] m_djob_excl;
  wire [AGENT_W-1:0] m_djob_fwd_id;
  wire [TXN_W-1:0] m_djob_fwd_txn;
  wire m_mrd_valid;
  wire [TRK_W-1:0] m_mrd_trk;
  wire [LINE_W-1:0] m_mrd_line;
  wire res_valid;
  wire [TRK_W-1:0] res_trk;
  wire [DOP_W-1:0] res_kind;
  wire res_bounce;
  wire [BNC_W-1:0] res_bounce_why;
  wire [RPL_W-1:0] res_reply;
  wire [LST_W-1:0] res_grant;
  wire res_snoop;
  wire res_mem_rd;
  wire res_mem_wr;
  wire res_way_valid;
  wire [SET_W-1:0] res_set;
  wire [WAY_W-1:0] res_way;
  wire vc_valid;
  wire [NUM_VIC-1:0] vc_sel;
  wire [LINE_W-1:0] vc_line;
  wire [STATE_W-1:0] vc_state;
  wire [SHR_W-1:0] vc_shr;
  wire m_ecomp_valid;
  wire [AGENT_W-1:0] m_ecomp_tgt;
  wire [TXN_W-1:0] m_ecomp_txn;
  wire ecc_valid;
  wire ecc_fatal;
  wire [SET_W-1:0] ecc_set;
  wire [WAY_W-1:0] ecc_way;
  wire [ECC_W-1:0] ecc_syndrome;

  // SHADOW STATE
  reg [ENTRIES*STATE_W-1:0] shadow_state_reg;
  reg [ENTRIES*TAG_BITS-1:0] shadow_tag_reg;
  reg [ENTRIES*NUM_CA-1:0] shadow_holders_reg;
  reg [ENTRIES*CNT_W-1:0] shadow_count_reg;
  reg [ENTRIES*NUM_GROUPS-1:0] shadow_groups_reg;

  // op pipe, stage k holds the op now in Dk
  reg [4:1] stage_valid_reg;
  reg [4*OP_W-1:0] stage_op_reg;
  reg stage4_victim_match_reg;

  // victim trackers
  reg [NUM_VIC-1:0] victim_live_reg;
  reg [NUM_VIC*LINE_W-1:0] victim_line_reg;

  // held admission op
  reg aop_pending_reg;
  reg [OP_W-1:0] aop_held_reg;

  function [TALLY_W-1:0] popcount;
    input [NUM_CA-1:0] bits;
    integer index;
    begin
      popcount = {TALLY_W{1'b0}};
      for (index = 0; index < NUM_CA; index = index + 1) popcount = popcount + bits[index];
    end
  endfunction

  function [LINE_W-1:0] line_of;
    input [SET_W-1:0] set;
    input [TAG_BITS-1:0] tag;
    begin
      line_of = {LINE_W{1'b0}};
      line_of[LINE_SET_LSB+:SET_W] = set;
      line_of[LINE_TAG_LSB+:TAG_BITS] = tag;
    end
  endfunction

  function [REQ_OP_W-1:0] opcode_of;
    input [2:0] pick;
    begin
      case (pick)
        3'd1: opcode_of = REQ_READ_UNIQUE;
        3'd2: opcode_of = REQ_UPGRADE;
        3'd3: opcode_of = REQ_WRITE_BACK;
        3'd4: opcode_of = REQ_READ_ONCE;
        3'd5: opcode_of = REQ_WRITE_PARTIAL;
        3'd6: opcode_of = REQ_WRITE_STASH;
        3'd7: opcode_of = REQ_ATOMIC_ALU;
        default: opcode_of = REQ_READ_SHARED;
      endcase
    end
  endfunction

  // GROUPS OF AGENTS
  localparam [NUM_GROUPS-1:0] GROUPS_LIVE = {NUM_GROUPS{1'b1}} >> (NUM_GROUPS - GROUPS_USED);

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

  // OP RECORD FIELDS
  function [DOP_W-1:0] kind_of;
    input [OP_W-1:0] op;
    kind_of = op[OP_W-1-:DOP_W];
  endfunction

  function [SET_W+TAG_BITS-1:0] line_key;
    input [OP_W-1:0] op;
    line_key = op[AGENT_W+TXN_W+:SET_W+TAG_BITS];
  endfunction

  function [AGENT_W-1:0] agent_of;
    input [OP_W-1:0] op;
    agent_of = op[TXN_W+:AGENT_W];
  endfunction

  // ReadShared lookups, Evicts and removes add or take away their own agent
  function sharer_op;
    input [OP_W-1:0] op;
    sharer_op = (kind_of(op) == DOP_LOOKUP && op[OP_W-DOP_W-1-:REQ_OP_W] == REQ_READ_SHARED) ||
        kind_of(op) == DOP_EVICT || kind_of(op) == DOP_REMOVE;
  endfunction

  // SHARER OPS KEEP THE PROTOCOL
  // A counted or coarse entry keeps no list, so its count equals the holders only if a
  // ReadShared comes from a new sharer and an Evict or remove from a holder. The holder
  // status is taken from the model at issue, and only sharer ops of other agents may be
  // ahead on the line. Other sharer ops pass only while the entry cannot be counted or
  // coarse when they reach it. An Evict or remove of a replaced line finds no entry,
  // because the victim stays live until it has passed.
  function sharer_ok;
    input [OP_W-1:0] op;
    input [4:1] ahead;  // stages ahead of the op
    input extra_valid;  // one more op ahead, issued in the same cycle
    input [OP_W-1:0] extra;
    input [4:1] valids;
    input [4*OP_W-1:0] ops;
    input [ENTRIES*STATE_W-1:0] states;
    input [ENTRIES*TAG_BITS-1:0] tags;
    input [ENTRIES*NUM_CA-1:0] holders;
    input [NUM_VIC-1:0] victims_live;
    input [NUM_VIC*LINE_W-1:0] victims_line;
    integer way;
    integer entry;
    integer stage;
    integer vic;
    reg [OP_W-1:0] other;
    reg other_valid;
    reg [SET_W+TAG_BITS-1:0] key;
    reg [AGENT_W-1:0] agent;
    reg present;
    reg many;
    reg holder;
    reg compatible;
    reg shared_ahead;
    reg gone;
    begin
      key = line_key(op);
      agent = agent_of(op);
      present = 1'b0;
      many = 1'b0;
      holder = 1'b0;
      for (way = 0; way < NUM_WAYS; way = way + 1) begin
        entry = key[TAG_BITS+:SET_W] * NUM_WAYS + way;
        if (states[entry*STATE_W+:STATE_W] != DIR_INV && tags[entry*TAG_BITS+:TAG_BITS] == key[TAG_BITS-1:0]) begin
          present = 1'b1;
          many = states[entry*STATE_W+:STATE_W] == DIR_CNT || states[entry*STATE_W+:STATE_W] == DIR_COARSE;
          holder = agent < NUM_CA && holders[entry*NUM_CA+agent[PTR_W-1:0]];
        end
      end

      compatible = 1'b1;
      shared_ahead = 1'b0;
      for (stage = 1; stage <= 5; stage = stage + 1) begin
        other = (stage == 5) ? extra : ops[(stage-1)*OP_W+:OP_W];
        other_valid = (stage == 5) ? extra_valid : (valids[stage] && ahead[stage]);
        if (other_valid && line_key(other) == key) begin
          if (!sharer_op(other) || agent_of(other) == agent) compatible = 1'b0;
          if (kind_of(other) == DOP_LOOKUP && other[OP_W-DOP_W-1-:REQ_OP_W] == REQ_READ_SHARED)
            shared_ahead = 1'b1;
        end
      end

      gone = 1'b0;
      for (vic = 0; vic < NUM_VIC; vic = vic + 1) begin
        if (victims_live[vic] && victims_line[vic*LINE_W+:LINE_W] == line_of(key[TAG_BITS+:SET_W], key[TAG_BITS-1:0]))
          gone = 1'b1;
      end

      sharer_ok = !sharer_op(op) ||
          (((kind_of(op) == DOP_LOOKUP) ? !holder : holder) && compatible) ||
          (!many && !shared_ahead) ||
          (kind_of(op) != DOP_LOOKUP && !present && gone);
    end
  endfunction

  // LINE LOCK OF A STASH
  // The stash tracker holds its line from the lookup to its confirm or free pass, so
  // only Evicts and that pass reach an offered entry. A pass may follow its lookup while
  // the lookup is still in flight, and then finds no offer if the lookup bounced.
  function offered;
    input [SET_W-1:0] set;
    input [TAG_BITS-1:0] tag;
    input [ENTRIES*STATE_W-1:0] states;
    input [ENTRIES*TAG_BITS-1:0] tags;
    integer way;
    integer entry;
    begin
      offered = 1'b0;
      for (way = 0; way < NUM_WAYS; way = way + 1) begin
        entry = set * NUM_WAYS + way;
        if (states[entry*STATE_W+:STATE_W] == DIR_STASH && tags[entry*TAG_BITS+:TAG_BITS] == tag)
          offered = 1'b1;
      end
    end
  endfunction

  // ops of the line in stages 1 to 4 and the held admission op: stash lookups, passes
  function [1:0] line_stash_ops;
    input [SET_W-1:0] set;
    input [TAG_BITS-1:0] tag;
    input [4:1] valids;
    input [4*OP_W-1:0] ops;
    input held_valid;
    input [OP_W-1:0] held;
    integer stage;
    reg [OP_W-1:0] op;
    reg op_valid;
    begin
      line_stash_ops = 2'b00;
      for (stage = 1; stage <= 5; stage = stage + 1) begin
        op = (stage == 5) ? held : ops[(stage-1)*OP_W+:OP_W];
        op_valid = (stage == 5) ? held_valid : valids[stage];
        if (op_valid && op[AGENT_W+TXN_W+:SET_W+TAG_BITS] == {set, tag}) begin
          if (op[OP_W-1-:DOP_W] == DOP_LOOKUP && op[OP_W-DOP_W-1-:REQ_OP_W] == REQ_WRITE_STASH)
            line_stash_ops[0] = 1'b1;
          if (op[OP_W-1-:DOP_W] == DOP_STASH_CONFIRM || op[OP_W-1-:DOP_W] == DOP_STASH_FREE)
            line_stash_ops[1] = 1'b1;
        end
      end
    end
  endfunction

  // STIMULUS
  wire top_pass = (top_kind_pick == 2'd1 || top_kind_pick == 2'd2) && top_opcode_pick == 3'd6;
  wire top_lookup = (top_kind_pick == 2'd0) || (top_kind_pick == 2'd3);
  wire [DOP_W-1:0] top_kind = top_pass ? ((top_kind_pick == 2'd1) ? DOP_STASH_CONFIRM : DOP_STASH_FREE) :
      top_lookup ? DOP_LOOKUP : (top_kind_pick == 2'd1) ? DOP_REMOVE : DOP_CLEAR;
  wire [REQ_OP_W-1:0] top_opcode = opcode_of(top_opcode_pick);
  wire top_io = top_lookup && (top_opcode == REQ_READ_ONCE || top_opcode == REQ_WRITE_PARTIAL);
  wire [AGENT_W-1:0] top_agent = top_io ? IO_AGENT : {{(AGENT_W - PTR_W) {1'b0}}, top_agent_pick};
  wire [OP_W-1:0] top_op = {top_kind, top_opcode, top_set, top_tag, top_agent, top_txn};

  wire [DOP_W-1:0] aop_kind = aop_evict ? DOP_EVICT : DOP_LOOKUP;
  wire [REQ_OP_W-1:0] aop_opcode = aop_evict ? REQ_EVICT : opcode_of(aop_opcode_pick);
  wire aop_io = !aop_evict && (aop_opcode == REQ_READ_ONCE || aop_opcode == REQ_WRITE_PARTIAL);
  wire [AGENT_W-1:0] aop_agent = aop_io ? IO_AGENT : {{(AGENT_W - PTR_W) {1'b0}}, aop_agent_pick};
  wire [OP_W-1:0] aop_fresh = {aop_kind, aop_opcode, aop_set, aop_tag, aop_agent, aop_txn};
  wire [OP_W-1:0] aop_op = aop_pending_reg ? aop_held_reg : aop_fresh;

  // A tracker op would pass a held sharer op of its line, so it waits for that one.
  wire top_sharer_ok = sharer_ok(top_op, 4'b1111, 1'b0, top_op, stage_valid_reg, stage_op_reg,
      shadow_state_reg, shadow_tag_reg, shadow_holders_reg, victim_live_reg, victim_line_reg);
  wire top_behind_held = aop_pending_reg && sharer_op(aop_held_reg) && line_key(aop_held_reg) == {top_set, top_tag};
  wire top_blocked = !top_sharer_ok || top_behind_held;

  // A stash lookup also waits for an admission op of its line that it would pass.
  wire top_offered = offered(top_set, top_tag, shadow_state_reg, shadow_tag_reg);
  wire [1:0] top_stash_ops = line_stash_ops(top_set, top_tag, stage_valid_reg, stage_op_reg,
      aop_pending_reg, aop_held_reg);
  // Taken from the admission op before its load check, which looks at the tracker op.
  wire aop_same_top = (aop_pending_reg || aop_want) && aop_op[OP_W-1-:DOP_W] != DOP_EVICT &&
      aop_op[AGENT_W+TXN_W+:SET_W+TAG_BITS] == {top_set, top_tag};
  wire top_locked = top_pass ? (!(top_offered || top_stash_ops[0]) || top_stash_ops[1]) :
      (top_offered || top_stash_ops[0] ||
       (top_lookup && top_opcode == REQ_WRITE_STASH && aop_same_top));

  assign s_top_valid = init_done && top_want && !top_blocked && !top_locked;
  assign s_top_kind = top_kind;
  assign s_top_opcode = top_opcode;
  assign s_top_line = line_of(top_set, top_tag);
  assign s_top_agent = top_agent;

  // The admission op holds its payload until it is taken.
  wire aop_locked = !aop_evict && (offered(aop_set, aop_tag, shadow_state_reg, shadow_tag_reg) ||
      line_stash_ops(aop_set, aop_tag, stage_valid_reg, stage_op_reg, 1'b0, aop_held_reg) != 2'b00);
  // The tracker op of the same cycle goes ahead of a fresh admission op if both are taken.
  wire aop_sharer_ok = sharer_ok(aop_fresh, 4'b1111, s_top_valid, top_op, stage_valid_reg, stage_op_reg,
      shadow_state_reg, shadow_tag_reg, shadow_holders_reg, victim_live_reg, victim_line_reg);
  wire aop_fresh_valid = init_done && aop_want && aop_sharer_ok && !aop_locked;
  assign s_aop_valid = aop_pending_reg || aop_fresh_valid;
  assign s_aop_kind = aop_op[OP_W-1-:DOP_W];
  assign s_aop_opcode = aop_op[OP_W-DOP_W-1-:REQ_OP_W];
  assign s_aop_line = line_of(aop_op[AGENT_W+TXN_W+TAG_BITS+:SET_W], aop_op[AGENT_W+TXN_W+:TAG_BITS]);
  assign s_aop_agent = aop_op[TXN_W+:AGENT_W];
  assign s_aop_txn = aop_op[TXN_W-1:0];
  assign s_aop_trk = aop_trk;

  always @(posedge clk) begin
    if (rst) begin
      aop_pending_reg <= 1'b0;
    end else begin
      aop_pending_reg <= s_aop_valid && !s_aop_ready;
    end
  end

  always @(posedge clk) begin
    if (!aop_pending_reg) aop_held_reg <= aop_fresh;
  end

  // TRACKER SIDE
  assign vic_free = ~victim_live_reg;
  assign vic_live = victim_live_reg;
  assign vic_line = victim_line_reg;
  assign vic_resv_valid = resv_pick & ~victim_live_reg;

  // A victim tracker waits for the snoop answers of the holders, and a holder with an
  // Evict outstanding answers after its Comp, so no Evict or remove of the line is
  // offered or in flight when the victim frees.
  genvar vic;
  generate
    for (vic = 0; vic < NUM_VIC; vic = vic + 1) begin : gen_victim
      wire [LINE_W-1:0] line = victim_line_reg[vic*LINE_W+:LINE_W];
      reg takes_in_flight;
      reg [OP_W-1:0] op;
      integer stage;
      always @* begin
        takes_in_flight = (s_aop_valid && s_aop_kind == DOP_EVICT && s_aop_line == line) ||
            (s_top_valid && top_kind == DOP_REMOVE && s_top_line == line);
        for (stage = 1; stage <= 4; stage = stage + 1) begin
          op = stage_op_reg[(stage-1)*OP_W+:OP_W];
          if (stage_valid_reg[stage] && (op[OP_W-1-:DOP_W] == DOP_EVICT || op[OP_W-1-:DOP_W] == DOP_REMOVE) &&
              line_of(op[AGENT_W+TXN_W+TAG_BITS+:SET_W], op[AGENT_W+TXN_W+:TAG_BITS]) == line)
            takes_in_flight = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          victim_live_reg[vic] <= 1'b0;
        end else if (vc_valid && vc_sel[vic]) begin
          victim_live_reg[vic] <= 1'b1;
        end else if (victim_done[vic] && !takes_in_flight) begin
          victim_live_reg[vic] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (vc_valid && vc_sel[vic]) victim_line_reg[vic*LINE_W+:LINE_W] <= vc_line;
      end
    end
  endgenerate

  mkh_dir #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_top_valid      (s_top_valid),
      .s_top_ready      (s_top_ready),
      .s_top_kind       (s_top_kind),
      .s_top_trk        (top_trk),
      .s_top_opcode     (s_top_opcode),
      .s_top_line       (s_top_line),
      .s_top_agent      (s_top_agent),
      .s_top_txn        (top_txn),
      .s_aop_valid      (s_aop_valid),
      .s_aop_ready      (s_aop_ready),
      .s_aop_kind       (s_aop_kind),
      .s_aop_trk        (s_aop_trk),
      .s_aop_opcode     (s_aop_opcode),
      .s_aop_line       (s_aop_line),
      .s_aop_agent      (s_aop_agent),
      .s_aop_txn        (s_aop_txn),
      .bw_set           (bw_set),
      .bw_mask          (busy_pick),
      .bw_trk           (bw_trk),
      .bw_held          (bw_held),
      .bw_own_wait      (bw_own_wait),
      .cfg_overflow_mode(overflow_mode),
      .vic_free         (vic_free),
      .vic_resv_valid   (vic_resv_valid),
      .vic_resv_trk     (resv_trk_pick),
      .vic_live         (vic_live),
      .vic_line         (vic_line),
      .m_djob_valid     (m_djob_valid),
      .m_djob_trk       (m_djob_trk),
      .m_djob_opcode    (m_djob_opcode),
      .m_djob_line      (m_djob_line),
      .m_djob_mode      (m_djob_mode),
      .m_djob_list      (m_djob_list),
      .m_djob_excl_valid(m_djob_excl_valid),
      .m_djob_excl      (m_djob_excl),
      .m_djob_fwd_id    (m_djob_fwd_id),
      .m_djob_fwd_txn   (m_djob_fwd_txn),
      .m_mrd_valid      (m_mrd_valid),
      .m_mrd_trk        (m_mrd_trk),
      .m_mrd_line       (m_mrd_line),
      .res_valid        (res_valid),
      .res_trk          (res_trk),
      .res_kind         (res_kind),
      .res_bounce       (res_bounce),
      .res_bounce_why   (res_bounce_why),
      .res_reply        (res_reply),
      .res_grant        (res_grant),
      .res_snoop        (res_snoop),
      .res_mem_rd       (res_mem_rd),
      .res_mem_wr       (res_mem_wr),
      .res_way_valid    (res_way_valid),
      .res_set          (res_set),
      .res_way          (res_way),
      .vc_valid         (vc_valid),
      .vc_sel           (vc_sel),
      .vc_line          (vc_line),
      .vc_state         (vc_state),
      .vc_shr           (vc_shr),
      .m_ecomp_valid    (m_ecomp_valid),
      .m_ecomp_tgt      (m_ecomp_tgt),
      .m_ecomp_txn      (m_ecomp_txn),
      .ecc_valid        (ecc_valid),
      .ecc_fatal        (ecc_fatal),
      .ecc_set          (ecc_set),
      .ecc_way          (ecc_way),
      .ecc_syndrome     (ecc_syndrome),
      .s_eop_valid      (1'b0),
      .s_eop_ready      (),
      .s_eop_line       ({LINE_W{1'b0}}),
      .s_rop_valid      (1'b0),
      .s_rop_ready      (),
      .s_rop_kind       ({DOP_W{1'b0}}),
      .s_rop_line       ({LINE_W{1'b0}}),
      .inj_valid        (1'b0),
      .inj_mask         ({CODE_W{1'b0}}),
      .inj_taken        (),
      .rres_valid       (),
      .rres_set         (),
      .rres_again       ()
  );

  // OP PIPE
  wire top_fire = s_top_valid && s_top_ready;
  wire aop_fire = s_aop_valid && s_aop_ready;
  wire [OP_W-1:0] issued_op = top_fire ? top_op : aop_op;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 4'b0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[3:1], top_fire || aop_fire};
    end
  end

  always @(posedge clk) begin
    stage_op_reg <= {stage_op_reg[3*OP_W-1:0], issued_op};
  end

  wire [OP_W-1:0] op3 = stage_op_reg[2*OP_W+:OP_W];
  wire [OP_W-1:0] op4 = stage_op_reg[3*OP_W+:OP_W];
  wire [SET_W-1:0] set3 = op3[AGENT_W+TXN_W+TAG_BITS+:SET_W];
  wire [TAG_BITS-1:0] tag3 = op3[AGENT_W+TXN_W+:TAG_BITS];
  wire [DOP_W-1:0] kind4 = op4[OP_W-1-:DOP_W];
  wire [REQ_OP_W-1:0] opcode4 = op4[OP_W-DOP_W-1-:REQ_OP_W];
  wire [SET_W-1:0] set4 = op4[AGENT_W+TXN_W+TAG_BITS+:SET_W];
  wire [TAG_BITS-1:0] tag4 = op4[AGENT_W+TXN_W+:TAG_BITS];
  wire [AGENT_W-1:0] agent4 = op4[TXN_W+:AGENT_W];
  wire [TXN_W-1:0] txn4 = op4[TXN_W-1:0];
  wire valid4 = stage_valid_reg[4];

  wire lookup4 = valid4 && kind4 == DOP_LOOKUP;
  wire evict4 = valid4 && kind4 == DOP_EVICT;
  wire remove4 = valid4 && kind4 == DOP_REMOVE;
  wire clear4 = valid4 && kind4 == DOP_CLEAR;
  wire confirm4 = valid4 && kind4 == DOP_STASH_CONFIRM;
  wire stash_free4 = valid4 && kind4 == DOP_STASH_FREE;
  wire pass4 = confirm4 || stash_free4;
  wire agent4_ca = agent4 < NUM_CA;
  wire [NUM_CA-1:0] agent4_bit = agent4_ca ? ({{(NUM_CA - 1) {1'b0}}, 1'b1} << agent4[PTR_W-1:0]) : {NUM_CA{1'b0}};

  // SHADOW VIEW OF THE SET IN D4
  reg [NUM_WAYS-1:0] hit_ways;
  reg [NUM_WAYS-1:0] free_ways;
  reg [WAY_W-1:0] hit_way;
  integer way;
  integer entry;
  always @* begin
    hit_ways = {NUM_WAYS{1'b0}};
    free_ways = {NUM_WAYS{1'b0}};
    hit_way = {WAY_W{1'b0}};
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      entry = set4 * NUM_WAYS + way;
      free_ways[way] = shadow_state_reg[entry*STATE_W+:STATE_W] == DIR_INV;
      hit_ways[way] = !free_ways[way] && shadow_tag_reg[entry*TAG_BITS+:TAG_BITS] == tag4;
      if (hit_ways[way]) hit_way = way;
    end
  end

  wire hit = |hit_ways;
  wire any_free = |free_ways;
  wire read_shared4 = opcode4 == REQ_READ_SHARED;
  wire unique4 = opcode4 == REQ_READ_UNIQUE || opcode4 == REQ_UPGRADE;
  wire stash4 = opcode4 == REQ_WRITE_STASH;
  wire atomic4 = opcode4 == REQ_ATOMIC_ALU;
  wire needs_way = lookup4 && !hit && (read_shared4 || unique4 || stash4 || atomic4);
  wire bounced = lookup4 && res_bounce;
  wire alloc = needs_way && !bounced;
  wire replace = alloc && !any_free;
  wire [WAY_W-1:0] target_way = hit ? hit_way : res_way;
  wire [31:0] target_entry = set4 * NUM_WAYS + target_way;

  wire [STATE_W-1:0] cur_state = hit ? shadow_state_reg[target_entry*STATE_W+:STATE_W] : DIR_INV;
  wire [NUM_CA-1:0] cur_holders = hit ? shadow_holders_reg[target_entry*NUM_CA+:NUM_CA] : {NUM_CA{1'b0}};
  wire [CNT_W-1:0] cur_count = hit ? shadow_count_reg[target_entry*CNT_W+:CNT_W] : {CNT_W{1'b0}};
  wire [NUM_GROUPS-1:0] cur_groups = hit ? shadow_groups_reg[target_entry*NUM_GROUPS+:NUM_GROUPS] :
      {NUM_GROUPS{1'b0}};
  wire member = |(cur_holders & agent4_bit);
  wire cur_many = cur_state == DIR_CNT || cur_state == DIR_COARSE;

  // the overflow mode that the op saw in D3
  reg mode4_reg;
  always @(posedge clk) mode4_reg <= overflow_mode;

  // SET QUEUE ANSWERS
  // A tracker waits in its set's queue from a lookup bounced for want of a way or a
  // victim tracker until its next accepted lookup, as the trackers keep the wait bit.
  // The busy-way query must report a queue of the set headed by another tracker
  // whenever others wait there and the asking tracker does not. When the asking
  // tracker waits there too, the order of the queue decides, and it is left free.
  reg [NUM_TRK-1:0] queue_wait_reg;
  reg [NUM_TRK*SET_W-1:0] queue_set_reg;
  wire res_join = res_valid && res_kind == DOP_LOOKUP && res_bounce && res_bounce_why != BNC_VICTIM_MATCH;
  wire res_accept = res_valid && res_kind == DOP_LOOKUP && !res_bounce;
  integer queue_index;

  always @(posedge clk) begin
    for (queue_index = 0; queue_index < NUM_TRK; queue_index = queue_index + 1) begin
      if (rst) begin
        queue_wait_reg[queue_index] <= 1'b0;
      end else if (res_trk == queue_index && res_join && !queue_wait_reg[queue_index]) begin
        queue_wait_reg[queue_index] <= 1'b1;
        queue_set_reg[queue_index*SET_W+:SET_W] <= set4;
      end else if (res_trk == queue_index && res_accept) begin
        queue_wait_reg[queue_index] <= 1'b0;
      end
    end
  end

  reg queue_others;
  always @* begin
    queue_others = 1'b0;
    for (queue_index = 0; queue_index < NUM_TRK; queue_index = queue_index + 1) begin
      if (queue_index != bw_trk && queue_wait_reg[queue_index] &&
          queue_set_reg[queue_index*SET_W+:SET_W] == bw_set)
        queue_others = 1'b1;
    end
  end

  wire queue_own_in = queue_wait_reg[bw_trk] && queue_set_reg[bw_trk*SET_W+:SET_W] == bw_set;
  assign bw_own_wait = queue_wait_reg[bw_trk];
  assign bw_held = queue_others && (!queue_own_in || !held_pick);

  // answers seen by the op in D1, carried to D4
  reg [4:2] held_pipe_reg;
  reg [4:2] own_wait_pipe_reg;
  always @(posedge clk) begin
    held_pipe_reg <= {held_pipe_reg[3:2], bw_held};
    own_wait_pipe_reg <= {own_wait_pipe_reg[3:2], bw_own_wait};
  end

  wire held4 = held_pipe_reg[4];
  wire own_wait4 = own_wait_pipe_reg[4];

  // VICTIM MATCH SEEN BY THE OP IN D3
  // The op in D4 replaces the entry named by res_way, so that line is the victim being created.
  wire [LINE_W-1:0] victim_line_now =
      line_of(set4, shadow_tag_reg[(set4*NUM_WAYS+res_way)*TAG_BITS+:TAG_BITS]);
  wire [LINE_W-1:0] line3 = line_of(set3, tag3);
  reg victim_match3;
  integer vic_index;
  always @* begin
    victim_match3 = replace && victim_line_now == line3;
    for (vic_index = 0; vic_index < NUM_VIC; vic_index = vic_index + 1) begin
      if (victim_live_reg[vic_index] && victim_line_reg[vic_index*LINE_W+:LINE_W] == line3)
        victim_match3 = 1'b1;
    end
  end

  always @(posedge clk) begin
    stage4_victim_match_reg <= victim_match3;
  end

  wire victim_match4 = stage4_victim_match_reg;

  // ABSTRACT ENTRY UPDATE
  reg apply;
  reg [STATE_W-1:0] new_state;
  reg [NUM_CA-1:0] new_holders;
  reg [CNT_W-1:0] new_count;
  reg [NUM_GROUPS-1:0] new_groups;
  reg take_away;

  always @* begin
    apply = 1'b0;
    take_away = 1'b0;
    new_state = cur_state;
    new_holders = cur_holders;
    new_count = cur_count;
    new_groups = cur_groups;
    if (lookup4 && !bounced && (hit || alloc)) begin
      apply = 1'b1;
      // A home-owned line is recalled by a ReadShared, ReadUnique or Upgrade, which
      // then own it, and every other lookup leaves it alone.
      if (cur_state == DIR_HOME) begin
        if (read_shared4 || unique4) begin
          new_state = DIR_OWN;
          new_holders = agent4_bit;
        end
      end else if (read_shared4) begin
        if (cur_state == DIR_INV) begin
          new_state = DIR_OWN;
          new_holders = agent4_bit;
        end else if (cur_many) begin
          new_count = cur_count + 1'b1;
          new_holders = cur_holders | agent4_bit;
          new_groups = cur_groups | groups_of(agent4_bit);
        end else if (!member) begin
          if (popcount(cur_holders) == NUM_PTRS) begin
            new_state = mode4_reg ? DIR_COARSE : DIR_CNT;
            new_holders = cur_holders | agent4_bit;
            new_count = COUNT_OVERFLOW;
            new_groups = groups_of(cur_holders | agent4_bit);
          end else begin
            new_state = DIR_PTR;
            new_holders = cur_holders | agent4_bit;
          end
        end
      end else if (unique4) begin
        if (!(cur_state == DIR_OWN && member)) begin
          new_state = DIR_OWN;
          new_holders = agent4_bit;
        end
      end else if (opcode4 == REQ_WRITE_BACK) begin
        if (cur_state == DIR_OWN && member) new_state = DIR_INV;
      end else if (opcode4 == REQ_WRITE_PARTIAL) begin
        new_state = DIR_INV;
      end else if (stash4) begin
        new_state = DIR_STASH;
        new_holders = agent4_bit;
      end else if (atomic4) begin
        new_state = DIR_HOME;
        new_holders = {NUM_CA{1'b0}};
      end
    end else if (evict4 && hit && cur_state == DIR_STASH) begin
      apply = 1'b0;  // an Evict leaves an offer alone
    end else if (pass4 && hit && cur_state == DIR_STASH) begin
      // a confirm writes its own agent as owner
      apply = 1'b1;
      new_state = confirm4 ? DIR_OWN : DIR_INV;
      new_holders = agent4_bit;
    end else if (((evict4 && !victim_match4) || remove4) && hit) begin
      apply = 1'b1;
      take_away = 1'b1;
    end else if (clear4 && hit) begin
      apply = 1'b1;
      new_state = DIR_INV;
    end

    if (take_away) begin
      if (cur_many) begin
        new_count = cur_count - 1'b1;
        new_holders = cur_holders & ~agent4_bit;
        if (cur_count == 1) new_state = DIR_INV;
      end else if (member) begin
        new_holders = cur_holders & ~agent4_bit;
        if (new_holders == {NUM_CA{1'b0}}) new_state = DIR_INV;
      end
    end

    if (new_state == DIR_INV) begin
      new_holders = {NUM_CA{1'b0}};
      new_count = {CNT_W{1'b0}};
    end else if (new_state != DIR_CNT && new_state != DIR_COARSE) begin
      new_count = {CNT_W{1'b0}};
    end
    if (new_state != DIR_COARSE) new_groups = {NUM_GROUPS{1'b0}};
  end

  wire new_list = new_state == DIR_PTR || new_state == DIR_OWN || new_state == DIR_STASH;
  wire new_many = new_state == DIR_CNT || new_state == DIR_COARSE;
  wire changes = apply && (alloc || new_state != cur_state ||
      (new_list && new_holders != cur_holders) || (new_many && new_count != cur_count) ||
      (new_state == DIR_COARSE && new_groups != cur_groups));

  // SHADOW NEXT
  reg [ENTRIES*STATE_W-1:0] shadow_state_next;
  reg [ENTRIES*TAG_BITS-1:0] shadow_tag_next;
  reg [ENTRIES*NUM_CA-1:0] shadow_holders_next;
  reg [ENTRIES*CNT_W-1:0] shadow_count_next;
  reg [ENTRIES*NUM_GROUPS-1:0] shadow_groups_next;

  always @* begin
    shadow_state_next = shadow_state_reg;
    shadow_tag_next = shadow_tag_reg;
    shadow_holders_next = shadow_holders_reg;
    shadow_count_next = shadow_count_reg;
    shadow_groups_next = shadow_groups_reg;
    if (apply) begin
      shadow_state_next[target_entry*STATE_W+:STATE_W] = new_state;
      shadow_tag_next[target_entry*TAG_BITS+:TAG_BITS] = tag4;
      shadow_holders_next[target_entry*NUM_CA+:NUM_CA] = new_holders;
      shadow_count_next[target_entry*CNT_W+:CNT_W] = new_count;
      shadow_groups_next[target_entry*NUM_GROUPS+:NUM_GROUPS] = new_groups;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      shadow_state_reg <= {ENTRIES * STATE_W{1'b0}};
      shadow_tag_reg <= {ENTRIES * TAG_BITS{1'b0}};
      shadow_holders_reg <= {ENTRIES * NUM_CA{1'b0}};
      shadow_count_reg <= {ENTRIES * CNT_W{1'b0}};
      shadow_groups_reg <= {ENTRIES * NUM_GROUPS{1'b0}};
    end else begin
      shadow_state_reg <= shadow_state_next;
      shadow_tag_reg <= shadow_tag_next;
      shadow_holders_reg <= shadow_holders_next;
      shadow_count_reg <= shadow_count_next;
      shadow_groups_reg <= shadow_groups_next;
    end
  end

  // ROW WRITTEN BY D4
  wire ram_wr_en = dut.ram_wr_en;
  wire [SET_W-1:0] ram_wr_addr = dut.ram_wr_addr;
  wire [ROW_W-1:0] ram_wr_data = dut.ram_wr_data;
  wire [ROW_W-1:0] ram_wr_mask = dut.ram_wr_mask;

  // decode of one sharer field into agents listed and a duplicate flag
  function [NUM_CA:0] slots_of;
    input [SHR_W-1:0] shr;
    integer slot;
    integer other;
    begin
      slots_of = {(NUM_CA + 1) {1'b0}};
      for (slot = 0; slot < NUM_PTRS; slot = slot + 1) begin
        if (shr[slot*SLOT_W+SLOT_VALID_BIT])
          slots_of[NUM_CA-1:0] = slots_of[NUM_CA-1:0] |
              ({{(NUM_CA - 1) {1'b0}}, 1'b1} << shr[slot*SLOT_W+:PTR_W]);
        for (other = slot + 1; other < NUM_PTRS; other = other + 1) begin
          if (shr[slot*SLOT_W+SLOT_VALID_BIT] && shr[other*SLOT_W+SLOT_VALID_BIT] &&
              shr[slot*SLOT_W+:PTR_W] == shr[other*SLOT_W+:PTR_W])
            slots_of[NUM_CA] = 1'b1;
        end
      end
    end
  endfunction

  // PER WAY CHECKS OF THE WRITTEN ROW
  wire [NUM_WAYS-1:0] way_written;
  wire [NUM_WAYS-1:0] way_no_duplicate;
  wire [NUM_WAYS-1:0] way_frees;
  wire [NUM_WAYS-1:0] way_mode;
  wire [NUM_WAYS-1:0] way_tag;
  wire [NUM_WAYS-1:0] way_pointer_exact;
  wire [NUM_WAYS-1:0] way_owner_form;
  wire [NUM_WAYS-1:0] way_count_exact;
  wire [NUM_WAYS-1:0] way_count_holders;
  wire [NUM_WAYS-1:0] way_groups;
  wire [NUM_WAYS-1:0] way_groups_cover;
  wire [NUM_WAYS-1:0] way_coarse_form;
  wire [NUM_WAYS-1:0] way_kept;

  genvar way_index;
  generate
    for (way_index = 0; way_index < NUM_WAYS; way_index = way_index + 1) begin : gen_way
      wire [ENTRY_W-1:0] written = ram_wr_data[way_index*CODE_W+:ENTRY_W];
      wire [STATE_W-1:0] state = written[ENT_STATE_LSB+:STATE_W];
      wire [TAG_W-1:0] tag = written[ENT_TAG_LSB+:TAG_W];
      wire [SHR_W-1:0] shr = written[ENT_SHR_LSB+:SHR_W];
      wire [NUM_CA:0] slots = slots_of(shr);
      wire list_mode = state == DIR_PTR || state == DIR_OWN || state == DIR_STASH;
      wire [31:0] index = ram_wr_addr * NUM_WAYS + way_index;
      wire [STATE_W-1:0] exp_state = shadow_state_next[index*STATE_W+:STATE_W];
      wire [TAG_BITS-1:0] exp_tag = shadow_tag_next[index*TAG_BITS+:TAG_BITS];
      wire [NUM_CA-1:0] exp_holders = shadow_holders_next[index*NUM_CA+:NUM_CA];
      wire [CNT_W-1:0] exp_count = shadow_count_next[index*CNT_W+:CNT_W];
      wire [NUM_GROUPS-1:0] exp_groups = shadow_groups_next[index*NUM_GROUPS+:NUM_GROUPS];
      wire [TAG_W-1:0] exp_tag_full = {{(TAG_W - TAG_BITS) {1'b0}}, exp_tag};
      wire owner_form = shr[SLOT_VALID_BIT] && (shr >> SLOT_W) == {SHR_W{1'b0}};
      wire many = state == DIR_CNT || state == DIR_COARSE;
      wire coarse = state == DIR_COARSE;
      wire [NUM_GROUPS-1:0] groups = shr[SHR_GROUP_LSB+:NUM_GROUPS];

      assign way_written[way_index] = ram_wr_en && ram_wr_mask[way_index*CODE_W];
      assign way_no_duplicate[way_index] = !way_written[way_index] || !list_mode || !slots[NUM_CA];
      assign way_frees[way_index] = !way_written[way_index] || (state == DIR_INV) == (exp_state == DIR_INV);
      assign way_mode[way_index] = !way_written[way_index] || exp_state == DIR_INV || state == exp_state;
      assign way_tag[way_index] = !way_written[way_index] || exp_state == DIR_INV || tag == exp_tag_full;
      assign way_pointer_exact[way_index] = !way_written[way_index] || !list_mode ||
          slots[NUM_CA-1:0] == exp_holders;
      assign way_owner_form[way_index] = !way_written[way_index] ||
          (((state != DIR_OWN && state != DIR_STASH) || owner_form) &&
           (state != DIR_HOME || shr == {SHR_W{1'b0}}));
      assign way_count_exact[way_index] = !way_written[way_index] || !many || shr[CNT_W-1:0] == exp_count;
      assign way_count_holders[way_index] = !way_written[way_index] || !many ||
          {{(TALLY_W - CNT_W) {1'b0}}, shr[CNT_W-1:0]} == popcount(exp_holders);
      assign way_groups[way_index] = !way_written[way_index] || !coarse || groups == exp_groups;
      assign way_groups_cover[way_index] = !way_written[way_index] || !coarse ||
          (exp_holders & ~agents_of(groups)) == {NUM_CA{1'b0}};
      assign way_coarse_form[way_index] = !way_written[way_index] || !coarse ||
          (shr[CNT_W-1:0] != {CNT_W{1'b0}} && (groups & ~GROUPS_LIVE) == {NUM_GROUPS{1'b0}});
      assign way_kept[way_index] = !(changes && target_way == way_index) ||
          (way_written[way_index] && ram_wr_addr == set4);
    end
  endgenerate

  // VICTIM EXPECTED FROM THE SHADOW
  wire [31:0] victim_entry = set4 * NUM_WAYS + res_way;
  wire [STATE_W-1:0] victim_state = shadow_state_reg[victim_entry*STATE_W+:STATE_W];
  wire [NUM_CA-1:0] victim_holders = shadow_holders_reg[victim_entry*NUM_CA+:NUM_CA];
  wire [CNT_W-1:0] victim_count = shadow_count_reg[victim_entry*CNT_W+:CNT_W];
  wire [NUM_GROUPS-1:0] victim_groups = shadow_groups_reg[victim_entry*NUM_GROUPS+:NUM_GROUPS];
  wire [NUM_CA:0] victim_slots = slots_of(vc_shr);
  wire victim_sharers_match = (victim_state == DIR_CNT) ? vc_shr[CNT_W-1:0] == victim_count :
      (victim_state == DIR_COARSE) ? (vc_shr[CNT_W-1:0] == victim_count &&
          vc_shr[SHR_GROUP_LSB+:NUM_GROUPS] == victim_groups) :
      victim_slots[NUM_CA-1:0] == victim_holders;

  // STORED ROWS AGAINST THE SHADOW
  // These hold between ops as well, which lets k-induction close over the pipeline.
  wire init_done_reg = dut.init_done_reg;
  wire init_active = dut.init_active_reg;
  wire [SET_W-1:0] init_set = dut.init_set_reg;
  wire [NUM_SETS-1:0] init_pending;
  wire [ENTRIES-1:0] entry_matches;
  wire [ENTRIES-1:0] entry_clean;
  wire [ENTRIES-1:0] entry_code_ok;
  wire [ENTRIES-1:0] entry_count_range;
  wire [ENTRIES-1:0] entry_tag_unique;
  wire [ENTRIES-1:0] entry_state_legal;
  wire [NUM_SETS*ROW_W-1:0] stored_rows;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < NUM_SETS; row = row + 1) begin : gen_row
      wire [ROW_W-1:0] stored_row = dut.u_ram.g_flops.mem[row];
      assign stored_rows[row*ROW_W+:ROW_W] = stored_row;

      // sweep ops still to write this row
      assign init_pending[row] = (init_active && row >= init_set) ||
          (dut.d1_valid_reg && dut.d1_kind_reg == DOP_INIT && dut.d1_line_reg[LINE_SET_LSB+:SET_W] == row) ||
          (dut.d2_valid_reg && dut.d2_kind_reg == DOP_INIT && dut.d2_line_reg[LINE_SET_LSB+:SET_W] == row) ||
          (dut.d3_valid && dut.d3_kind == DOP_INIT && dut.d3_line[LINE_SET_LSB+:SET_W] == row) ||
          (dut.d4_valid && dut.d4_kind == DOP_INIT && dut.d4_set == row);

      for (col = 0; col < NUM_WAYS; col = col + 1) begin : gen_col
        localparam integer ENTRY = row * NUM_WAYS + col;
        wire [CODE_W-1:0] code = stored_row[col*CODE_W+:CODE_W];
        wire [ECC_W-1:0] syndrome;
        wire [STATE_W-1:0] state = code[ENT_STATE_LSB+:STATE_W];
        wire [TAG_W-1:0] tag = code[ENT_TAG_LSB+:TAG_W];
        wire [SHR_W-1:0] shr = code[ENT_SHR_LSB+:SHR_W];
        wire [NUM_CA:0] slots = slots_of(shr);
        wire list_mode = state == DIR_PTR || state == DIR_OWN || state == DIR_STASH;
        wire [STATE_W-1:0] exp_state = shadow_state_reg[ENTRY*STATE_W+:STATE_W];
        wire [TAG_BITS-1:0] exp_tag = shadow_tag_reg[ENTRY*TAG_BITS+:TAG_BITS];
        wire [NUM_CA-1:0] exp_holders = shadow_holders_reg[ENTRY*NUM_CA+:NUM_CA];
        wire [CNT_W-1:0] exp_count = shadow_count_reg[ENTRY*CNT_W+:CNT_W];
        wire [NUM_GROUPS-1:0] exp_groups = shadow_groups_reg[ENTRY*NUM_GROUPS+:NUM_GROUPS];
        wire owner_form = shr[SLOT_VALID_BIT] && (shr >> SLOT_W) == {SHR_W{1'b0}};
        wire exp_many = exp_state == DIR_CNT || exp_state == DIR_COARSE;
        reg tag_alone;
        integer other;

        mkh_secded_syn #(
            .DATA_W(ENTRY_W)
        ) u_syn (
            .code    (code),
            .syndrome(syndrome)
        );

        always @* begin
          tag_alone = 1'b1;
          for (other = 0; other < NUM_WAYS; other = other + 1) begin
            if (other != col && exp_state != DIR_INV &&
                shadow_state_reg[(row*NUM_WAYS+other)*STATE_W+:STATE_W] != DIR_INV &&
                shadow_tag_reg[(row*NUM_WAYS+other)*TAG_BITS+:TAG_BITS] == exp_tag)
              tag_alone = 1'b0;
          end
        end

        assign entry_code_ok[ENTRY] = syndrome == {ECC_W{1'b0}};
        assign entry_clean[ENTRY] = code == {CODE_W{1'b0}};
        assign entry_matches[ENTRY] = state == exp_state && (state == DIR_INV ||
            (tag == {{(TAG_W - TAG_BITS) {1'b0}}, exp_tag} &&
             (!list_mode || (!slots[NUM_CA] && slots[NUM_CA-1:0] == exp_holders)) &&
             ((state != DIR_OWN && state != DIR_STASH) || owner_form) &&
             ((state != DIR_CNT && state != DIR_COARSE) || shr[CNT_W-1:0] == exp_count) &&
             (state != DIR_COARSE || shr[SHR_GROUP_LSB+:NUM_GROUPS] == exp_groups) &&
             (state != DIR_HOME || shr == {SHR_W{1'b0}})));
        assign entry_count_range[ENTRY] = (!exp_many ||
            (exp_count != {CNT_W{1'b0}} && {{(TALLY_W - CNT_W) {1'b0}}, exp_count} == popcount(exp_holders))) &&
            (exp_state != DIR_COARSE || ((exp_holders & ~agents_of(exp_groups)) == {NUM_CA{1'b0}} &&
                (exp_groups & ~GROUPS_LIVE) == {NUM_GROUPS{1'b0}})) &&
            (exp_state == DIR_COARSE || exp_groups == {NUM_GROUPS{1'b0}}) &&
            (exp_many || exp_count == {CNT_W{1'b0}});
        assign entry_tag_unique[ENTRY] = tag_alone;
        assign entry_state_legal[ENTRY] = (exp_state == DIR_INV || exp_state == DIR_PTR ||
            exp_state == DIR_CNT || exp_state == DIR_OWN || exp_state == DIR_STASH ||
            exp_state == DIR_COARSE || exp_state == DIR_HOME) &&
            ((exp_state != DIR_INV && exp_state != DIR_HOME) || exp_holders == {NUM_CA{1'b0}}) &&
            (exp_state != DIR_PTR || exp_holders != {NUM_CA{1'b0}}) &&
            (exp_state != DIR_INV || exp_holders == {NUM_CA{1'b0}});
      end
    end
  endgenerate

  // nothing of the sweep is left once init_done is seen
  wire sweep_rows_clean;
  reg sweep_clean;
  integer sweep_row;
  integer sweep_col;
  always @* begin
    sweep_clean = 1'b1;
    for (sweep_row = 0; sweep_row < NUM_SETS; sweep_row = sweep_row + 1) begin
      for (sweep_col = 0; sweep_col < NUM_WAYS; sweep_col = sweep_col + 1) begin
        if (!init_pending[sweep_row] && !entry_clean[sweep_row*NUM_WAYS+sweep_col]) sweep_clean = 1'b0;
      end
    end
  end
  assign sweep_rows_clean = sweep_clean;

  // design stages against the op pipe
  wire [OP_W-1:0] op1 = stage_op_reg[0+:OP_W];
  wire [OP_W-1:0] op2 = stage_op_reg[OP_W+:OP_W];
  wire pipe_match =
      dut.d1_valid_reg == stage_valid_reg[1] && dut.d2_valid_reg == stage_valid_reg[2] &&
      dut.d3_valid == stage_valid_reg[3] && dut.d4_valid == stage_valid_reg[4] &&
      dut.d1_read_reg == stage_valid_reg[1] && dut.d2_read_reg == stage_valid_reg[2] &&
      (!stage_valid_reg[1] || (dut.d1_kind_reg == op1[OP_W-1-:DOP_W] &&
          dut.d1_opcode_reg == op1[OP_W-DOP_W-1-:REQ_OP_W] &&
          dut.d1_line_reg == line_of(op1[AGENT_W+TXN_W+TAG_BITS+:SET_W], op1[AGENT_W+TXN_W+:TAG_BITS]) &&
          dut.d1_agent_reg == op1[TXN_W+:AGENT_W] && dut.d1_txn_reg == op1[TXN_W-1:0])) &&
      (!stage_valid_reg[2] || (dut.d2_kind_reg == op2[OP_W-1-:DOP_W] &&
          dut.d2_opcode_reg == op2[OP_W-DOP_W-1-:REQ_OP_W] &&
          dut.d2_line_reg == line_of(op2[AGENT_W+TXN_W+TAG_BITS+:SET_W], op2[AGENT_W+TXN_W+:TAG_BITS]) &&
          dut.d2_agent_reg == op2[TXN_W+:AGENT_W] && dut.d2_txn_reg == op2[TXN_W-1:0])) &&
      (!stage_valid_reg[3] || (dut.d3_kind == op3[OP_W-1-:DOP_W] &&
          dut.d3_opcode == op3[OP_W-DOP_W-1-:REQ_OP_W] && dut.d3_line == line3 &&
          dut.d3_agent == op3[TXN_W+:AGENT_W] && dut.d3_txn == op3[TXN_W-1:0])) &&
      (!stage_valid_reg[4] || (dut.d4_kind == kind4 && dut.d4_set == set4 &&
          dut.d4_agent == agent4 && dut.d4_txn == txn4));

  wire shadow_empty = shadow_state_reg == {ENTRIES * STATE_W{1'b0}};
  wire idle_before_init = shadow_empty && stage_valid_reg == 4'b0 && !aop_pending_reg &&
      victim_live_reg == {NUM_VIC{1'b0}};

  // every sharer op in flight or held still keeps the protocol against the ops ahead of it
  reg sharers_ok;
  reg [OP_W-1:0] sharer_stage_op;
  integer sharer_stage;
  always @* begin
    sharers_ok = !aop_pending_reg || sharer_ok(aop_held_reg, 4'b1111, 1'b0, aop_held_reg,
        stage_valid_reg, stage_op_reg, shadow_state_reg, shadow_tag_reg, shadow_holders_reg,
        victim_live_reg, victim_line_reg);
    for (sharer_stage = 1; sharer_stage <= 4; sharer_stage = sharer_stage + 1) begin
      sharer_stage_op = stage_op_reg[(sharer_stage-1)*OP_W+:OP_W];
      if (stage_valid_reg[sharer_stage] && !sharer_ok(sharer_stage_op, 4'b1111 << sharer_stage, 1'b0,
          aop_held_reg, stage_valid_reg, stage_op_reg, shadow_state_reg, shadow_tag_reg,
          shadow_holders_reg, victim_live_reg, victim_line_reg))
        sharers_ok = 1'b0;
    end
  end

  // A live victim's line has no entry, and an op of that line in D4 saw the victim in D3.
  wire [LINE_W-1:0] line4 = line_of(set4, tag4);
  wire [ENTRIES*LINE_W-1:0] entry_lines;
  wire [ENTRIES-1:0] entry_valid;
  genvar entry_index;
  generate
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin : gen_entry_line
      assign entry_lines[entry_index*LINE_W+:LINE_W] =
          line_of(entry_index / NUM_WAYS, shadow_tag_reg[entry_index*TAG_BITS+:TAG_BITS]);
      assign entry_valid[entry_index] = shadow_state_reg[entry_index*STATE_W+:STATE_W] != DIR_INV;
    end
  endgenerate

  reg victims_ok;
  integer victim_index;
  integer victim_entry_index;
  always @* begin
    victims_ok = 1'b1;
    for (victim_index = 0; victim_index < NUM_VIC; victim_index = victim_index + 1) begin
      if (victim_live_reg[victim_index]) begin
        if (valid4 && line4 == victim_line_reg[victim_index*LINE_W+:LINE_W] && !victim_match4)
          victims_ok = 1'b0;
        for (victim_entry_index = 0; victim_entry_index < ENTRIES; victim_entry_index = victim_entry_index + 1) begin
          if (entry_valid[victim_entry_index] &&
              entry_lines[victim_entry_index*LINE_W+:LINE_W] == victim_line_reg[victim_index*LINE_W+:LINE_W])
            victims_ok = 1'b0;
        end
      end
    end
  end

  // No lookup, remove or clear in flight or held meets an offered entry, because the
  // sources hold them back from an offered line and from one with a stash lookup ahead.
  reg lock_ok;
  integer lock_stage;
  integer ahead_stage;
  reg [OP_W-1:0] lock_op;
  reg [OP_W-1:0] ahead_op;
  reg lock_valid;
  always @* begin
    lock_ok = 1'b1;
    for (lock_stage = 1; lock_stage <= 5; lock_stage = lock_stage + 1) begin
      lock_op = (lock_stage == 5) ? aop_held_reg : stage_op_reg[(lock_stage-1)*OP_W+:OP_W];
      lock_valid = (lock_stage == 5) ? aop_pending_reg : stage_valid_reg[lock_stage];
      if (lock_valid && (lock_op[OP_W-1-:DOP_W] == DOP_LOOKUP ||
          lock_op[OP_W-1-:DOP_W] == DOP_REMOVE || lock_op[OP_W-1-:DOP_W] == DOP_CLEAR)) begin
        if (offered(lock_op[AGENT_W+TXN_W+TAG_BITS+:SET_W], lock_op[AGENT_W+TXN_W+:TAG_BITS],
                    shadow_state_reg, shadow_tag_reg))
          lock_ok = 1'b0;
        for (ahead_stage = 1; ahead_stage <= 4; ahead_stage = ahead_stage + 1) begin
          ahead_op = stage_op_reg[(ahead_stage-1)*OP_W+:OP_W];
          if ((lock_stage == 5 || ahead_stage > lock_stage) && stage_valid_reg[ahead_stage] &&
              ahead_op[OP_W-1-:DOP_W] == DOP_LOOKUP &&
              ahead_op[OP_W-DOP_W-1-:REQ_OP_W] == REQ_WRITE_STASH &&
              ahead_op[AGENT_W+TXN_W+:SET_W+TAG_BITS] == lock_op[AGENT_W+TXN_W+:SET_W+TAG_BITS])
            lock_ok = 1'b0;
        end
      end
    end
  end

  // SNOOP JOB OF D3, checked with the op's result in D4
  reg job_valid_reg;
  reg [SJOB_MODE_W-1:0] job_mode_reg;
  reg [SHR_W-1:0] job_list_reg;
  reg job_excl_valid_reg;
  reg [AGENT_W-1:0] job_excl_reg;
  always @(posedge clk) begin
    job_valid_reg <= m_djob_valid && !rst;
    job_mode_reg <= m_djob_mode;
    job_list_reg <= m_djob_list;
    job_excl_valid_reg <= m_djob_excl_valid;
    job_excl_reg <= m_djob_excl;
  end

  // An invalidation of a coarse entry snoops its groups and leaves out only the
  // requester of a ReadUnique or Upgrade, and a coarse job comes from nothing else.
  wire invalidates4 = unique4 || opcode4 == REQ_WRITE_PARTIAL || stash4 || atomic4;
  wire coarse_hit4 = lookup4 && !bounced && hit && cur_state == DIR_COARSE;
  wire ok_coarse_job = (!(coarse_hit4 && invalidates4) ||
      (job_valid_reg && job_mode_reg == SJOB_COARSE &&
       job_list_reg == {{(SHR_W - NUM_GROUPS) {1'b0}}, cur_groups} &&
       job_excl_valid_reg == (unique4 && agent4_ca) &&
       (!job_excl_valid_reg || job_excl_reg == agent4))) &&
      (!(job_valid_reg && job_mode_reg == SJOB_COARSE) || (coarse_hit4 && invalidates4));
  wire ok_coarse_upgrade = !(coarse_hit4 && opcode4 == REQ_UPGRADE) ||
      (res_mem_rd && res_reply == RPL_COMP_DATA);

  // EVICT COMPLETIONS, one per Evict issued, in issue order
  wire expect_comp = evict4;

  // CHECKED FACTS
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire checking = started && !rst;

  wire ok_no_duplicate = &way_no_duplicate;
  wire ok_frees = &way_frees;
  wire ok_mode = &way_mode;
  wire ok_tag = &way_tag;
  wire ok_pointer_exact = &way_pointer_exact;
  wire ok_owner_form = &way_owner_form;
  wire ok_count_exact = &way_count_exact;
  wire ok_count_holders = &way_count_holders;
  wire ok_groups = &way_groups;
  wire ok_groups_cover = &way_groups_cover;
  wire ok_coarse_form = &way_coarse_form;
  wire ok_kept = &way_kept;
  wire ok_hit_way = !(lookup4 && hit && !bounced) || (res_way_valid && res_way == hit_way);
  wire ok_alloc_way = !alloc || (res_way_valid && (!any_free || free_ways[res_way]));
  wire ok_victim = vc_valid == replace;
  wire ok_victim_entry = !replace || (vc_line == victim_line_now && vc_state == victim_state &&
      victim_sharers_match);
  // A lookup bounced in the last four cycles for want of a way or a victim
  // tracker joined its set's queue, and a later lookup that would take a way of
  // that set waits behind it unless its own tracker waits in a queue already.
  reg [3:0] join_hist_reg;
  reg [4*SET_W-1:0] join_set_hist_reg;
  wire join4 = bounced && !victim_match4;
  always @(posedge clk) begin
    if (rst) begin
      join_hist_reg <= 4'd0;
    end else begin
      join_hist_reg <= {join_hist_reg[2:0], join4};
    end
    join_set_hist_reg <= {join_set_hist_reg[3*SET_W-1:0], set4};
  end

  reg queue_held;
  integer join_index;
  always @* begin
    queue_held = 1'b0;
    for (join_index = 0; join_index < 4; join_index = join_index + 1) begin
      if (join_hist_reg[join_index] && join_set_hist_reg[join_index*SET_W+:SET_W] == set4) begin
        queue_held = 1'b1;
      end
    end
  end

  wire ok_bounce_cause = !bounced || victim_match4 || (needs_way && !any_free) ||
      ((hit || needs_way) && (held4 || (queue_held && !own_wait4)));
  wire ok_bounce_match = !(lookup4 && victim_match4) || res_bounce;
  wire ok_result = res_valid == (lookup4 || remove4 || clear4 || pass4);

  // A lookup that would take a way of a set whose queue another tracker heads, by its
  // D1 query or by a same-set join in the four cycles before while its own tracker
  // waits in no queue, is bounced.
  wire claim_held = lookup4 && (hit || needs_way) && (held4 || (queue_held && !own_wait4));
  wire ok_claim_held = !claim_held || res_bounce;

  // A pass reports the way exactly when it finds its offer, and a stash lookup
  // leaves memory to its tracker.
  wire pass_found = hit && cur_state == DIR_STASH;
  wire ok_pass = !pass4 || (!res_bounce && res_way_valid == pass_found &&
      (!pass_found || res_way == hit_way));
  wire ok_stash_memory = !(lookup4 && stash4) || (!res_mem_rd && !res_mem_wr);
  wire ok_rows = !init_done_reg || &entry_matches;
  wire ok_codes = !init_done_reg || &entry_code_ok;
  wire ok_count_range = &entry_count_range;
  wire ok_tags_unique = &entry_tag_unique;
  wire ok_states = &entry_state_legal;
  wire ok_sweep = init_done_reg ? !init_active : (sweep_rows_clean && idle_before_init);
  wire ok_sharer_ops = sharers_ok;
  wire ok_victim_line = victims_ok;
  wire ok_lock = lock_ok;
  wire ok_pipe = !init_done_reg || pipe_match;
  wire ok_evict_comp = m_ecomp_valid == expect_comp &&
      (!expect_comp || (m_ecomp_tgt == agent4 && m_ecomp_txn == txn4));

  // OPS THE SOURCES CAN ISSUE
  function op_legal;
    input [OP_W-1:0] op;
    reg [DOP_W-1:0] kind;
    reg [REQ_OP_W-1:0] opcode;
    reg [AGENT_W-1:0] agent;
    reg picked;
    reg io;
    begin
      kind = op[OP_W-1-:DOP_W];
      opcode = op[OP_W-DOP_W-1-:REQ_OP_W];
      agent = op[TXN_W+:AGENT_W];
      picked = opcode == REQ_READ_SHARED || opcode == REQ_READ_UNIQUE || opcode == REQ_UPGRADE ||
          opcode == REQ_WRITE_BACK || opcode == REQ_READ_ONCE || opcode == REQ_WRITE_PARTIAL ||
          opcode == REQ_WRITE_STASH || opcode == REQ_ATOMIC_ALU;
      io = kind == DOP_LOOKUP && (opcode == REQ_READ_ONCE || opcode == REQ_WRITE_PARTIAL);
      op_legal = (kind == DOP_EVICT ? opcode == REQ_EVICT :
          (kind == DOP_STASH_CONFIRM || kind == DOP_STASH_FREE) ? opcode == REQ_WRITE_STASH :
          (kind == DOP_LOOKUP || kind == DOP_REMOVE || kind == DOP_CLEAR) && picked) &&
          (io ? agent == IO_AGENT : agent < NUM_CA);
    end
  endfunction

  reg ops_legal;
  integer legal_stage;
  always @* begin
    ops_legal = !aop_pending_reg || (op_legal(aop_held_reg) &&
        (aop_held_reg[OP_W-1-:DOP_W] == DOP_LOOKUP || aop_held_reg[OP_W-1-:DOP_W] == DOP_EVICT));
    for (legal_stage = 1; legal_stage <= 4; legal_stage = legal_stage + 1) begin
      if (stage_valid_reg[legal_stage] && !op_legal(stage_op_reg[(legal_stage-1)*OP_W+:OP_W]))
        ops_legal = 1'b0;
    end
  end

  // SWEEP STEP, cycles since reset until the last init op has left D4
  localparam SWEEP_END = NUM_SETS + 4;
  reg [SET_W+2:0] sweep_step_reg;
  always @(posedge clk) begin
    if (rst) begin
      sweep_step_reg <= {(SET_W + 3) {1'b0}};
    end else if (sweep_step_reg != SWEEP_END) begin
      sweep_step_reg <= sweep_step_reg + 1'b1;
    end
  end

  // Stage k holds the init op of set (step - k) while that lies in the sweep.
  function init_stage_ok;
    input integer stage;
    input stage_valid;
    input [DOP_W-1:0] stage_kind;
    input [SET_W-1:0] stage_set;
    input [SET_W+2:0] step;
    reg in_sweep;
    begin
      in_sweep = step >= stage && step - stage < NUM_SETS;
      init_stage_ok = stage_valid == in_sweep &&
          (!in_sweep || (stage_kind == DOP_INIT && stage_set == step - stage));
    end
  endfunction

  wire sweep_match =
      sweep_step_reg <= SWEEP_END && init_done_reg == (sweep_step_reg == SWEEP_END) &&
      init_active == (sweep_step_reg < NUM_SETS) &&
      (!init_active || init_set == sweep_step_reg) &&
      (init_done_reg || (
          init_stage_ok(1, dut.d1_valid_reg, dut.d1_kind_reg, dut.d1_line_reg[LINE_SET_LSB+:SET_W], sweep_step_reg) &&
          init_stage_ok(2, dut.d2_valid_reg, dut.d2_kind_reg, dut.d2_line_reg[LINE_SET_LSB+:SET_W], sweep_step_reg) &&
          init_stage_ok(3, dut.d3_valid, dut.d3_kind, dut.d3_line[LINE_SET_LSB+:SET_W], sweep_step_reg) &&
          init_stage_ok(4, dut.d4_valid, dut.d4_kind, dut.d4_set, sweep_step_reg) &&
          !dut.d1_read_reg && !dut.d2_read_reg && !dut.d4_way_write && !dut.d4_vc_valid &&
          !dut.hist1_way_write && !dut.hist2_way_write));

  // WRITE HISTORY AGAINST THE RAM
  // The D2 patch takes the way from the last two writes, so those must still be in the RAM.
  wire [SET_W-1:0] hist1_set = dut.hist1_set;
  wire [SET_W-1:0] hist2_set = dut.hist2_set;
  wire [WAY_W-1:0] hist1_way = dut.hist1_way;
  wire [WAY_W-1:0] hist2_way = dut.hist2_way;
  wire [ROW_W-1:0] hist1_row = stored_rows[hist1_set*ROW_W+:ROW_W];
  wire [ROW_W-1:0] hist2_row = stored_rows[hist2_set*ROW_W+:ROW_W];
  wire hist_same = dut.hist1_way_write && hist1_set == hist2_set && hist1_way == hist2_way;
  wire ok_history =
      (!dut.hist1_way_write || hist1_row[hist1_way*CODE_W+:ENTRY_W] == dut.hist1_entry) &&
      (!dut.hist2_way_write || hist_same || hist2_row[hist2_way*CODE_W+:ENTRY_W] == dut.hist2_entry) &&
      dut.d4_fix == {NUM_WAYS{1'b0}} && dut.hist1_fix == {NUM_WAYS{1'b0}} &&
      dut.hist2_fix == {NUM_WAYS{1'b0}};

  // ROWS READ BY D1, D2 AND D3
  // A way rewritten since the read is patched from the history, so only the others are compared.
  wire [SET_W-1:0] set1 = dut.d1_line_reg[LINE_SET_LSB+:SET_W];
  wire [SET_W-1:0] set2 = dut.d2_line_reg[LINE_SET_LSB+:SET_W];
  wire [SET_W-1:0] d3_set = dut.d3_line[LINE_SET_LSB+:SET_W];
  wire [ROW_W-1:0] row1 = stored_rows[set1*ROW_W+:ROW_W];
  wire [ROW_W-1:0] row2 = stored_rows[set2*ROW_W+:ROW_W];
  wire [ROW_W-1:0] row3 = stored_rows[d3_set*ROW_W+:ROW_W];
  wire [ROW_W-1:0] read1_row = dut.u_ram.g_flops.rd_data_reg;
  wire [TAG_W-1:0] tag3_full = dut.d3_line[LINE_TAG_LSB+:TAG_W];
  wire [NUM_WAYS-1:0] way_read1_ok;
  wire [NUM_WAYS-1:0] way_read2_ok;
  wire [NUM_WAYS-1:0] way_read3_ok;
  wire [NUM_WAYS-1:0] way_hit3;

  generate
    for (way_index = 0; way_index < NUM_WAYS; way_index = way_index + 1) begin : gen_read
      wire patch1 = dut.hist1_way_write && hist1_way == way_index;
      wire patch2 = dut.hist2_way_write && hist2_way == way_index;
      wire [CODE_W-1:0] code3 = dut.d3_code_row[way_index*CODE_W+:CODE_W];
      wire [STATE_W-1:0] state3 = code3[ENT_STATE_LSB+:STATE_W];
      wire valid3 = state3 >= DIR_PTR && state3 <= DIR_COARSE;

      assign way_read1_ok[way_index] = (patch1 && hist1_set == set1) ||
          read1_row[way_index*CODE_W+:CODE_W] == row1[way_index*CODE_W+:CODE_W];
      assign way_read2_ok[way_index] = (patch1 && hist1_set == set2) || (patch2 && hist2_set == set2) ||
          (dut.d2_row_reg[way_index*CODE_W+:CODE_W] == row2[way_index*CODE_W+:CODE_W] &&
           dut.d2_syndrome_reg[way_index*ECC_W+:ECC_W] == {ECC_W{1'b0}});
      assign way_hit3[way_index] = valid3 && code3[ENT_TAG_LSB+:TAG_W] == tag3_full;
      assign way_read3_ok[way_index] = code3[ENTRY_W-1:0] == row3[way_index*CODE_W+:ENTRY_W] &&
          dut.d3_valid_mask[way_index] == valid3;
    end
  endgenerate

  wire [CODE_W-1:0] hit3_code = dut.d3_code_row[dut.d3_hit_way*CODE_W+:CODE_W];
  wire ok_read1 = !init_done_reg || !dut.d1_valid_reg || &way_read1_ok;
  wire ok_read2 = !init_done_reg || !dut.d2_valid_reg || &way_read2_ok;
  wire ok_read3 = !init_done_reg || !dut.d3_valid || (&way_read3_ok &&
      dut.d3_hit == |way_hit3 &&
      (!dut.d3_hit || (way_hit3[dut.d3_hit_way] &&
          dut.d3_hit_state == hit3_code[ENT_STATE_LSB+:STATE_W] &&
          dut.d3_hit_shr == hit3_code[ENT_SHR_LSB+:SHR_W])));
  wire ok_clean3 = !dut.d3_valid || (dut.d3_fix == {NUM_WAYS{1'b0}} && dut.d3_report == {NUM_WAYS{1'b0}});

  // D3 FLAGS AGAINST THE OP AHEAD AND THE QUERY ANSWERS
  reg window_join3;
  integer window_index;
  always @* begin
    window_join3 = 1'b0;
    for (window_index = 0; window_index < 3; window_index = window_index + 1) begin
      if (join_hist_reg[window_index] && join_set_hist_reg[window_index*SET_W+:SET_W] == d3_set)
        window_join3 = 1'b1;
    end
  end

  wire ok_flags3 =
      dut.d2_held_reg == held_pipe_reg[2] && dut.d2_own_wait_reg == own_wait_pipe_reg[2] &&
      (!dut.d3_valid || (dut.d3_own_wait == own_wait_pipe_reg[3] &&
          dut.d3_agent_ca == (dut.d3_agent < NUM_CA) &&
          dut.d3_same_set_ahead == (dut.d4_valid && dut.d4_set == d3_set) &&
          (!init_done_reg || dut.d3_same_line_ahead == (dut.d3_same_set_ahead && tag4 == tag3)) &&
          dut.d3_held == (held_pipe_reg[3] || (window_join3 && !own_wait_pipe_reg[3]))));

  // D4 AND THE SET-QUEUE HISTORY
  // A D4 write lands on the way of the op's own line, which the D3 line patch relies on.
  wire ok_write4 = !init_done_reg || !dut.d4_way_write || (apply && (!hit || dut.d4_way == hit_way));

  wire ok_flags4 =
      (!dut.d4_way_write || dut.d4_valid) && (!dut.d4_vc_valid || dut.d4_valid) &&
      (!(lookup4 && res_bounce) || (res_bounce_why == BNC_VICTIM_MATCH) == victim_match4) &&
      dut.hist1_set_wait == join_hist_reg[0] && dut.hist2_set_wait == join_hist_reg[1] &&
      (!dut.hist1_set_wait || hist1_set == join_set_hist_reg[0+:SET_W]) &&
      (!dut.hist2_set_wait || hist2_set == join_set_hist_reg[SET_W+:SET_W]) &&
      (!vc_valid || (vc_sel != {NUM_VIC{1'b0}} && (vc_sel & (vc_sel - 1'b1)) == {NUM_VIC{1'b0}} &&
          (vc_sel & victim_live_reg) == {NUM_VIC{1'b0}}));

  // scenario flags for cover statements and the bench counters
  reg prev_write_reg;
  reg [SET_W-1:0] prev_set_reg;
  reg [TAG_BITS-1:0] prev_tag_reg;
  reg prev_add_reg;
  reg prev_remove_reg;
  reg prev_stash_reg;
  always @(posedge clk) begin
    if (rst) begin
      prev_write_reg <= 1'b0;
      prev_add_reg <= 1'b0;
      prev_remove_reg <= 1'b0;
      prev_stash_reg <= 1'b0;
    end else begin
      prev_write_reg <= changes;
      prev_add_reg <= changes && lookup4 && read_shared4;
      prev_remove_reg <= changes && take_away;
      prev_stash_reg <= changes && lookup4 && stash4;
    end
    prev_set_reg <= set4;
    prev_tag_reg <= tag4;
  end

  wire seen_overflow = changes && (cur_state == DIR_PTR || cur_state == DIR_OWN) && new_state == DIR_CNT;
  wire seen_overflow_coarse = changes && cur_state != DIR_COARSE && new_state == DIR_COARSE;
  wire seen_coarse_add = changes && cur_state == DIR_COARSE && new_state == DIR_COARSE && lookup4;
  wire seen_coarse_remove = changes && cur_state == DIR_COARSE && new_state == DIR_COARSE && take_away;
  wire seen_coarse_free = changes && cur_state == DIR_COARSE && new_state == DIR_INV && take_away;
  wire seen_coarse_owner = changes && cur_state == DIR_COARSE && new_state == DIR_OWN;
  wire seen_coarse_atomic = coarse_hit4 && atomic4;
  wire seen_coarse_clear = changes && new_state == DIR_COARSE && (new_groups & GROUPS_LIVE) != GROUPS_LIVE;
  wire seen_coarse_clear_snoop = coarse_hit4 && invalidates4 && (cur_groups & GROUPS_LIVE) != GROUPS_LIVE;
  wire seen_count_free = changes && cur_state == DIR_CNT && new_state == DIR_INV && take_away;
  wire seen_count_owner = changes && cur_state == DIR_CNT && new_state == DIR_OWN;
  wire seen_same_set = changes && prev_write_reg && prev_set_reg == set4 && prev_tag_reg != tag4;
  wire seen_race = changes && prev_set_reg == set4 && prev_tag_reg == tag4 &&
      ((prev_add_reg && take_away) || (prev_remove_reg && lookup4 && read_shared4));
  wire seen_coarse_race = seen_race && cur_state == DIR_COARSE;
  wire seen_coarse_same_set = seen_same_set && (cur_state == DIR_COARSE || new_state == DIR_COARSE);
  wire seen_coarse_victim = replace && victim_state == DIR_COARSE;
  wire seen_victim = replace && victim_state != DIR_INV;
  wire seen_evict_victim = evict4 && victim_match4;
  wire seen_held_bounce = bounced && held4 && !victim_match4 && !(needs_way && !any_free);
  wire seen_stash_evict = evict4 && hit && cur_state == DIR_STASH && prev_stash_reg &&
      prev_set_reg == set4 && prev_tag_reg == tag4;
  wire seen_stash_confirm = changes && confirm4;

`ifdef FORMAL
  // ENVIRONMENT
  always @* if (!started) assume (rst);

  // PROPERTIES
  a_no_duplicate: assert property (@(posedge clk) !checking || ok_no_duplicate);
  a_frees_at_zero: assert property (@(posedge clk) !checking || ok_frees);
  a_mode: assert property (@(posedge clk) !checking || ok_mode);
  a_tag: assert property (@(posedge clk) !checking || ok_tag);
  a_pointer_exact: assert property (@(posedge clk) !checking || ok_pointer_exact);
  a_owner_form: assert property (@(posedge clk) !checking || ok_owner_form);
  a_count_exact: assert property (@(posedge clk) !checking || ok_count_exact);
  a_count_holders: assert property (@(posedge clk) !checking || ok_count_holders);
  a_groups: assert property (@(posedge clk) !checking || ok_groups);
  a_groups_cover: assert property (@(posedge clk) !checking || ok_groups_cover);
  a_coarse_form: assert property (@(posedge clk) !checking || ok_coarse_form);
  a_coarse_job: assert property (@(posedge clk) !checking || ok_coarse_job);
  a_coarse_upgrade: assert property (@(posedge clk) !checking || ok_coarse_upgrade);
  a_no_lost_update: assert property (@(posedge clk) !checking || ok_kept);
  a_hit_way: assert property (@(posedge clk) !checking || ok_hit_way);
  a_alloc_way: assert property (@(posedge clk) !checking || ok_alloc_way);
  a_victim: assert property (@(posedge clk) !checking || ok_victim);
  a_victim_entry: assert property (@(posedge clk) !checking || ok_victim_entry);
  a_bounce_cause: assert property (@(posedge clk) !checking || ok_bounce_cause);
  a_bounce_match: assert property (@(posedge clk) !checking || ok_bounce_match);
  a_result: assert property (@(posedge clk) !checking || ok_result);
  a_evict_comp: assert property (@(posedge clk) !checking || ok_evict_comp);
  a_claim_held: assert property (@(posedge clk) !checking || ok_claim_held);
  a_stash_pass: assert property (@(posedge clk) !checking || ok_pass);
  a_stash_memory: assert property (@(posedge clk) !checking || ok_stash_memory);
`ifdef LEMMAS
  // heavy for the bounded proof, kept for induction runs and always checked in simulation
  a_rows: assert property (@(posedge clk) !checking || ok_rows);
  a_codes: assert property (@(posedge clk) !checking || ok_codes);
  a_count_range: assert property (@(posedge clk) !checking || ok_count_range);
  a_tags_unique: assert property (@(posedge clk) !checking || ok_tags_unique);
  a_states: assert property (@(posedge clk) !checking || ok_states);
  a_sweep: assert property (@(posedge clk) !checking || ok_sweep);
  a_sharer_ops: assert property (@(posedge clk) !checking || ok_sharer_ops);
  a_victim_line: assert property (@(posedge clk) !checking || ok_victim_line);
  a_lock: assert property (@(posedge clk) !checking || ok_lock);
  a_pipe: assert property (@(posedge clk) !checking || ok_pipe);
  a_ops_legal: assert property (@(posedge clk) !checking || ops_legal);
  a_sweep_match: assert property (@(posedge clk) !checking || sweep_match);
  a_history: assert property (@(posedge clk) !checking || ok_history);
  a_read1: assert property (@(posedge clk) !checking || ok_read1);
  a_read2: assert property (@(posedge clk) !checking || ok_read2);
  a_read3: assert property (@(posedge clk) !checking || ok_read3);
  a_clean3: assert property (@(posedge clk) !checking || ok_clean3);
  a_flags3: assert property (@(posedge clk) !checking || ok_flags3);
  a_flags4: assert property (@(posedge clk) !checking || ok_flags4);
  a_write4: assert property (@(posedge clk) !checking || ok_write4);
`endif

  // REACHABILITY
  // A cover task may name one group, and otherwise gets all of them.
`ifndef COVER_GROUP
`define COVER_ENTRY
`define COVER_VICTIM
`define COVER_HELD
`define COVER_RACE
`define COVER_COARSE
`endif
`ifdef COVER_ENTRY
  c_overflow: cover property (@(posedge clk) checking && seen_overflow);
  c_count_owner: cover property (@(posedge clk) checking && seen_count_owner);
  c_same_set: cover property (@(posedge clk) checking && seen_same_set);
  c_stash_evict: cover property (@(posedge clk) checking && seen_stash_evict);
  c_stash_confirm: cover property (@(posedge clk) checking && seen_stash_confirm);
`endif
`ifdef COVER_VICTIM
  c_victim: cover property (@(posedge clk) checking && seen_victim);
`endif
`ifdef COVER_HELD
  c_held_bounce: cover property (@(posedge clk) checking && seen_held_bounce);
`endif
`ifdef COVER_RACE
  // A remove needs a holder whose own lookup has reached D4 first.
  c_race: cover property (@(posedge clk) checking && seen_race);
`endif
`ifdef COVER_COARSE
  c_overflow_coarse: cover property (@(posedge clk) checking && seen_overflow_coarse);
  c_coarse_add: cover property (@(posedge clk) checking && seen_coarse_add);
  c_coarse_remove: cover property (@(posedge clk) checking && seen_coarse_remove);
  c_coarse_owner: cover property (@(posedge clk) checking && seen_coarse_owner);
  c_coarse_atomic: cover property (@(posedge clk) checking && seen_coarse_atomic);
`endif
`ifdef COVER_ONE
  // one pointer, where an overflow can leave a group clear and the count starts at 2
  c_coarse_clear: cover property (@(posedge clk) checking && seen_coarse_clear);
  c_coarse_clear_snoop: cover property (@(posedge clk) checking && seen_coarse_clear_snoop);
  c_coarse_free: cover property (@(posedge clk) checking && seen_coarse_free);
  c_count_free: cover property (@(posedge clk) checking && seen_count_free);
`endif
`endif

endmodule
