module mkh_victim_eng_sva #(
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
    busy_reg,
    live_reg,
    job_need_reg,
    job_sent_reg,
    snp_seen_reg,
    snp_done,
    release_lock,
    free_ok
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire [NUM_VIC-1:0] busy_reg;
  input wire [NUM_VIC-1:0] live_reg;
  input wire [NUM_VIC-1:0] job_need_reg;
  input wire [NUM_VIC-1:0] job_sent_reg;
  input wire [NUM_VIC-1:0] snp_seen_reg;
  input wire [NUM_VIC-1:0] snp_done;
  input wire [NUM_VIC-1:0] release_lock;
  input wire [NUM_VIC-1:0] free_ok;

  // SNOOP JOB AGAINST LOCK AND ENTRY
  // A victim job counts as open from creation until its completion, so a job still
  // waiting for the snoop engine holds the line too.
  genvar v;
  generate
    for (v = 0; v < NUM_VIC; v = v + 1) begin : g_vic
      wire job_open = job_need_reg[v] && !snp_seen_reg[v];

      a_lock_kept_for_answers :
      assert property (@(posedge clk) disable iff (rst) release_lock[v] |-> !job_open);

      a_free_after_answers :
      assert property (@(posedge clk) disable iff (rst) free_ok[v] |-> !job_open);

      a_done_owned :
      assert property (@(posedge clk) disable iff (rst)
          snp_done[v] |-> busy_reg[v] && live_reg[v] && job_sent_reg[v] && job_open);
    end
  endgenerate

endmodule

bind mkh_victim_eng mkh_victim_eng_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_victim_eng_sva (
    .clk         (clk),
    .rst         (rst),
    .busy_reg    (busy_reg),
    .live_reg    (live_reg),
    .job_need_reg(job_need_reg),
    .job_sent_reg(job_sent_reg),
    .snp_seen_reg(snp_seen_reg),
    .snp_done    (snp_done),
    .release_lock(release_lock),
    .free_ok     (free_ok)
);
