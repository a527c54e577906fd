module mkh_dir_sva #(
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
    init_done,
    s_top_valid,
    s_top_ready,
    s_top_kind,
    s_top_trk,
    s_top_opcode,
    s_top_line,
    s_top_agent,
    s_top_txn,
    s_aop_valid,
    s_aop_ready,
    s_aop_kind,
    s_aop_trk,
    s_aop_opcode,
    s_aop_line,
    s_aop_agent,
    s_aop_txn,
    s_eop_valid,
    s_eop_ready,
    vic_free,
    m_djob_valid,
    m_djob_mode,
    m_djob_list,
    m_djob_excl_valid,
    m_mrd_valid,
    res_valid,
    res_kind,
    res_bounce,
    res_snoop,
    res_mem_rd,
    res_mem_wr,
    res_way_valid,
    vc_valid,
    vc_sel,
    vc_state,
    vc_shr,
    m_ecomp_valid,
    ecc_valid,
    ecc_fatal,
    fatal_now,
    ecc_syndrome,
    ram_wr_en,
    d2_read,
    hit_vec,
    d3_valid,
    d4_valid,
    victim_taken,
    victim_busy,
    way_write,
    have_way,
    d3_kind,
    d3_opcode,
    d3_agent,
    live,
    hit,
    hit_state,
    hit_shr,
    new_entry,
    d3_code_row,
    ahead_written,
    d4_entry,
    ways_busy
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire s_top_valid;
  input wire s_top_ready;
  input wire [DOP_W-1:0] s_top_kind;
  input wire [TRK_W-1:0] s_top_trk;
  input wire [REQ_OP_W-1:0] s_top_opcode;
  input wire [LINE_W-1:0] s_top_line;
  input wire [AGENT_W-1:0] s_top_agent;
  input wire [TXN_W-1:0] s_top_txn;
  input wire s_aop_valid;
  input wire s_aop_ready;
  input wire [DOP_W-1:0] s_aop_kind;
  input wire [TRK_W-1:0] s_aop_trk;
  input wire [REQ_OP_W-1:0] s_aop_opcode;
  input wire [LINE_W-1:0] s_aop_line;
  input wire [AGENT_W-1:0] s_aop_agent;
  input wire [TXN_W-1:0] s_aop_txn;
  input wire s_eop_valid;  // home buffer replacements
  input wire s_eop_ready;
  input wire [NUM_VIC-1:0] vic_free;
  input wire m_djob_valid;
  input wire [SJOB_MODE_W-1:0] m_djob_mode;
  input wire m_djob_excl_valid;
  input wire [SHR_W-1:0] m_djob_list;
  input wire m_mrd_valid;
  input wire res_valid;
  input wire [DOP_W-1:0] res_kind;
  input wire res_bounce;
  input wire res_snoop;
  input wire res_mem_rd;
  input wire res_mem_wr;
  input wire res_way_valid;
  input wire vc_valid;
  input wire [NUM_VIC-1:0] vc_sel;
  input wire [STATE_W-1:0] vc_state;
  input wire [SHR_W-1:0] vc_shr;
  input wire m_ecomp_valid;
  input wire ecc_valid;
  input wire ecc_fatal;
  input wire fatal_now;  // the op in D3 finds an uncorrectable way
  input wire [ECC_W-1:0] ecc_syndrome;
  input wire ram_wr_en;
  input wire d2_read;
  input wire [NUM_WAYS-1:0] hit_vec;
  input wire d3_valid;
  input wire d4_valid;
  input wire victim_taken;
  input wire victim_busy;
  input wire way_write;
  input wire have_way;
  input wire [DOP_W-1:0] d3_kind;
  input wire [REQ_OP_W-1:0] d3_opcode;
  input wire [AGENT_W-1:0] d3_agent;
  input wire live;  // the op in D3 is not bounced
  input wire hit;  // D3 entry after the patch from D4
  input wire [STATE_W-1:0] hit_state;
  input wire [SHR_W-1:0] hit_shr;
  input wire [ENTRY_W-1:0] new_entry;
  input wire [NUM_WAYS*CODE_W-1:0] d3_code_row;
  input wire [NUM_WAYS-1:0] ahead_written;  // ways the op in D4 writes on this set
  input wire [ENTRY_W-1:0] d4_entry;
  input wire [NUM_WAYS-1:0] ways_busy;

  // ELABORATION CHECKS OF THE ENTRY WIDTHS
  generate
    if (ENTRY_W != STATE_W + TAG_W + ((NUM_PTRS * (PTR_W + 1) > CNT_W + 2) ?
        NUM_PTRS * (PTR_W + 1) : CNT_W + 2)) begin : gen_bad_entry
      $error("entry width %0d does not match its fields", ENTRY_W);
    end
    if ((1 << GROUP_LOG) != NUM_GROUPS || NUM_GROUPS < 2 || NUM_GROUPS > SHR_W - CNT_W ||
        (2 * NUM_GROUPS <= SHR_W - CNT_W && NUM_GROUPS < (1 << PTR_W)) ||
        GROUP_SHIFT + GROUP_LOG != PTR_W || GROUPS_USED > NUM_GROUPS ||
        (GROUPS_USED - 1) * GROUP_SIZE >= NUM_CA) begin : gen_bad_groups
      $error("coarse groups %0d of %0d agents do not fit the sharer field", NUM_GROUPS, GROUP_SIZE);
    end
    if ((1 << ECC_R) < ENTRY_W + ECC_R + 1 || (1 << (ECC_R - 1)) >= ENTRY_W + ECC_R) begin : gen_bad_ecc
      $error("check width %0d is not the least Hamming width for %0d bits", ECC_R, ENTRY_W);
    end
    if (CODE_W != ENTRY_W + ECC_W || ROW_W != NUM_WAYS * CODE_W + NUM_WAYS - 1) begin : gen_bad_row
      $error("code or row width does not add up");
    end
    if ((NUM_WAYS & (NUM_WAYS - 1)) != 0 || (NUM_SETS & (NUM_SETS - 1)) != 0) begin : gen_bad_pow2
      $error("ways and sets must be powers of two");
    end
    if (CNT_W > SHR_W) begin : gen_bad_count
      $error("sharer field cannot hold the count");
    end
    if (NUM_CA == 64 && NUM_PTRS == 4 && NUM_SETS == 4096 && NUM_WAYS == 16 &&
        (ENTRY_W != 57 || ECC_W != 7 || CODE_W != 64 || ROW_W != 1039 || NUM_GROUPS != 16 ||
         GROUP_SHIFT != 2)) begin : gen_bad_default
      $error("default widths wrong");
    end
    if (NUM_CA == 64 && NUM_PTRS == 4 && NUM_SETS == 512 && NUM_WAYS == 16 &&
        (ENTRY_W != 60 || ECC_W != 8 || CODE_W != 68 || ROW_W != 1103)) begin : gen_bad_pnr
      $error("layout widths wrong");
    end
    if (NUM_CA == 8 && NUM_PTRS == 1 && NUM_SETS == 64 && NUM_WAYS == 4 &&
        (ENTRY_W != 41 || ECC_W != 7 || CODE_W != 48 || ROW_W != 195 || NUM_GROUPS != 2 ||
         GROUP_SHIFT != 2)) begin : gen_bad_min
      $error("minimum widths wrong");
    end
    if (NUM_CA == 256 && NUM_PTRS == 8 && NUM_SETS == 4096 && NUM_WAYS == 16 &&
        (ENTRY_W != 101 || ECC_W != 8 || CODE_W != 109 || ROW_W != 1759 || NUM_GROUPS != 32 ||
         GROUP_SHIFT != 3)) begin : gen_bad_max
      $error("maximum widths wrong");
    end
  endgenerate

  wire top_fire = s_top_valid && s_top_ready;
  wire aop_fire = s_aop_valid && s_aop_ready;
  wire evict_fire = (top_fire && s_top_kind == DOP_EVICT) || (aop_fire && s_aop_kind == DOP_EVICT);
  wire eop_fire = s_eop_valid && s_eop_ready;
  wire result_fire = (top_fire && (s_top_kind == DOP_LOOKUP || s_top_kind == DOP_REMOVE ||
      s_top_kind == DOP_CLEAR || s_top_kind == DOP_STASH_CONFIRM ||
      s_top_kind == DOP_STASH_FREE)) || (aop_fire && (s_aop_kind == DOP_LOOKUP ||
      s_aop_kind == DOP_REMOVE || s_aop_kind == DOP_CLEAR)) || eop_fire;
  wire stash_pass_fire = (top_fire && (s_top_kind == DOP_STASH_CONFIRM ||
      s_top_kind == DOP_STASH_FREE)) || (aop_fire && (s_aop_kind == DOP_STASH_CONFIRM ||
      s_aop_kind == DOP_STASH_FREE));

  // D3 VIEW OF STASH OPS
  wire d3_confirm = d3_valid && d3_kind == DOP_STASH_CONFIRM;
  wire d3_stash_free = d3_valid && d3_kind == DOP_STASH_FREE;
  wire d3_stash_lookup = d3_valid && d3_kind == DOP_LOOKUP && d3_opcode == REQ_WRITE_STASH;
  wire d3_offered = hit && hit_state == DIR_STASH;
  wire [STATE_W-1:0] new_state = new_entry[ENT_STATE_LSB+:STATE_W];
  wire [SHR_W-1:0] new_shr = new_entry[ENT_SHR_LSB+:SHR_W];
  wire [SLOT_W-1:0] agent_slot = {1'b1, d3_agent[PTR_W-1:0]};

  // COARSE VIEWS
  localparam [NUM_GROUPS-1:0] GROUPS_LIVE = (NUM_GROUPS)'((64'd1 << GROUPS_USED) - 1);
  wire [CNT_W-1:0] new_count = new_shr[CNT_W-1:0];
  wire [NUM_GROUPS-1:0] new_groups = new_shr[SHR_GROUP_LSB+:NUM_GROUPS];
  wire [SHR_W-1:0] new_above_groups = new_shr >> (SHR_GROUP_LSB + NUM_GROUPS);
  wire [CNT_W-1:0] vc_count = vc_shr[CNT_W-1:0];
  wire [NUM_GROUPS-1:0] vc_groups = vc_shr[SHR_GROUP_LSB+:NUM_GROUPS];
  wire [SHR_W-1:0] job_above_groups = m_djob_list >> NUM_GROUPS;
  // Only a caching agent's own ReadUnique or Upgrade leaves its requester out of a
  // broadcast or coarse job.
  wire job_excl_due = d3_kind == DOP_LOOKUP && (d3_opcode == REQ_READ_UNIQUE ||
      d3_opcode == REQ_UPGRADE) && int'(d3_agent) < NUM_CA;
  wire [NUM_WAYS-1:0] ways_offered;
  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : gen_offered
      assign ways_offered[way] = (ahead_written[way] ? d4_entry[ENT_STATE_LSB+:STATE_W] :
          d3_code_row[way*CODE_W+ENT_STATE_LSB+:STATE_W]) == DIR_STASH;
    end
  endgenerate

  // SOURCE HANDSHAKES
  a_top_hold :
  assert property (@(posedge clk) disable iff (rst) s_top_valid && !s_top_ready |=> s_top_valid &&
      $stable(
      {s_top_kind, s_top_trk, s_top_opcode, s_top_line, s_top_agent, s_top_txn}
  ));

  a_aop_hold :
  assert property (@(posedge clk) disable iff (rst) s_aop_valid && !s_aop_ready |=> s_aop_valid &&
      $stable(
      {s_aop_kind, s_aop_trk, s_aop_opcode, s_aop_line, s_aop_agent, s_aop_txn}
  ));

  a_one_op :
  assert property (@(posedge clk) disable iff (rst) !(top_fire && aop_fire));

  a_top_first :
  assert property (@(posedge clk) disable iff (rst) s_top_valid |-> !s_aop_ready);

  a_no_external_init :
  assert property (@(posedge clk) disable iff (rst) !(top_fire && s_top_kind == DOP_INIT) &&
      !(aop_fire && s_aop_kind == DOP_INIT));

  // INIT SWEEP
  a_closed_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_top_ready && !s_aop_ready);

  a_init_stays :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done);

  a_reset_closed :
  assert property (@(posedge clk) rst |=> !init_done);

  // PIPELINE
  a_d4_follows :
  assert property (@(posedge clk) disable iff (rst) d4_valid |-> $past(d3_valid));

  a_single_hit :
  assert property (@(posedge clk) disable iff (rst) d2_read |-> $onehot0(hit_vec));

  a_write_needs_way :
  assert property (@(posedge clk) disable iff (rst) way_write |-> have_way);

  a_victim_not_busy :
  assert property (@(posedge clk) disable iff (rst) victim_taken |-> !victim_busy);

  // RESULTS
  a_result_latency :
  assert property (@(posedge clk) disable iff (rst) result_fire |-> ##4 res_valid);

  a_result_source :
  assert property (@(posedge clk) disable iff (rst) res_valid |-> $past(result_fire, 4));

  // Every Evict gets exactly one Comp, four cycles after issue.
  a_evict_comp :
  assert property (@(posedge clk) disable iff (rst) evict_fire |-> ##4 m_ecomp_valid);

  a_evict_comp_source :
  assert property (@(posedge clk) disable iff (rst) m_ecomp_valid |-> $past(evict_fire, 4));

  a_bounce_quiet :
  assert property (@(posedge clk) disable iff (rst) res_valid && res_bounce |-> !res_snoop &&
      !res_mem_rd && !res_mem_wr && !res_way_valid && !vc_valid && !ram_wr_en);

  a_bounce_lookup_only :
  assert property (@(posedge clk) disable iff (rst)
      res_valid && res_bounce |-> res_kind == DOP_LOOKUP || res_kind == DOP_REPLACE);

  a_job_lookup_only :
  assert property (@(posedge clk) disable iff (rst) m_djob_valid || m_mrd_valid |=> res_valid &&
      res_kind == DOP_LOOKUP);

  a_job_has_target :
  assert property (@(posedge clk) disable iff (rst) m_djob_valid &&
      (m_djob_mode == SJOB_LIST || m_djob_mode == SJOB_COARSE) |-> m_djob_list != {SHR_W{1'b0}});

  a_job_mode_known :
  assert property (@(posedge clk) disable iff (rst) m_djob_valid |-> m_djob_mode == SJOB_LIST ||
      m_djob_mode == SJOB_BCAST || m_djob_mode == SJOB_COARSE);

  // COARSE ENTRIES AND JOBS
  a_coarse_written :
  assert property (@(posedge clk) disable iff (rst) way_write && new_state == DIR_COARSE |->
      new_count != 0 && int'(new_count) <= NUM_CA && new_groups != 0 &&
      (new_groups & ~GROUPS_LIVE) == 0 && new_above_groups == 0);

  a_coarse_job_width :
  assert property (@(posedge clk) disable iff (rst) m_djob_valid && m_djob_mode == SJOB_COARSE |->
      job_above_groups == 0 && (m_djob_list[NUM_GROUPS-1:0] & ~GROUPS_LIVE) == 0);

  a_coarse_job_entry :
  assert property (@(posedge clk) disable iff (rst) m_djob_valid && m_djob_mode == SJOB_COARSE |->
      hit && hit_state == DIR_COARSE &&
      m_djob_list[NUM_GROUPS-1:0] == hit_shr[SHR_GROUP_LSB+:NUM_GROUPS]);

  a_many_job_exclusion :
  assert property (@(posedge clk) disable iff (rst) m_djob_valid &&
      (m_djob_mode == SJOB_BCAST || m_djob_mode == SJOB_COARSE) |-> m_djob_excl_valid == job_excl_due);

  a_coarse_victim :
  assert property (@(posedge clk) disable iff (rst) vc_valid && vc_state == DIR_COARSE |->
      vc_count != 0 && int'(vc_count) <= NUM_CA && vc_groups != 0 && (vc_groups & ~GROUPS_LIVE) == 0);

  a_job_reported :
  assert property (@(posedge clk) disable iff (rst) m_djob_valid |=> res_snoop);

  a_read_reported :
  assert property (@(posedge clk) disable iff (rst) m_mrd_valid |=> res_mem_rd);

  // VICTIMS
  a_victim_one_tracker :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> $onehot0(
      vc_sel
  ) && vc_sel != {NUM_VIC{1'b0}});

  a_victim_was_free :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> ($past(
      vic_free
  ) & vc_sel) != {NUM_VIC{1'b0}});

  a_victim_valid_entry :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> vc_state != DIR_INV);

  a_victim_two_apart :
  assert property (@(posedge clk) disable iff (rst) vc_valid |=> !vc_valid || vc_sel != $past(
      vc_sel
  ));

  // STASH OFFERS
  // The stash tracker holds its line from the lookup to its confirm or free pass, so no
  // other op of the line reaches an offered entry, and its way stays busy throughout.
  a_stash_pass_source :
  assert property (@(posedge clk) disable iff (rst) stash_pass_fire |-> top_fire);

  // A pass finds no entry only when an uncorrectable error has lost it.
  reg fatal_seen_reg;
  always @(posedge clk) begin
    if (rst) fatal_seen_reg <= 1'b0;
    else if (ecc_valid && ecc_fatal) fatal_seen_reg <= 1'b1;
  end

  a_stash_pass_on_offer :
  assert property (@(posedge clk) disable iff (rst) d3_confirm || d3_stash_free |-> d3_offered ||
      !hit && (fatal_seen_reg || fatal_now));

  a_stash_confirm_target :
  assert property (@(posedge clk) disable iff (rst) d3_confirm && d3_offered |->
      hit_shr[SLOT_W-1:0] == agent_slot);

  a_stash_confirm_owner :
  assert property (@(posedge clk) disable iff (rst) d3_confirm && d3_offered |-> way_write &&
      new_state == DIR_OWN && new_shr == hit_shr);

  a_stash_free_invalid :
  assert property (@(posedge clk) disable iff (rst) d3_stash_free && d3_offered |-> way_write &&
      new_state == DIR_INV && new_entry == {ENTRY_W{1'b0}});

  a_stash_pass_quiet :
  assert property (@(posedge clk) disable iff (rst) d3_confirm || d3_stash_free |-> live &&
      !m_djob_valid && !m_mrd_valid ##1 res_valid && !res_bounce && !res_snoop && !res_mem_rd &&
      !res_mem_wr && !vc_valid);

  a_stash_pass_found :
  assert property (@(posedge clk) disable iff (rst) d3_confirm || d3_stash_free |=>
      res_way_valid == $past(
      d3_offered
  ));

  a_stash_offer_written :
  assert property (@(posedge clk) disable iff (rst) d3_stash_lookup && live && !(hit &&
      hit_state == DIR_HOME) |-> way_write && new_state == DIR_STASH &&
      new_shr == {{(SHR_W - SLOT_W) {1'b0}}, agent_slot});

  a_stash_no_memory :
  assert property (@(posedge clk) disable iff (rst) d3_stash_lookup |-> !m_mrd_valid ##1
      !res_mem_rd && !res_mem_wr);

  a_stash_no_exclusion :
  assert property (@(posedge clk) disable iff (rst) d3_stash_lookup && m_djob_valid |->
      !m_djob_excl_valid);

  a_offer_not_looked_up :
  assert property (@(posedge clk) disable iff (rst) d3_valid && (d3_kind == DOP_LOOKUP ||
      d3_kind == DOP_REMOVE || d3_kind == DOP_CLEAR || d3_kind == DOP_REPLACE) |-> !d3_offered);

  a_offer_evict_quiet :
  assert property (@(posedge clk) disable iff (rst) d3_valid && d3_kind == DOP_EVICT &&
      d3_offered |-> !way_write);

  a_offer_busy :
  assert property (@(posedge clk) disable iff (rst) d3_valid && d3_kind != DOP_INIT |->
      (ways_offered & ~ways_busy) == {NUM_WAYS{1'b0}});

  a_victim_not_offered :
  assert property (@(posedge clk) disable iff (rst) vc_valid |-> vc_state != DIR_STASH);

  // ECC
  a_ecc_syndrome :
  assert property (@(posedge clk) disable iff (rst) ecc_valid |-> ecc_syndrome != {ECC_W{1'b0}});

endmodule

bind mkh_dir mkh_dir_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_dir_sva (
    .clk              (clk),
    .rst              (rst),
    .init_done        (init_done),
    .s_top_valid      (s_top_valid),
    .s_top_ready      (s_top_ready),
    .s_top_kind       (s_top_kind),
    .s_top_trk        (s_top_trk),
    .s_top_opcode     (s_top_opcode),
    .s_top_line       (s_top_line),
    .s_top_agent      (s_top_agent),
    .s_top_txn        (s_top_txn),
    .s_aop_valid      (s_aop_valid),
    .s_aop_ready      (s_aop_ready),
    .s_aop_kind       (s_aop_kind),
    .s_aop_trk        (s_aop_trk),
    .s_aop_opcode     (s_aop_opcode),
    .s_aop_line       (s_aop_line),
    .s_aop_agent      (s_aop_agent),
    .s_aop_txn        (s_aop_txn),
    .s_eop_valid      (s_eop_valid),
    .s_eop_ready      (s_eop_ready),
    .vic_free         (vic_free),
    .m_djob_valid     (m_djob_valid),
    .m_djob_mode      (m_djob_mode),
    .m_djob_list      (m_djob_list),
    .m_djob_excl_valid(m_djob_excl_valid),
    .m_mrd_valid      (m_mrd_valid),
    .res_valid        (res_valid),
    .res_kind         (res_kind),
    .res_bounce       (res_bounce),
    .res_snoop        (res_snoop),
    .res_mem_rd       (res_mem_rd),
    .res_mem_wr       (res_mem_wr),
    .res_way_valid    (res_way_valid),
    .vc_valid         (vc_valid),
    .vc_sel           (vc_sel),
    .vc_state         (vc_state),
    .vc_shr           (vc_shr),
    .m_ecomp_valid    (m_ecomp_valid),
    .ecc_valid        (ecc_valid),
    .ecc_fatal        (ecc_fatal),
    .fatal_now        (|u_resolve.report_fatal),
    .ecc_syndrome     (ecc_syndrome),
    .ram_wr_en        (ram_wr_en),
    .d2_read          (d2_read_reg),
    .hit_vec          (u_match.hit_vec),
    .d3_valid         (d3_valid),
    .d4_valid         (d4_valid),
    .victim_taken     (u_resolve.live & u_resolve.need_victim),
    .victim_busy      (u_resolve.busy[u_resolve.way_select]),
    .way_write        (u_resolve.way_write),
    .have_way         (u_resolve.have_way | u_resolve.flush_go),
    .d3_kind          (d3_kind),
    .d3_opcode        (d3_opcode),
    .d3_agent         (d3_agent),
    .live             (u_resolve.live),
    .hit              (u_resolve.hit),
    .hit_state        (u_resolve.hit_state),
    .hit_shr          (u_resolve.hit_shr),
    .new_entry        (u_resolve.new_entry),
    .d3_code_row      (u_resolve.d3_code_row),
    .ahead_written    (u_resolve.ahead_written),
    .d4_entry         (u_resolve.d4_entry),
    .ways_busy        (u_resolve.busy)
);
