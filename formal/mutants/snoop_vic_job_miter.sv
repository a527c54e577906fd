module snoop_vic_job_miter #(
    parameter NUM_CA   = 8,
    parameter NUM_IO   = 1,
    parameter NUM_PTRS = 2,
    parameter NUM_TRK  = 16,
    parameter NUM_SETS = 64,
    parameter NUM_WAYS = 4,
    parameter MAX_RD   = 14
) (
    clk,
    rst,
    s_djob_valid,
    s_djob_trk,
    s_djob_opcode,
    s_djob_line,
    s_djob_mode,
    s_djob_list,
    s_djob_excl_valid,
    s_djob_excl,
    s_djob_fwd_id,
    s_djob_fwd_txn,
    s_tjob_valid,
    s_tjob_trk,
    s_tjob_opcode,
    s_tjob_line,
    s_tjob_mode,
    s_tjob_list,
    s_tjob_excl_valid,
    s_tjob_excl,
    s_tjob_fwd_id,
    s_tjob_fwd_txn,
    m_snpo_ready,
    s_rspi_valid,
    s_rspi_opcode,
    s_rspi_src,
    s_rspi_htxn,
    s_rspi_state,
    s_rspi_fwd,
    s_rspi_evicting,
    s_dati_valid,
    s_dati_opcode,
    s_dati_htxn,
    s_dati_beat,
    s_dati_state,
    s_dati_fwd,
    s_dati_evicting
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_djob_valid;
  input wire [TRK_W-1:0] s_djob_trk;
  input wire [SNP_OP_W-1:0] s_djob_opcode;
  input wire [LINE_W-1:0] s_djob_line;
  input wire [SJOB_MODE_W-1:0] s_djob_mode;
  input wire [SHR_W-1:0] s_djob_list;
  input wire s_djob_excl_valid;
  input wire [AGENT_W-1:0] s_djob_excl;
  input wire [AGENT_W-1:0] s_djob_fwd_id;
  input wire [TXN_W-1:0] s_djob_fwd_txn;
  input wire s_tjob_valid;
  input wire [TRK_W-1:0] s_tjob_trk;
  input wire [SNP_OP_W-1:0] s_tjob_opcode;
  input wire [LINE_W-1:0] s_tjob_line;
  input wire [SJOB_MODE_W-1:0] s_tjob_mode;
  input wire [SHR_W-1:0] s_tjob_list;
  input wire s_tjob_excl_valid;
  input wire [AGENT_W-1:0] s_tjob_excl;
  input wire [AGENT_W-1:0] s_tjob_fwd_id;
  input wire [TXN_W-1:0] s_tjob_fwd_txn;
  input wire m_snpo_ready;
  input wire s_rspi_valid;
  input wire [RSPI_OP_W-1:0] s_rspi_opcode;
  input wire [AGENT_W-1:0] s_rspi_src;
  input wire [TRK_W-1:0] s_rspi_htxn;
  input wire [LST_W-1:0] s_rspi_state;
  input wire s_rspi_fwd;
  input wire s_rspi_evicting;
  input wire s_dati_valid;
  input wire [DATI_OP_W-1:0] s_dati_opcode;
  input wire [TRK_W-1:0] s_dati_htxn;
  input wire s_dati_beat;
  input wire [LST_W-1:0] s_dati_state;
  input wire s_dati_fwd;
  input wire s_dati_evicting;

  // COPIES
  wire s_tjob_ready_orig;
  wire s_tjob_ready_mut;
  wire m_snpo_valid_orig;
  wire m_snpo_valid_mut;
  wire [SNP_OP_W-1:0] m_snpo_opcode_orig;
  wire [SNP_OP_W-1:0] m_snpo_opcode_mut;
  wire [AGENT_W-1:0] m_snpo_tgt_orig;
  wire [AGENT_W-1:0] m_snpo_tgt_mut;
  wire [TRK_W-1:0] m_snpo_htxn_orig;
  wire [TRK_W-1:0] m_snpo_htxn_mut;
  wire [LINE_W-1:0] m_snpo_line_orig;
  wire [LINE_W-1:0] m_snpo_line_mut;
  wire [AGENT_W-1:0] m_snpo_fwd_id_orig;
  wire [AGENT_W-1:0] m_snpo_fwd_id_mut;
  wire [TXN_W-1:0] m_snpo_fwd_txn_orig;
  wire [TXN_W-1:0] m_snpo_fwd_txn_mut;
  wire [NUM_TRK-1:0] snp_done_orig;
  wire [NUM_TRK-1:0] snp_done_mut;
  wire [NUM_TRK*SUM_W-1:0] snp_sum_orig;
  wire [NUM_TRK*SUM_W-1:0] snp_sum_mut;

  mkh_snoop_eng #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) orig (
      .*,
      .s_tjob_ready  (s_tjob_ready_orig),
      .m_snpo_valid  (m_snpo_valid_orig),
      .m_snpo_opcode (m_snpo_opcode_orig),
      .m_snpo_tgt    (m_snpo_tgt_orig),
      .m_snpo_htxn   (m_snpo_htxn_orig),
      .m_snpo_line   (m_snpo_line_orig),
      .m_snpo_fwd_id (m_snpo_fwd_id_orig),
      .m_snpo_fwd_txn(m_snpo_fwd_txn_orig),
      .snp_done      (snp_done_orig),
      .snp_sum       (snp_sum_orig)
  );

  `MUTANT #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) mut (
      .*,
      .s_tjob_ready  (s_tjob_ready_mut),
      .m_snpo_valid  (m_snpo_valid_mut),
      .m_snpo_opcode (m_snpo_opcode_mut),
      .m_snpo_tgt    (m_snpo_tgt_mut),
      .m_snpo_htxn   (m_snpo_htxn_mut),
      .m_snpo_line   (m_snpo_line_mut),
      .m_snpo_fwd_id (m_snpo_fwd_id_mut),
      .m_snpo_fwd_txn(m_snpo_fwd_txn_mut),
      .snp_done      (snp_done_mut),
      .snp_sum       (snp_sum_mut)
  );

  // RESET AND POWER-UP
  // Both copies power up in the same state, which is then reset in the first
  // cycle.
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) begin
      assume (rst);
      assume (orig.tjob_ready_reg == mut.tjob_ready_reg);
      assume (orig.hold_valid_reg == mut.hold_valid_reg);
      assume (orig.issue_valid_reg == mut.issue_valid_reg);
      assume (orig.dload_valid_reg == mut.dload_valid_reg);
      assume (orig.u_turn.mask_reg == mut.u_turn.mask_reg);
      assume (orig.g_group[0].sel_valid_reg == mut.g_group[0].sel_valid_reg);
      assume (orig.g_group[0].sel_reg == mut.g_group[0].sel_reg);
      assume (orig.g_group[1].sel_valid_reg == mut.g_group[1].sel_valid_reg);
      assume (orig.g_group[1].sel_reg == mut.g_group[1].sel_reg);
      assume (orig.hold_opcode_reg == mut.hold_opcode_reg);
      assume (orig.hold_tgt_reg == mut.hold_tgt_reg);
      assume (orig.hold_htxn_reg == mut.hold_htxn_reg);
      assume (orig.hold_line_reg == mut.hold_line_reg);
      assume (orig.hold_fwd_id_reg == mut.hold_fwd_id_reg);
      assume (orig.hold_fwd_txn_reg == mut.hold_fwd_txn_reg);
      assume (orig.issue_trk_reg == mut.issue_trk_reg);
      assume (orig.issue_list_reg == mut.issue_list_reg);
      assume (orig.issue_slot_reg == mut.issue_slot_reg);
      assume (orig.issue_agent_reg == mut.issue_agent_reg);
      assume (orig.issue_req_tjob_reg == mut.issue_req_tjob_reg);
      assume (orig.issue_new_reg == mut.issue_new_reg);
      assume (orig.issue_coarse_reg == mut.issue_coarse_reg);
      assume (orig.vic_job_reg[0] == mut.vic_job_reg[0]);
      assume (orig.vic_job_reg[1] == mut.vic_job_reg[1]);
      assume (orig.dload_trk_reg == mut.dload_trk_reg);
      assume (orig.dload_coarse_reg == mut.dload_coarse_reg);
      assume (orig.dload_groups_reg == mut.dload_groups_reg);
      assume (orig.dload_skip_reg == mut.dload_skip_reg);
      assume (orig.dload_excl_reg == mut.dload_excl_reg);
    end
  end

  genvar tracker;
  generate
    for (tracker = 0; tracker < NUM_TRK; tracker = tracker + 1) begin : g_tracker
      always @(*) begin
        if (first) begin
          assume (orig.g_trk[tracker].busy_reg == mut.g_trk[tracker].busy_reg);
          assume (orig.g_trk[tracker].acks_reg == mut.g_trk[tracker].acks_reg);
          assume (orig.g_trk[tracker].sum_reg == mut.g_trk[tracker].sum_reg);
          assume (orig.g_trk[tracker].fwd_reg == mut.g_trk[tracker].fwd_reg);
          assume (orig.g_trk[tracker].done_reg == mut.g_trk[tracker].done_reg);
          assume (orig.g_trk[tracker].left_reg == mut.g_trk[tracker].left_reg);
          assume (orig.g_trk[tracker].bcast_reg == mut.g_trk[tracker].bcast_reg);
          assume (orig.g_trk[tracker].cursor_reg == mut.g_trk[tracker].cursor_reg);
          assume (orig.g_trk[tracker].skip_valid_reg == mut.g_trk[tracker].skip_valid_reg);
          assume (orig.g_trk[tracker].skip_agent_reg == mut.g_trk[tracker].skip_agent_reg);
          assume (orig.g_trk[tracker].coarse_reg == mut.g_trk[tracker].coarse_reg);
          assume (orig.g_trk[tracker].coarse_left_reg == mut.g_trk[tracker].coarse_left_reg);
          assume (orig.g_trk[tracker].groups_reg == mut.g_trk[tracker].groups_reg);
          assume (orig.g_trk[tracker].tjob_reg == mut.g_trk[tracker].tjob_reg);
        end
      end
    end
  endgenerate

  // RAM POWER-UP
`ifdef JOB_RAM_MACROS
  localparam JOB_COLUMNS = 2;

  genvar column;
  generate
    for (column = 0; column < JOB_COLUMNS; column = column + 1) begin : g_job_column
      always @(*) begin
        if (first) begin
          assume (orig.u_job_ram.g_macros.bank[0].column[column].g_64x64.regfile.rdata_out ==
            mut.u_job_ram.g_macros.bank[0].column[column].g_64x64.regfile.rdata_out);
        end
      end
    end
  endgenerate
`else
  always @(*) begin
    if (first) begin
      assume (orig.u_job_ram.g_flops.rd_data_reg == mut.u_job_ram.g_flops.rd_data_reg);
    end
  end
`endif

  always @(*) begin
    if (first) begin
      assume (orig.u_rjob_ram.g_flops.rd_data_reg == mut.u_rjob_ram.g_flops.rd_data_reg);
    end
  end

  genvar row;
  generate
    for (row = 0; row < NUM_TRK; row = row + 1) begin : g_row
      always @(*) begin
        if (first) begin
`ifdef JOB_RAM_MACROS
          assume (orig.u_job_ram.g_macros.bank[0].column[0].g_64x64.regfile.mem[row] ==
            mut.u_job_ram.g_macros.bank[0].column[0].g_64x64.regfile.mem[row]);
          assume (orig.u_job_ram.g_macros.bank[0].column[1].g_64x64.regfile.mem[row] ==
            mut.u_job_ram.g_macros.bank[0].column[1].g_64x64.regfile.mem[row]);
`else
          assume (orig.u_job_ram.g_flops.mem[row] == mut.u_job_ram.g_flops.mem[row]);
`endif
          assume (orig.u_rjob_ram.g_flops.mem[row] == mut.u_rjob_ram.g_flops.mem[row]);
        end
      end
    end
  endgenerate

  // STATE MATCH
  // These invariants make the proof 1-inductive. Every register and RAM row is
  // equal in both copies, except the request-job row of the first victim
  // tracker and the request-job read data after a read of that row.
  localparam [TRK_W-1:0] VIC_FIRST = NUM_REQ_TRK[TRK_W-1:0];

  always @(*) begin
    if (!first) begin
      assert (orig.tjob_ready_reg == mut.tjob_ready_reg);
      assert (orig.hold_valid_reg == mut.hold_valid_reg);
      assert (orig.hold_opcode_reg == mut.hold_opcode_reg);
      assert (orig.hold_tgt_reg == mut.hold_tgt_reg);
      assert (orig.hold_htxn_reg == mut.hold_htxn_reg);
      assert (orig.hold_line_reg == mut.hold_line_reg);
      assert (orig.hold_fwd_id_reg == mut.hold_fwd_id_reg);
      assert (orig.hold_fwd_txn_reg == mut.hold_fwd_txn_reg);
      assert (orig.issue_valid_reg == mut.issue_valid_reg);
      assert (orig.issue_trk_reg == mut.issue_trk_reg);
      assert (orig.issue_list_reg == mut.issue_list_reg);
      assert (orig.issue_slot_reg == mut.issue_slot_reg);
      assert (orig.issue_agent_reg == mut.issue_agent_reg);
      assert (orig.issue_req_tjob_reg == mut.issue_req_tjob_reg);
      assert (orig.issue_new_reg == mut.issue_new_reg);
      assert (orig.issue_coarse_reg == mut.issue_coarse_reg);
      assert (orig.vic_job_reg[0] == mut.vic_job_reg[0]);
      assert (orig.vic_job_reg[1] == mut.vic_job_reg[1]);
      assert (orig.dload_valid_reg == mut.dload_valid_reg);
      assert (orig.dload_trk_reg == mut.dload_trk_reg);
      assert (orig.dload_coarse_reg == mut.dload_coarse_reg);
      assert (orig.dload_groups_reg == mut.dload_groups_reg);
      assert (orig.dload_skip_reg == mut.dload_skip_reg);
      assert (orig.dload_excl_reg == mut.dload_excl_reg);
      assert (orig.u_turn.mask_reg == mut.u_turn.mask_reg);
      assert (orig.g_group[0].sel_valid_reg == mut.g_group[0].sel_valid_reg);
      assert (orig.g_group[0].sel_reg == mut.g_group[0].sel_reg);
      assert (orig.g_group[1].sel_valid_reg == mut.g_group[1].sel_valid_reg);
      assert (orig.g_group[1].sel_reg == mut.g_group[1].sel_reg);
      assert ((orig.u_rjob_ram.g_flops.rd_data_reg == mut.u_rjob_ram.g_flops.rd_data_reg) ||
        (orig.issue_trk_reg == VIC_FIRST));
`ifdef JOB_RAM_MACROS
      assert (orig.u_job_ram.g_macros.bank[0].column[0].g_64x64.regfile.rdata_out ==
        mut.u_job_ram.g_macros.bank[0].column[0].g_64x64.regfile.rdata_out);
      assert (orig.u_job_ram.g_macros.bank[0].column[1].g_64x64.regfile.rdata_out ==
        mut.u_job_ram.g_macros.bank[0].column[1].g_64x64.regfile.rdata_out);
`else
      assert (orig.u_job_ram.g_flops.rd_data_reg == mut.u_job_ram.g_flops.rd_data_reg);
`endif
    end
  end

  generate
    for (tracker = 0; tracker < NUM_TRK; tracker = tracker + 1) begin : g_tracker_match
      always @(*) begin
        if (!first) begin
          assert (orig.g_trk[tracker].busy_reg == mut.g_trk[tracker].busy_reg);
          assert (orig.g_trk[tracker].acks_reg == mut.g_trk[tracker].acks_reg);
          assert (orig.g_trk[tracker].sum_reg == mut.g_trk[tracker].sum_reg);
          assert (orig.g_trk[tracker].fwd_reg == mut.g_trk[tracker].fwd_reg);
          assert (orig.g_trk[tracker].done_reg == mut.g_trk[tracker].done_reg);
          assert (orig.g_trk[tracker].left_reg == mut.g_trk[tracker].left_reg);
          assert (orig.g_trk[tracker].bcast_reg == mut.g_trk[tracker].bcast_reg);
          assert (orig.g_trk[tracker].cursor_reg == mut.g_trk[tracker].cursor_reg);
          assert (orig.g_trk[tracker].skip_valid_reg == mut.g_trk[tracker].skip_valid_reg);
          assert (orig.g_trk[tracker].skip_agent_reg == mut.g_trk[tracker].skip_agent_reg);
          assert (orig.g_trk[tracker].coarse_reg == mut.g_trk[tracker].coarse_reg);
          assert (orig.g_trk[tracker].coarse_left_reg == mut.g_trk[tracker].coarse_left_reg);
          assert (orig.g_trk[tracker].groups_reg == mut.g_trk[tracker].groups_reg);
          assert (orig.g_trk[tracker].tjob_reg == mut.g_trk[tracker].tjob_reg);
`ifdef JOB_RAM_MACROS
          assert (orig.u_job_ram.g_macros.bank[0].column[0].g_64x64.regfile.mem[tracker] ==
            mut.u_job_ram.g_macros.bank[0].column[0].g_64x64.regfile.mem[tracker]);
          assert (orig.u_job_ram.g_macros.bank[0].column[1].g_64x64.regfile.mem[tracker] ==
            mut.u_job_ram.g_macros.bank[0].column[1].g_64x64.regfile.mem[tracker]);
`else
          assert (orig.u_job_ram.g_flops.mem[tracker] == mut.u_job_ram.g_flops.mem[tracker]);
`endif
          if (tracker != VIC_FIRST) begin
            assert (orig.u_rjob_ram.g_flops.mem[tracker] == mut.u_rjob_ram.g_flops.mem[tracker]);
          end
        end
      end
    end
  endgenerate

  // OUTPUTS MATCH
  always @(*) begin
    if (!first) begin
      a_outputs_match : assert ((s_tjob_ready_orig == s_tjob_ready_mut) &&
        (m_snpo_valid_orig == m_snpo_valid_mut) &&
        (m_snpo_opcode_orig == m_snpo_opcode_mut) &&
        (m_snpo_tgt_orig == m_snpo_tgt_mut) &&
        (m_snpo_htxn_orig == m_snpo_htxn_mut) &&
        (m_snpo_line_orig == m_snpo_line_mut) &&
        (m_snpo_fwd_id_orig == m_snpo_fwd_id_mut) &&
        (m_snpo_fwd_txn_orig == m_snpo_fwd_txn_mut) &&
        (snp_done_orig == snp_done_mut) &&
        (snp_sum_orig == snp_sum_mut));
    end
  end

endmodule
