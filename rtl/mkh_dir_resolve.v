// Directory D3: way select, sharer update, bounce and action decode.
// The shared include and parameter list carry values this unit does not use.
// verilator lint_off UNUSEDPARAM
module mkh_dir_resolve #(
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
    d3_valid,
    d3_kind,
    d3_trk,
    d3_opcode,
    d3_line,
    d3_agent,
    d3_txn,
    d3_agent_ca,
    d3_hit,
    d3_hit_way,
    d3_hit_state,
    d3_hit_shr,
    d3_valid_mask,
    d3_busy,
    d3_plru,
    d3_code_row,
    d3_fix,
    d3_fatal,
    d3_report,
    d3_syndrome,
    d3_same_set_ahead,
    d3_same_line_ahead,
    d3_held,
    d3_own_wait,
    cfg_overflow_mode,
    vic_free,
    vic_resv_valid,
    vic_resv_trk,
    vic_live,
    vic_line,
    m_djob_valid,
    m_djob_trk,
    m_djob_opcode,
    m_djob_line,
    m_djob_mode,
    m_djob_list,
    m_djob_excl_valid,
    m_djob_excl,
    m_djob_fwd_id,
    m_djob_fwd_txn,
    m_mrd_valid,
    m_mrd_trk,
    m_mrd_line,
    d4_valid,
    d4_kind,
    d4_trk,
    d4_set,
    d4_agent,
    d4_txn,
    d4_bounce,
    d4_bounce_why,
    d4_reply,
    d4_grant,
    d4_snoop,
    d4_mem_rd,
    d4_mem_wr,
    d4_way_valid,
    d4_way,
    d4_way_write,
    d4_claim,
    d4_plru_touch,
    d4_entry,
    d4_plru,
    d4_fix,
    d4_code_row,
    d4_vc_valid,
    d4_vc_sel,
    d4_vc_line,
    d4_vc_state,
    d4_vc_shr,
    d4_ecc_valid,
    d4_ecc_fatal,
    d4_ecc_way,
    d4_ecc_syndrome,
    d4_flush_again
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // D3 registers
  input wire d3_valid;
  input wire [DOP_W-1:0] d3_kind;
  input wire [TRK_W-1:0] d3_trk;
  input wire [REQ_OP_W-1:0] d3_opcode;
  input wire [LINE_W-1:0] d3_line;
  input wire [AGENT_W-1:0] d3_agent;
  input wire [TXN_W-1:0] d3_txn;
  input wire d3_agent_ca;
  input wire d3_hit;
  input wire [WAY_W-1:0] d3_hit_way;
  input wire [STATE_W-1:0] d3_hit_state;
  input wire [SHR_W-1:0] d3_hit_shr;
  input wire [NUM_WAYS-1:0] d3_valid_mask;
  input wire [NUM_WAYS-1:0] d3_busy;
  input wire [PLRU_W-1:0] d3_plru;
  input wire [NUM_WAYS*CODE_W-1:0] d3_code_row;
  input wire [NUM_WAYS-1:0] d3_fix;
  input wire [NUM_WAYS-1:0] d3_fatal;
  input wire [NUM_WAYS-1:0] d3_report;
  input wire [NUM_WAYS*ECC_W-1:0] d3_syndrome;
  input wire d3_same_set_ahead;
  input wire d3_same_line_ahead;
  input wire d3_held;
  input wire d3_own_wait;
  input wire cfg_overflow_mode;

  // victim trackers
  input wire [NUM_VIC-1:0] vic_free;
  input wire [NUM_VIC-1:0] vic_resv_valid;
  input wire [NUM_VIC*TRK_W-1:0] vic_resv_trk;
  input wire [NUM_VIC-1:0] vic_live;
  input wire [NUM_VIC*LINE_W-1:0] vic_line;

  // snoop job and memory read, straight from D3
  output wire m_djob_valid;
  output wire [TRK_W-1:0] m_djob_trk;
  output reg [SNP_OP_W-1:0] m_djob_opcode;
  output wire [LINE_W-1:0] m_djob_line;
  output wire [SJOB_MODE_W-1:0] m_djob_mode;
  output wire [SHR_W-1:0] m_djob_list;
  output wire m_djob_excl_valid;
  output wire [AGENT_W-1:0] m_djob_excl;
  output wire [AGENT_W-1:0] m_djob_fwd_id;
  output wire [TXN_W-1:0] m_djob_fwd_txn;
  output wire m_mrd_valid;
  output wire [TRK_W-1:0] m_mrd_trk;
  output wire [LINE_W-1:0] m_mrd_line;

  // D4 registers
  output reg d4_valid;
  output reg [DOP_W-1:0] d4_kind;
  output reg [TRK_W-1:0] d4_trk;
  output reg [SET_W-1:0] d4_set;
  output reg [AGENT_W-1:0] d4_agent;
  output reg [TXN_W-1:0] d4_txn;
  output reg d4_bounce;
  output reg [BNC_W-1:0] d4_bounce_why;
  output reg [RPL_W-1:0] d4_reply;
  output reg [LST_W-1:0] d4_grant;
  output reg d4_snoop;
  output reg d4_mem_rd;
  output reg d4_mem_wr;
  output reg d4_way_valid;
  output reg [WAY_W-1:0] d4_way;
  output reg d4_way_write;
  output reg d4_claim;
  output reg d4_plru_touch;
  output reg [ENTRY_W-1:0] d4_entry;
  output reg [PLRU_W-1:0] d4_plru;
  output reg [NUM_WAYS-1:0] d4_fix;
  output reg [NUM_WAYS*CODE_W-1:0] d4_code_row;
  output reg d4_vc_valid;
  output reg [NUM_VIC-1:0] d4_vc_sel;
  output wire [LINE_W-1:0] d4_vc_line;
  output wire [STATE_W-1:0] d4_vc_state;
  output wire [SHR_W-1:0] d4_vc_shr;
  output reg d4_ecc_valid;
  output reg d4_ecc_fatal;
  output reg [WAY_W-1:0] d4_ecc_way;
  output reg [ECC_W-1:0] d4_ecc_syndrome;
  output reg d4_flush_again;

  // OP DECODE
  wire is_lookup = (d3_kind == DOP_LOOKUP);
  wire is_evict = (d3_kind == DOP_EVICT);
  wire is_remove = (d3_kind == DOP_REMOVE);
  wire is_clear = (d3_kind == DOP_CLEAR);
  wire is_init = (d3_kind == DOP_INIT);
  wire is_flush = (d3_kind == DOP_FLUSH);
  wire is_replace = (d3_kind == DOP_REPLACE);
  wire is_confirm = (d3_kind == DOP_STASH_CONFIRM);
  wire is_stash_free = (d3_kind == DOP_STASH_FREE);

  wire req_read_shared = (d3_opcode == REQ_READ_SHARED);
  wire req_read_unique = (d3_opcode == REQ_READ_UNIQUE);
  wire req_upgrade = (d3_opcode == REQ_UPGRADE);
  wire req_write_back = (d3_opcode == REQ_WRITE_BACK);
  wire req_read_once = (d3_opcode == REQ_READ_ONCE);
  wire req_write_partial = (d3_opcode == REQ_WRITE_PARTIAL);
  wire req_atomic = (d3_opcode == REQ_ATOMIC_ALU) || (d3_opcode == REQ_ATOMIC_CAS);
  wire req_write_stash = (d3_opcode == REQ_WRITE_STASH);

  wire [SET_W-1:0] set = d3_line[LINE_SET_LSB+:SET_W];
  wire [TAG_W-1:0] tag = d3_line[LINE_TAG_LSB+:TAG_W];

  // PATCH FROM THE OP IN D4
  wire [STATE_W-1:0] ahead_state = d4_entry[ENT_STATE_LSB+:STATE_W];
  wire ahead_valid = (ahead_state != DIR_INV);
  wire ahead_write = d3_same_set_ahead & d4_way_write;
  // A flush op carries no tag, so its line match says nothing.
  wire line_patch = d3_same_line_ahead & d4_way_write & (d4_kind != DOP_FLUSH);

  wire [NUM_WAYS-1:0] ahead_way_onehot;
  wire [NUM_WAYS-1:0] ahead_written;
  wire [NUM_WAYS-1:0] ahead_claimed;
  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : gen_ahead
      localparam [WAY_W-1:0] WAY = way;
      assign ahead_way_onehot[way] = (d4_way == WAY);
    end
  endgenerate
  assign ahead_written = ahead_write ? ahead_way_onehot : {NUM_WAYS{1'b0}};
  assign ahead_claimed = (d3_same_set_ahead & d4_claim) ? ahead_way_onehot : {NUM_WAYS{1'b0}};

  wire [NUM_WAYS-1:0] valid_mask = (d3_valid_mask & ~ahead_written) |
      (ahead_valid ? ahead_written : {NUM_WAYS{1'b0}});
  wire [NUM_WAYS-1:0] busy = d3_busy | ahead_claimed;
  wire [PLRU_W-1:0] plru = (d3_same_set_ahead & d4_plru_touch) ? d4_plru : d3_plru;

  wire hit_overwritten = ahead_write & (d4_way == d3_hit_way);
  wire hit = line_patch ? ahead_valid : (d3_hit & ~hit_overwritten);
  wire [WAY_W-1:0] hit_way = line_patch ? d4_way : d3_hit_way;
  wire [STATE_W-1:0] hit_state = line_patch ? ahead_state : d3_hit_state;
  wire [SHR_W-1:0] hit_shr = line_patch ? d4_entry[ENT_SHR_LSB+:SHR_W] : d3_hit_shr;

  // ECC WAYS LEFT TO REPAIR
  wire [NUM_WAYS-1:0] fix = d3_fix & ~ahead_written;
  wire [NUM_WAYS-1:0] report = d3_report & ~ahead_written &
      ~(d3_same_set_ahead ? d4_fix : {NUM_WAYS{1'b0}});
  wire [NUM_WAYS-1:0] report_fatal = report & d3_fatal;

  // FREE WAY AND PLRU VICTIM
  wire [NUM_WAYS-1:0] free_vec = ~valid_mask;
  wire any_free = |free_vec;
  reg [WAY_W-1:0] free_way;
  integer index;
  always @* begin
    free_way = {WAY_W{1'b0}};
    for (index = NUM_WAYS - 1; index >= 0; index = index - 1) begin
      if (free_vec[index]) free_way = index[WAY_W-1:0];
    end
  end

  wire [WAY_W-1:0] plru_way;
  wire plru_valid;
  wire [PLRU_W-1:0] plru_next;
  wire [WAY_W-1:0] way_select;

  mkh_plru #(
      .NUM_WAYS(NUM_WAYS)
  ) u_plru (
      .bits        (plru),
      .avail       (~busy),
      .touch_way   (way_select),
      .victim_way  (plru_way),
      .victim_valid(plru_valid),
      .touch_bits  (plru_next)
  );

  // FLUSH WAY, the lowest valid way that no transaction holds
  wire [NUM_WAYS-1:0] flush_vec = valid_mask & ~busy;
  wire flush_any = |flush_vec;
  wire flush_more = (|(flush_vec & (flush_vec - 1'b1))) | (|(valid_mask & busy));
  reg [WAY_W-1:0] flush_way;
  always @* begin
    flush_way = {WAY_W{1'b0}};
    for (index = NUM_WAYS - 1; index >= 0; index = index - 1) begin
      if (flush_vec[index]) flush_way = index[WAY_W-1:0];
    end
  end

  wire need_alloc = is_lookup & ~hit &
      (req_read_shared | req_read_unique | req_upgrade | req_atomic | req_write_stash);
  wire need_victim = need_alloc & ~any_free;
  assign way_select = hit ? hit_way : any_free ? free_way : plru_way;

  // VICTIM TRACKERS
  wire [NUM_VIC-1:0] vic_usable;
  wire [NUM_VIC-1:0] vic_match;
  genvar vic;
  generate
    for (vic = 0; vic < NUM_VIC; vic = vic + 1) begin : gen_vic
      assign vic_usable[vic] = vic_free[vic] &
          (~vic_resv_valid[vic] | (vic_resv_trk[vic*TRK_W+:TRK_W] == d3_trk)) &
          ~(d4_vc_valid & d4_vc_sel[vic]);
      assign vic_match[vic] = vic_live[vic] & (vic_line[vic*LINE_W+:LINE_W] == d3_line);
    end
  endgenerate
  wire [NUM_VIC-1:0] vic_pick = vic_usable & ~(vic_usable - 1'b1);
  reg [LINE_W-1:0] vc_line_reg;
  reg [STATE_W-1:0] vc_state_reg;
  reg [SHR_W-1:0] vc_shr_reg;
  wire victim_match = (|vic_match) | (d4_vc_valid & (vc_line_reg == d3_line));

  // HOME BUFFER REPLACEMENT
  // The line leaves through a victim tracker. A line that is no longer home owned,
  // is held, or finds no victim tracker stays, and the engine tries again.
  wire replace_ok = is_replace & hit & (hit_state == DIR_HOME) & ~busy[hit_way] & ~victim_match;
  wire replace_go = replace_ok & (|vic_usable);

  // BOUNCE
  // A lookup that would claim a way of a set whose queue another tracker heads is
  // bounced as if the set were full, and joins that queue.
  wire ahead_set_wait = d3_same_set_ahead & d4_valid & (d4_kind == DOP_LOOKUP) & d4_bounce &
      (d4_bounce_why != BNC_VICTIM_MATCH);
  wire set_held = d3_held | (ahead_set_wait & ~d3_own_wait);
  wire bounce_match = is_lookup & victim_match;
  wire bounce_busy = (need_victim & ~plru_valid) | (is_lookup & (hit | need_alloc) & set_held);
  wire bounce_no_victim = need_victim & ~(|vic_usable);
  // A replacement refused only for want of a victim tracker reports BNC_NO_VICTIM, and
  // one refused for its entry reports BNC_SET_BUSY.
  wire replace_held = is_replace & ~replace_ok;
  wire bounce = bounce_match | bounce_busy | bounce_no_victim | (is_replace & ~replace_go);
  wire [BNC_W-1:0] bounce_why = bounce_match ? BNC_VICTIM_MATCH :
                                (bounce_busy | replace_held) ? BNC_SET_BUSY : BNC_NO_VICTIM;

  // SHARER ENCODER
  reg enc_add;
  reg enc_remove;
  reg enc_owner;
  reg enc_clear;
  reg enc_home;
  wire [STATE_W-1:0] cur_state = hit ? hit_state : DIR_INV;
  wire [SHR_W-1:0] cur_shr = hit ? hit_shr : {SHR_W{1'b0}};
  wire [STATE_W-1:0] new_state;
  wire frees;
  wire [SHR_W-1:0] new_shr;
  wire member;
  wire [SHR_W-1:0] tgt_list;
  wire tgt_bcast;
  wire tgt_coarse;
  wire tgt_excl_valid;
  wire [PTR_W-1:0] tgt_excl;
  wire tgt_any;

  // A stash lookup carries its target in the agent field. The target is snooped like any
  // other holder, so the encoder sees no requester to leave out.
  wire stash_lookup = is_lookup & req_write_stash;
  wire enc_agent_valid = d3_agent_ca & ~stash_lookup;

  mkh_sharer_enc #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) u_enc (
      .op_add        (enc_add),
      .op_remove     (enc_remove),
      .op_owner      (enc_owner),
      .op_home       (enc_home),
      .op_clear      (enc_clear),
      .overflow_mode (cfg_overflow_mode),
      .state_in      (cur_state),
      .shr_in        (cur_shr),
      .agent_valid   (enc_agent_valid),
      .agent_ptr     (d3_agent[PTR_W-1:0]),
      .state_out     (new_state),
      .shr_out       (new_shr),
      .frees         (frees),
      .member        (member),
      .tgt_list      (tgt_list),
      .tgt_bcast     (tgt_bcast),
      .tgt_coarse    (tgt_coarse),
      .tgt_excl_valid(tgt_excl_valid),
      .tgt_excl      (tgt_excl),
      .tgt_any       (tgt_any)
  );

  // ACTION TABLE
  wire st_inv = (cur_state == DIR_INV);
  wire st_ptr = (cur_state == DIR_PTR);
  wire st_cnt = (cur_state == DIR_CNT);
  wire st_own = (cur_state == DIR_OWN);
  wire st_home = (cur_state == DIR_HOME);
  wire st_stash = (cur_state == DIR_STASH);
  wire st_coarse = (cur_state == DIR_COARSE);
  wire st_many = st_cnt | st_coarse;  // no membership, the count holds the sharers

  reg snoop;
  reg snoop_no_excl;
  reg mem_rd;
  reg mem_wr;
  reg [RPL_W-1:0] reply;
  reg [LST_W-1:0] grant;

  always @* begin
    enc_add = 1'b0;
    enc_remove = 1'b0;
    enc_owner = 1'b0;
    enc_clear = 1'b0;
    enc_home = 1'b0;
    snoop = 1'b0;
    snoop_no_excl = 1'b0;
    m_djob_opcode = SNP_INV;
    mem_rd = 1'b0;
    mem_wr = 1'b0;
    reply = RPL_NONE;
    grant = LST_I;
    if (is_lookup) begin
      if (req_read_shared) begin
        if (st_home) begin
          enc_owner = 1'b1;
          reply = RPL_RECALL;
          grant = LST_E;
        end else if (st_inv) begin
          enc_owner = 1'b1;
          mem_rd = 1'b1;
          reply = RPL_COMP_DATA;
          grant = LST_E;
        end else if (st_ptr | st_many) begin
          enc_add = 1'b1;
          mem_rd  = 1'b1;
          reply   = RPL_COMP_DATA;
          grant   = LST_S;
        end else if (st_own & ~member) begin
          enc_add = 1'b1;
          snoop = 1'b1;
          m_djob_opcode = SNP_FWD_SHARED;
          reply = RPL_FWD;
          grant = LST_S;
        end else begin
          mem_rd = 1'b1;
          reply  = RPL_COMP_DATA;
          grant  = LST_S;
        end
      end else if (req_read_unique | req_upgrade) begin
        grant = LST_E;
        if (st_home) begin
          enc_owner = 1'b1;
          reply = RPL_RECALL;
          grant = LST_M;
        end else if (st_inv) begin
          enc_owner = 1'b1;
          mem_rd = 1'b1;
          reply = RPL_COMP_DATA;
        end else if (st_ptr) begin
          enc_owner = 1'b1;
          snoop = tgt_any;
          if (req_upgrade & member) begin
            reply = RPL_COMP;
          end else begin
            mem_rd = 1'b1;
            reply  = RPL_COMP_DATA;
          end
        end else if (st_many) begin
          enc_owner = 1'b1;
          snoop = 1'b1;
          mem_rd = 1'b1;
          reply = RPL_COMP_DATA;
        end else if (st_own & ~member) begin
          enc_owner = 1'b1;
          snoop = 1'b1;
          m_djob_opcode = SNP_FWD_UNIQUE;
          reply = RPL_FWD;
        end else begin
          mem_rd = 1'b1;
          reply  = RPL_COMP_DATA;
        end
      end else if (req_write_back) begin
        if (st_own & member) begin
          enc_clear = 1'b1;
          mem_wr = 1'b1;
          reply = RPL_COMP_DBID;
        end else begin
          reply = RPL_COMP;
        end
      end else if (req_read_once) begin
        if (st_home) begin
          reply = RPL_RECALL;
        end else if (st_own & ~member) begin
          snoop = 1'b1;
          m_djob_opcode = SNP_FWD_ONCE;
          reply = RPL_FWD;
        end else begin
          mem_rd = 1'b1;
          reply  = RPL_COMP_DATA;
        end
      end else if (req_write_partial) begin
        mem_wr = ~st_home;
        reply  = st_home ? RPL_RECALL : RPL_COMP;
        if (st_ptr | st_many | st_own) begin
          enc_clear = 1'b1;
          snoop = tgt_any;
          snoop_no_excl = 1'b1;
          if (st_own) m_djob_opcode = SNP_INV_DATA;
        end
      end else if (req_write_stash) begin
        // The encoder writes the target as owner, and the new entry takes the offered
        // state instead. The tracker makes any memory access later, so none starts here.
        if (st_home) begin
          reply = RPL_RECALL;
        end else begin
          enc_owner = 1'b1;
          reply = RPL_COMP;
          snoop = tgt_any;
          snoop_no_excl = 1'b1;
          if (st_own) m_djob_opcode = SNP_INV_DATA;
        end
      end else if (req_atomic) begin
        if (st_home) begin
          reply = RPL_AMO_HIT;
        end else begin
          enc_home = 1'b1;
          reply = RPL_AMO_FILL;
          snoop = tgt_any;
          snoop_no_excl = 1'b1;
          if (st_own) begin
            m_djob_opcode = SNP_INV_DATA;
            mem_rd = ~tgt_any;
          end else begin
            mem_rd = 1'b1;
          end
        end
      end
    end else if (is_evict) begin
      // An offered entry has no sharer an Evict could still name.
      enc_remove = hit & ~victim_match & ~st_stash;
    end else if (is_remove) begin
      enc_remove = hit;
    end else if (is_clear) begin
      enc_clear = hit;
    end else if (is_flush) begin
      enc_clear = 1'b1;  // the written entry is all zeros, the line carries tag zero
    end else if (is_replace) begin
      enc_clear = replace_go;
    end else if (is_confirm) begin
      enc_owner = hit & st_stash;
    end else if (is_stash_free) begin
      enc_clear = hit & st_stash;
    end
  end

  // NEW ENTRY
  wire [ENTRY_W-1:0] new_entry;
  wire stash_offer = stash_lookup & ~st_home;
  assign new_entry[ENT_STATE_LSB+:STATE_W] = stash_offer ? DIR_STASH : new_state;
  assign new_entry[ENT_TAG_LSB+:TAG_W] = frees ? {TAG_W{1'b0}} : tag;
  assign new_entry[ENT_SHR_LSB+:SHR_W] = new_shr;

  wire live = d3_valid & ~bounce;
  wire have_way = hit | need_alloc;
  wire enc_any = enc_add | enc_remove | enc_owner | enc_clear | enc_home;
  wire flush_go = d3_valid & is_flush & flush_any & (|vic_usable);
  wire flush_again = flush_more | (flush_any & ~(|vic_usable));
  wire way_write = (live & have_way & enc_any & ~is_flush) | flush_go;
  wire claim = live & is_lookup & have_way;

  // VICTIM ENTRY
  wire victim_patched = ahead_write & (d4_way == way_select);
  wire [ENTRY_W-1:0] victim_entry = victim_patched ? d4_entry :
      d3_code_row[way_select*CODE_W+:ENTRY_W];
  wire [LINE_W-1:0] victim_line;
  assign victim_line[LINE_TAG_LSB+:TAG_W] = victim_entry[ENT_TAG_LSB+:TAG_W];
  assign victim_line[LINE_SET_LSB+:SET_W] = set;
  assign victim_line[LINE_SLICE_LSB+:SLICE_W] = d3_line[LINE_SLICE_LSB+:SLICE_W];

  // FLUSH VICTIM
  // Kept apart from the replacement victim up to the D4 registers and chosen there by the
  // op kind, which is known early. The D4 victim line then leaves from a register, because
  // it fans out to every tracker and home buffer line.
  wire flush_patched = ahead_write & (d4_way == flush_way);
  wire [ENTRY_W-1:0] flush_entry = flush_patched ? d4_entry :
      d3_code_row[flush_way*CODE_W+:ENTRY_W];
  wire [LINE_W-1:0] flush_line;
  assign flush_line[LINE_TAG_LSB+:TAG_W] = flush_entry[ENT_TAG_LSB+:TAG_W];
  assign flush_line[LINE_SET_LSB+:SET_W] = set;
  assign flush_line[LINE_SLICE_LSB+:SLICE_W] = d3_line[LINE_SLICE_LSB+:SLICE_W];

  // ECC REPORT SELECT, fatal ways first
  wire [NUM_WAYS-1:0] report_pick = (|report_fatal) ? report_fatal : report;
  reg [WAY_W-1:0] report_way;
  always @* begin
    report_way = {WAY_W{1'b0}};
    for (index = NUM_WAYS - 1; index >= 0; index = index - 1) begin
      if (report_pick[index]) report_way = index[WAY_W-1:0];
    end
  end

  // SNOOP JOB AND MEMORY READ
  // The encoder leaves a counted entry's list empty and puts a coarse entry's groups there.
  assign m_djob_valid = live & snoop;
  assign m_djob_trk   = d3_trk;
  wire job_forward;

  assign m_djob_line = d3_line;
  assign m_djob_mode = tgt_bcast ? SJOB_BCAST : tgt_coarse ? SJOB_COARSE : SJOB_LIST;
  assign m_djob_list = tgt_list;
  assign m_djob_excl_valid = tgt_excl_valid & ~snoop_no_excl;
  assign m_djob_excl = m_djob_excl_valid ? {{(AGENT_W - PTR_W) {1'b0}}, tgt_excl} : {AGENT_W{1'b0}};
  assign job_forward = (m_djob_opcode == SNP_FWD_SHARED) || (m_djob_opcode == SNP_FWD_UNIQUE) ||
      (m_djob_opcode == SNP_FWD_ONCE);
  assign m_djob_fwd_id = job_forward ? d3_agent : {AGENT_W{1'b0}};
  assign m_djob_fwd_txn = job_forward ? d3_txn : {TXN_W{1'b0}};

  assign m_mrd_valid = live & mem_rd;
  assign m_mrd_trk = d3_trk;
  assign m_mrd_line = d3_line;

  // D4 REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      d4_valid <= 1'b0;
      d4_way_write <= 1'b0;
      d4_claim <= 1'b0;
      d4_plru_touch <= 1'b0;
      d4_fix <= {NUM_WAYS{1'b0}};
      d4_vc_valid <= 1'b0;
      d4_ecc_valid <= 1'b0;
    end else begin
      d4_valid <= d3_valid;
      d4_way_write <= way_write;
      d4_claim <= claim;
      d4_plru_touch <= claim;
      d4_fix <= (live & ~is_init) ? fix : {NUM_WAYS{1'b0}};
      d4_vc_valid <= (live & (need_victim | replace_go)) | flush_go;
      d4_ecc_valid <= live & ~is_init & (|report);
    end
  end

  always @(posedge clk) begin
    d4_kind <= d3_kind;
    d4_trk <= d3_trk;
    d4_set <= set;
    d4_agent <= d3_agent;
    d4_txn <= d3_txn;
    d4_bounce <= bounce;
    d4_bounce_why <= bounce_why;
    d4_reply <= live ? reply : RPL_NONE;
    d4_grant <= live ? grant : LST_I;
    d4_snoop <= m_djob_valid;
    d4_mem_rd <= m_mrd_valid;
    d4_mem_wr <= live & mem_wr;
    d4_way_valid <= live & (claim | ((is_remove | is_clear) & hit) |
        ((is_confirm | is_stash_free) & hit & st_stash));
    d4_way <= is_flush ? flush_way : way_select;
    d4_entry <= new_entry;
    d4_plru <= plru_next;
    d4_code_row <= d3_code_row;
    d4_vc_sel <= vic_pick;
    vc_line_reg <= is_flush ? flush_line : victim_line;
    vc_state_reg <= is_flush ? flush_entry[ENT_STATE_LSB+:STATE_W] :
        victim_entry[ENT_STATE_LSB+:STATE_W];
    vc_shr_reg <= is_flush ? flush_entry[ENT_SHR_LSB+:SHR_W] : victim_entry[ENT_SHR_LSB+:SHR_W];
    d4_ecc_fatal <= |report_fatal;
    d4_ecc_way <= report_way;
    d4_ecc_syndrome <= d3_syndrome[report_way*ECC_W+:ECC_W];
    d4_flush_again <= flush_again;
  end

  assign d4_vc_line  = vc_line_reg;
  assign d4_vc_state = vc_state_reg;
  assign d4_vc_shr   = vc_shr_reg;

endmodule
