module mkh_amo_sva #(
    parameter NUM_CA      = 64,
    parameter NUM_IO      = 16,
    parameter NUM_PTRS    = 4,
    parameter NUM_TRK     = 64,
    parameter NUM_SETS    = 4096,
    parameter NUM_WAYS    = 16,
    parameter MAX_RD      = 48,
    parameter AMO_RES_LAT = 3
) (
    clk,
    rst,
    probe_hit,
    alloc_valid,
    alloc_res,
    alloc_trk,
    iss_err,
    iss_grant,
    res_sent,
    job_req,
    job_done,
    vc_valid,
    vc_state,
    vc_line,
    m_eop_valid,
    m_eop_ready,
    m_eop_line,
    m_erd_valid,
    m_erd_ready,
    m_erd_trk,
    m_erd_beat,
    m_ewr_valid,
    m_ewr_ready,
    m_ewr_trk,
    m_ewr_beat,
    m_ewr_data,
    m_cdat_valid,
    m_cdat_ready,
    m_cdat_tgt,
    m_cdat_txn,
    m_cdat_htxn,
    m_cdat_beat,
    m_cdat_status,
    m_cdat_data,
    flush_req,
    flush_done,
    pick_valid,
    pick_trk,
    bound_reg,
    slot_valid,
    slot_leaving,
    slot_busy,
    iss_valid,
    iss_slot,
    iss_trk,
    xres_valid,
    xres_trk,
    wr_valid,
    wr_ready,
    wr_slot,
    rd_valid,
    rd_ready,
    rd_slot,
    take_valid,
    free_any,
    fill_valid,
    fill_slot,
    release_valid,
    release_slot,
    job_idle
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire probe_hit;
  input wire alloc_valid;
  input wire alloc_res;
  input wire [TRK_W-1:0] alloc_trk;
  input wire [NUM_TRK-1:0] iss_err;
  input wire [NUM_TRK-1:0] iss_grant;
  input wire [NUM_TRK-1:0] res_sent;
  input wire [NUM_TRK-1:0] job_req;
  input wire [NUM_TRK-1:0] job_done;
  input wire vc_valid;
  input wire [STATE_W-1:0] vc_state;
  input wire [LINE_W-1:0] vc_line;
  input wire m_eop_valid;
  input wire m_eop_ready;
  input wire [LINE_W-1:0] m_eop_line;
  input wire m_erd_valid;
  input wire m_erd_ready;
  input wire [TRK_W-1:0] m_erd_trk;
  input wire m_erd_beat;
  input wire m_ewr_valid;
  input wire m_ewr_ready;
  input wire [TRK_W-1:0] m_ewr_trk;
  input wire m_ewr_beat;
  input wire [DATA_W-1:0] m_ewr_data;
  input wire m_cdat_valid;
  input wire m_cdat_ready;
  input wire [AGENT_W-1:0] m_cdat_tgt;
  input wire [TXN_W-1:0] m_cdat_txn;
  input wire [TRK_W-1:0] m_cdat_htxn;
  input wire m_cdat_beat;
  input wire [STS_W-1:0] m_cdat_status;
  input wire [DATA_W-1:0] m_cdat_data;
  input wire flush_req;
  input wire flush_done;
  input wire pick_valid;
  input wire [TRK_W-1:0] pick_trk;
  input wire [NUM_TRK-1:0] bound_reg;
  input wire [AMO_LINES-1:0] slot_valid;
  input wire [AMO_LINES-1:0] slot_leaving;
  input wire [AMO_LINES-1:0] slot_busy;
  input wire iss_valid;
  input wire [AMO_SLOT_W-1:0] iss_slot;
  input wire [TRK_W-1:0] iss_trk;
  input wire xres_valid;
  input wire [TRK_W-1:0] xres_trk;
  input wire wr_valid;
  input wire wr_ready;
  input wire [AMO_SLOT_W-1:0] wr_slot;
  input wire rd_valid;
  input wire rd_ready;
  input wire [AMO_SLOT_W-1:0] rd_slot;
  input wire take_valid;
  input wire free_any;
  input wire fill_valid;
  input wire [AMO_SLOT_W-1:0] fill_slot;
  input wire release_valid;
  input wire [AMO_SLOT_W-1:0] release_slot;
  input wire job_idle;

  // SHADOW STATE
  // Trackers picked for issue whose result has not left yet, and the slots a
  // job is moving data in.
  reg [NUM_TRK-1:0] waiting_reg;

  always @(posedge clk) begin
    if (rst) begin
      waiting_reg <= {NUM_TRK{1'b0}};
    end else begin
      waiting_reg <= (waiting_reg | iss_grant) & ~res_sent;
    end
  end

  wire [AMO_LINES*LINE_W-1:0] lines_flat;

  genvar k;
  generate
    for (k = 0; k < AMO_LINES; k = k + 1) begin : g_line
      assign lines_flat[k*LINE_W+:LINE_W] = u_slots.line_reg[k];
    end
  endgenerate

  function automatic bit lines_unique(input bit [AMO_LINES-1:0] valid_v,
                                      input bit [AMO_LINES*LINE_W-1:0] lines_v);
    lines_unique = 1'b1;
    for (int i = 0; i < AMO_LINES; i++)
      for (int j = i + 1; j < AMO_LINES; j++)
        if (valid_v[i] && valid_v[j] && (lines_v[i*LINE_W+:LINE_W] == lines_v[j*LINE_W+:LINE_W]))
          lines_unique = 1'b0;
  endfunction

  // RESIDENT LINES
  // At most one home buffer line per address, so a line has one queue and one copy.
  a_lines_unique :
  assert property (@(posedge clk) disable iff (rst) (fill_valid || release_valid) |=> lines_unique(slot_valid, lines_flat));
  a_fill_takes_free :
  assert property (@(posedge clk) disable iff (rst) take_valid |-> free_any);
  a_fill_not_resident :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> !slot_valid[fill_slot]);
  a_release_resident :
  assert property (@(posedge clk) disable iff (rst) release_valid |-> slot_valid[release_slot]);

  // A line that starts to leave keeps leaving, and stays out of the replacement
  // choice and the queue, until its copy releases it.
  generate
    for (k = 0; k < AMO_LINES; k = k + 1) begin : g_leave
      a_leaving_held :
      assert property (@(posedge clk) disable iff (rst)
          slot_leaving[k] && !(release_valid && (release_slot == k)) |=> slot_leaving[k]);
    end
  endgenerate

  // REPLACEMENT AND LEAVING LINES
  // The leaving lines are followed here from the victims themselves, apart from
  // the slots' own flags. A line leaves from the cycle after its home-owned victim
  // is created in D4 until its release. A new replacement never names such a line,
  // and one for a fill waits until no line is leaving.
  reg [AMO_LINES-1:0] victim_leaving_reg;
  reg eop_held_reg;
  reg [AMO_LINES-1:0] eop_on_leaving;

  always @(posedge clk) begin
    for (int s = 0; s < AMO_LINES; s++) begin
      if (rst || (release_valid && (release_slot == s))) begin
        victim_leaving_reg[s] <= 1'b0;
      end else if (vc_valid && (vc_state == DIR_HOME) && slot_valid[s]
          && (lines_flat[s*LINE_W+:LINE_W] == vc_line)) begin
        victim_leaving_reg[s] <= 1'b1;
      end
    end
    eop_held_reg <= !rst && m_eop_valid && !m_eop_ready;
  end

  always @(*) begin
    for (int s = 0; s < AMO_LINES; s++) begin
      eop_on_leaving[s] = victim_leaving_reg[s] && (lines_flat[s*LINE_W+:LINE_W] == m_eop_line);
    end
  end

  a_replace_not_leaving :
  assert property (@(posedge clk) disable iff (rst)
      m_eop_valid && !eop_held_reg |-> eop_on_leaving == {AMO_LINES{1'b0}});
  a_replace_waits_leaving :
  assert property (@(posedge clk) disable iff (rst)
      m_eop_valid && !eop_held_reg && !$past(flush_req) |-> victim_leaving_reg == {AMO_LINES{1'b0}});

  // ONE ACTIVE TRACKER PER LINE
  // A queued atomic holds its line through the tracker chain and never enters the
  // directory. It issues only to a resident line that is not leaving, and only
  // once per allocation.
  a_issue_resident :
  assert property (@(posedge clk) disable iff (rst) iss_valid |-> slot_valid[iss_slot]);
  a_issue_bound :
  assert property (@(posedge clk) disable iff (rst)
      pick_valid && !iss_err[pick_trk] |-> bound_reg[pick_trk]);
  a_issue_not_leaving :
  assert property (@(posedge clk) disable iff (rst)
      pick_valid && !iss_err[pick_trk] |-> !u_slots.closing[u_issue.trk_slot]);
  a_issue_once :
  assert property (@(posedge clk) disable iff (rst) (iss_grant & waiting_reg) == {NUM_TRK{1'b0}});
  a_res_alloc_resident :
  assert property (@(posedge clk) disable iff (rst) alloc_valid && alloc_res |-> probe_hit);

  // ISSUE PICK
  // Round robin: the tracker picked last is passed over at the next pick while
  // any other tracker requests.
  reg last_pick_valid_reg;
  reg [TRK_W-1:0] last_pick_reg;
  wire [NUM_TRK-1:0] pick_requests = u_issue.iss_req | u_issue.iss_err;
  wire [NUM_TRK-1:0] last_pick_mask = {{(NUM_TRK - 1) {1'b0}}, 1'b1} << last_pick_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_pick_valid_reg <= 1'b0;
    end else if (pick_valid) begin
      last_pick_valid_reg <= 1'b1;
      last_pick_reg <= pick_trk;
    end
  end

  a_issue_round_robin :
  assert property (@(posedge clk) disable iff (rst)
      pick_valid && last_pick_valid_reg && ((pick_requests & ~last_pick_mask) != {NUM_TRK{1'b0}})
      |-> pick_trk != last_pick_reg);

  // QUEUE ORDER, NOTHING LOST OR DUPLICATED
  // Every issue returns exactly one result, in issue order, a fixed time later,
  // and every picked tracker sees one result leave.
  a_result_in_order :
  assert property (@(posedge clk) disable iff (rst)
      iss_valid |-> ##AMO_RES_LAT xres_valid && (xres_trk == $past(iss_trk, AMO_RES_LAT)));
  a_result_issued :
  assert property (@(posedge clk) disable iff (rst)
      xres_valid |-> $past(iss_valid, AMO_RES_LAT));
  a_sent_waiting :
  assert property (@(posedge clk) disable iff (rst) (res_sent & ~waiting_reg) == {NUM_TRK{1'b0}});
  a_done_requested :
  assert property (@(posedge clk) disable iff (rst) (job_done & ~job_req) == {NUM_TRK{1'b0}});
  a_done_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(job_done));

  // HOME BUFFER HAZARDS
  // A job writes or reads a line only while no atomic is in flight on it.
  a_write_idle :
  assert property (@(posedge clk) disable iff (rst)
      wr_valid && wr_ready |-> !slot_busy[wr_slot] && !(iss_valid && (iss_slot == wr_slot)));
  a_read_idle :
  assert property (@(posedge clk) disable iff (rst) rd_valid && rd_ready |-> !slot_busy[rd_slot]);

  // HANDSHAKES
  a_eop_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_eop_valid && !m_eop_ready |=> m_eop_valid && $stable(m_eop_line));
  a_erd_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_erd_valid && !m_erd_ready |=> m_erd_valid && $stable(m_erd_trk) && $stable(m_erd_beat));
  a_ewr_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_ewr_valid && !m_ewr_ready |=> m_ewr_valid && $stable(m_ewr_trk) && $stable(m_ewr_beat)
      && $stable(m_ewr_data));
  a_cdat_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cdat_valid && !m_cdat_ready |=> m_cdat_valid && $stable(m_cdat_tgt) && $stable(m_cdat_txn)
      && $stable(m_cdat_htxn) && $stable(m_cdat_beat) && $stable(m_cdat_status)
      && $stable(m_cdat_data));

  // FLUSH
  a_flush_done_empty :
  assert property (@(posedge clk) disable iff (rst)
      flush_done |-> flush_req && (slot_valid == {AMO_LINES{1'b0}}) && job_idle);

  // RESET
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !m_eop_valid && !m_erd_valid && !m_ewr_valid
      && !iss_valid && (slot_valid == {AMO_LINES{1'b0}}));

endmodule

bind mkh_amo mkh_amo_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_amo_sva (
    .*
);
