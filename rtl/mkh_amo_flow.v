// Atomic and home-buffer recall steps of one request tracker.
// The shared parameter list and definitions serve every unit, and most go unused here.
// verilator lint_off UNUSEDPARAM
module mkh_amo_flow #(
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
    alloc_res,
    busy,
    live,
    head,
    looked,
    is_amo,
    is_wp,
    release_line,
    rpl,
    snp_exp,
    snp_ok,
    sum_data,
    rd_exp,
    rd_seen,
    rd_err,
    opnd_in,
    data_full,
    fix_err_done,
    iss_grant,
    res_sent,
    job_done,
    drop,
    res_mode,
    iss_req,
    iss_err,
    job_req,
    job_kind,
    fb_read,
    copy_done,
    merge_done,
    lock_done,
    pending
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // tracker state
  input wire alloc_me;
  input wire alloc_res;  // allocated into a resident line's queue
  input wire busy;
  input wire live;
  input wire head;  // no live predecessor on the line
  input wire looked;
  input wire is_amo;
  input wire is_wp;
  input wire release_line;  // a recall that takes the line out of the home buffer
  input wire [RPL_W-1:0] rpl;
  input wire snp_exp;
  input wire snp_ok;
  input wire sum_data;
  input wire rd_exp;
  input wire rd_seen;
  input wire rd_err;
  input wire opnd_in;
  input wire data_full;
  input wire fix_err_done;

  // engine
  input wire iss_grant;
  input wire res_sent;
  input wire job_done;
  input wire drop;

  // out
  output wire res_mode;
  output wire iss_req;
  output wire iss_err;
  output wire job_req;
  output wire [AJOB_W-1:0] job_kind;
  output wire fb_read;
  output wire copy_done;
  output wire merge_done;
  output wire lock_done;
  output wire pending;

  // REGISTERS
  reg res_reg;  // queued on a resident line, no lookup
  reg bound_reg;  // the engine knows the line of this atomic
  reg copy_reg;
  reg merge_reg;
  reg issued_reg;
  reg sent_reg;

  // ATOMIC AFTER ITS LOOKUP
  wire fill = looked && (rpl == RPL_AMO_FILL);
  wire hit = looked && (rpl == RPL_AMO_HIT);
  wire owner_read = fill && snp_exp && !rd_exp && snp_ok && !sum_data;
  wire read_used = rd_exp || owner_read;
  wire fill_data = read_used ? (rd_seen && !rd_err) : sum_data;
  wire fill_fail = read_used && rd_seen && rd_err;

  wire bind_req = hit && !bound_reg;
  wire fill_req = fill && snp_ok && fill_data && !bound_reg;

  // RECALL FROM THE HOME BUFFER
  wire recall = looked && (rpl == RPL_RECALL);
  wire copy_req = recall && !copy_reg;
  wire merge_req = recall && is_wp && copy_reg && data_full && !merge_reg;

  assign job_req = bind_req || fill_req || copy_req || merge_req;
  assign job_kind = bind_req ? AJOB_BIND : fill_req ? AJOB_FILL : merge_req ? AJOB_MERGE
      : release_line ? AJOB_COPY_RELEASE : AJOB_COPY;

  // ISSUE
  // A queued atomic issues once it heads the line. One that looked up already
  // holds the line.
  wire ready = res_reg ? (live && head) : (bound_reg && looked);

  assign iss_req = is_amo && ready && opnd_in && !issued_reg;
  // The error reply also waits for the operand, because the tracker frees after
  // it and a late operand would land in the next request's line.
  assign iss_err = is_amo && fill_fail && opnd_in && !issued_reg;
  assign fb_read = owner_read;
  assign res_mode = res_reg;
  assign copy_done = copy_reg;
  assign merge_done = merge_reg;
  // A failed fill still holds the line until its lookup's snoops are answered, so the
  // next lookup of the line cannot find a copy that is still to be invalidated.
  assign lock_done = snp_ok
      && (fill_fail ? (issued_reg && fix_err_done) : (issued_reg || iss_grant));
  assign pending = is_amo && busy && !sent_reg;

  always @(posedge clk) begin
    if (rst || alloc_me) begin
      res_reg <= alloc_me && alloc_res;
      bound_reg <= 1'b0;
      copy_reg <= 1'b0;
      merge_reg <= 1'b0;
      issued_reg <= 1'b0;
      sent_reg <= 1'b0;
    end else begin
      if (drop && !iss_grant) begin
        res_reg <= 1'b0;
      end
      if (job_done && (bind_req || fill_req)) begin
        bound_reg <= 1'b1;
      end
      if (job_done && copy_req) begin
        copy_reg <= 1'b1;
      end
      if (job_done && merge_req) begin
        merge_reg <= 1'b1;
      end
      if (iss_grant) begin
        issued_reg <= 1'b1;
      end
      if (res_sent) begin
        sent_reg <= 1'b1;
      end
    end
  end

endmodule
