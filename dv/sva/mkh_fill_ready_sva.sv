// Fill requests reach the job unit a fixed distance after the fill is ready at the ports.
`ifndef GATE_LEVEL
module mkh_fill_ready_sva #(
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
    s_rsp_valid,
    s_rsp_flit,
    s_dat_valid,
    s_dat_flit,
    m_axi_rid,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    operand_trk,
    fill_arrive
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_rsp_valid;
  input wire [RSPI_FLIT_W-1:0] s_rsp_flit;
  input wire s_dat_valid;
  input wire [DATI_FLIT_W-1:0] s_dat_flit;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire m_axi_rready;
  input wire [NUM_TRK-1:0] operand_trk;  // data buffer rows of atomics
  input wire [NUM_TRK-1:0] fill_arrive;  // job unit input register, first cycle

  // Every path from the ports to the job unit's input register takes this many
  // cycles. The fill order of the interface holds only while all paths agree.
  localparam int FILL_DISTANCE = 4;

  typedef struct {
    int trk;
    bit last;
  } beat_t;

  beat_t beats[$];  // R beats from their handshake until they count
  longint snoop_last[NUM_TRK];
  longint read_last[NUM_TRK];
  longint cycle;  // as the testbench counts from the end of reset
  longint fills;
  longint held_beats;
  int errors;

  initial begin
    fills = 0;
    held_beats = 0;
    errors = 0;
  end

  always @(posedge clk) begin
    bit data_flit;
    beat_t beat;
    longint ready;
    if (rst) begin
      beats.delete();
      for (int t = 0; t < NUM_TRK; t++) begin
        snoop_last[t] = -1000;
        read_last[t] = -1000;
      end
      cycle = -2;
    end else begin
      cycle++;

      // SNOOP ANSWERS
      if (s_rsp_valid && s_rsp_flit[RSPI_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP)
        snoop_last[s_rsp_flit[RSPI_HTXN_LSB+:TRK_W]] = cycle;
      if (s_dat_valid && s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP && s_dat_flit[DATI_BEAT_LSB])
        snoop_last[s_dat_flit[DATI_HTXN_LSB+:TRK_W]] = cycle;

      // R BEATS
      // A beat counts at most one per cycle and only in a cycle without a data
      // flit other than an atomic operand, because data flits take the data buffer first.
      if (m_axi_rvalid && m_axi_rready) begin
        beat.trk = int'(m_axi_rid);
        beat.last = m_axi_rlast;
        beats.push_back(beat);
      end
      data_flit = s_dat_valid && !(s_dat_flit[DATI_OP_LSB+:DATI_OP_W] == DATI_WRITE &&
                                   operand_trk[s_dat_flit[DATI_HTXN_LSB+:TRK_W]]);
      if (beats.size() > 0 && data_flit) held_beats++;
      if (beats.size() > 0 && !data_flit) begin
        beat = beats.pop_front();
        if (beat.last) read_last[beat.trk] = cycle;
      end

      // ARRIVALS
      for (int t = 0; t < NUM_TRK; t++)
        if (fill_arrive[t]) begin
          fills++;
          ready = read_last[t] > snoop_last[t] ? read_last[t] : snoop_last[t];
          a_fill_distance :
          assert (cycle == ready + FILL_DISTANCE)
          else begin
            errors++;
            $error("cycle %0d: fill on tracker %0d reached the job unit %0d cycles after its ready cycle %0d (R %0d, snoop %0d)",
                   cycle, t, cycle - ready, ready, read_last[t], snoop_last[t]);
          end
        end
    end
  end

  final
    $display("fill distance check: %0d fills, %0d errors, %0d cycles with an R beat held by a data flit", fills, errors,
             held_beats);

endmodule

bind mkh_home mkh_fill_ready_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_fill_ready_sva (
    .clk         (clk),
    .rst         (rst),
    .s_rsp_valid (s_rsp_valid),
    .s_rsp_flit  (s_rsp_flit),
    .s_dat_valid (s_dat_valid),
    .s_dat_flit  (s_dat_flit),
    .m_axi_rid   (m_axi_rid),
    .m_axi_rlast (m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .operand_trk (u_dbuf.amo_reg),
    .fill_arrive (u_amo.u_job.fill_arrive)
);
`endif
