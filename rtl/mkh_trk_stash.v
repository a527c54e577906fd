// Stash offer steps of one request tracker: line build, offer, and the confirm or free pass.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_trk_stash #(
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
    alloc_me,
    alloc_stash_tgt,
    active,
    snp_ok,
    snp_done,
    sum_data,
    data_full,
    dati_wr_me,
    dati_beat,
    dati_be_full,
    rd_seen,
    rd_err,
    rspi_snp_me,
    rspi_state,
    rspi_txn,
    ack_seen,
    job_grant,
    top_grant,
    res_me,
    res_kind,
    res_bounce,
    stash_tgt,
    tgt_txn,
    rd_req,
    job_req,
    job_sent,
    comp_ok,
    accept,
    answered,
    fail,
    wr_need,
    pass_req,
    pass_kind,
    pass_done,
    lock_done
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // tracker state
  input wire alloc_me;
  input wire [AGENT_W-1:0] alloc_stash_tgt;
  input wire active;  // a WriteStash past its lookup that makes an offer
  input wire snp_ok;
  input wire snp_done;
  input wire sum_data;
  input wire data_full;
  input wire dati_wr_me;
  input wire dati_beat;
  input wire dati_be_full;
  input wire rd_seen;
  input wire rd_err;
  input wire rspi_snp_me;
  input wire [LST_W-1:0] rspi_state;
  input wire [TXN_W-1:0] rspi_txn;
  input wire ack_seen;

  // grants and results
  input wire job_grant;
  input wire top_grant;
  input wire res_me;
  input wire [DOP_W-1:0] res_kind;
  input wire res_bounce;

  // out
  output wire [AGENT_W-1:0] stash_tgt;
  output wire [TXN_W-1:0] tgt_txn;
  output wire rd_req;
  output wire job_req;
  output wire job_sent;
  output wire comp_ok;
  output wire accept;
  output wire answered;
  output wire fail;
  output wire wr_need;
  output wire pass_req;
  output wire [DOP_W-1:0] pass_kind;
  output wire pass_done;
  output wire lock_done;

  // REGISTERS
  reg [AGENT_W-1:0] tgt_reg;
  reg [TXN_W-1:0] txn_reg;  // target's txn from its accepting answer
  reg full0_reg;  // every byte of beat 0 written
  reg full1_reg;
  reg dirty_reg;  // the owner's data came with the invalidation answers
  reg job_sent_reg;
  reg ans_reg;
  reg accept_reg;
  reg pass_sent_reg;
  reg pass_done_reg;

  // LINE BUILD
  // The owner's dirty data or a full write leaves nothing for memory to fill.
  wire build = active && data_full && snp_ok;
  wire rd_need = !(full0_reg && full1_reg) && !dirty_reg;
  wire line_ok = build && (!rd_need || (rd_seen && !rd_err));

  assign fail = build && rd_need && rd_seen && rd_err;
  assign rd_req = build && rd_need;

  // OFFER
  assign job_req = line_ok && !job_sent_reg;
  assign job_sent = job_sent_reg;
  assign answered = ans_reg;
  assign accept = ans_reg && accept_reg;

  // W's Comp leaves with the offer. After a failed read the tracker sends it once the
  // partial write is taken, as for a WritePartial.
  assign comp_ok = line_ok;
  assign wr_need = (ans_reg && !accept_reg) || fail;

  // DIRECTORY PASS
  wire pass_need = active && (ans_reg || fail);

  assign pass_req = pass_need && !pass_sent_reg;
  assign pass_kind = accept ? DOP_STASH_CONFIRM : DOP_STASH_FREE;
  assign pass_done = pass_done_reg;
  assign lock_done = pass_done_reg && (!accept || ack_seen);

  wire pass_res = res_me && ((res_kind == DOP_STASH_CONFIRM) || (res_kind == DOP_STASH_FREE));

  // TARGET ANSWER
  wire answer_in = rspi_snp_me && job_sent_reg && !ans_reg;
  wire accept_in = answer_in && (rspi_state == LST_M);

  always @(posedge clk) begin
    if (rst || alloc_me) begin
      full0_reg <= 1'b0;
      full1_reg <= 1'b0;
      dirty_reg <= 1'b0;
      job_sent_reg <= 1'b0;
      ans_reg <= 1'b0;
      accept_reg <= 1'b0;
      pass_sent_reg <= 1'b0;
      pass_done_reg <= 1'b0;
    end else begin
      if (dati_wr_me && !dati_beat) begin
        full0_reg <= dati_be_full;
      end
      if (dati_wr_me && dati_beat) begin
        full1_reg <= dati_be_full;
      end
      // The summary is cleared when the offer starts its own job, so it is kept here.
      if (snp_done && !job_sent_reg) begin
        dirty_reg <= sum_data;
      end
      if (job_grant) begin
        job_sent_reg <= 1'b1;
      end
      if (answer_in) begin
        ans_reg <= 1'b1;
        accept_reg <= accept_in;
      end
      if (top_grant && pass_req) begin
        pass_sent_reg <= 1'b1;
      end
      if (pass_res) begin
        pass_sent_reg <= !res_bounce;
        pass_done_reg <= !res_bounce;
      end
    end
  end

  // REQUEST FIELDS
  always @(posedge clk) begin
    if (rst) begin
      tgt_reg <= {AGENT_W{1'b0}};
      txn_reg <= {TXN_W{1'b0}};
    end else if (alloc_me) begin
      tgt_reg <= alloc_stash_tgt;
      txn_reg <= {TXN_W{1'b0}};
    end else if (accept_in) begin
      txn_reg <= rspi_txn;
    end
  end

  assign stash_tgt = tgt_reg;
  assign tgt_txn = txn_reg;

endmodule
