module tb_rready_check #(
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
    s_req_valid,
    s_req_flit,
    m_rsp_valid,
    m_rsp_flit,
    s_dat_valid,
    s_dat_flit,
    s_dat_credit,
    m_axi_rvalid,
    m_axi_rready
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire s_req_valid;
  input wire [REQ_FLIT_W-1:0] s_req_flit;
  input wire m_rsp_valid;
  input wire [RSPO_FLIT_W-1:0] m_rsp_flit;
  input wire s_dat_valid;
  input wire [DATI_FLIT_W-1:0] s_dat_flit;
  input wire s_dat_credit;
  input wire m_axi_rvalid;
  input wire m_axi_rready;

  // The interface gives no latency from a data flit to its write into the data
  // buffer. A flit may account for one stall cycle from the cycle after it is on
  // the port until this many cycles after its credit comes back.
  localparam int WRITE_SLACK = 2;

  typedef struct {
    longint arrival;
    longint credit;  // cycle of its credit pulse, -1 while in the input buffer
    bit writes;  // an atomic operand goes to its operand row, not to the data buffer
    bit charged;  // a stall cycle has been charged to it
  } flit_t;

  flit_t flits[$];  // data flits in port order, from the oldest that may still pay for a stall
  bit atomic_request[int];  // by source and txn
  bit atomic_tracker[NUM_TRK];  // by htxn of the last DBIDResp or CompDBIDResp
  longint cycle;
  longint credits;  // data credit pulses since reset
  longint retired;  // flits dropped from the front of the list
  longint stalls;  // cycles with RVALID high and RREADY low
  longint operands_beside_r;  // operand beats on the port while RVALID is high
  int errors;

  function automatic bit is_atomic(int op);
    return op == REQ_ATOMIC_ALU || op == REQ_ATOMIC_CAS;
  endfunction

  // the oldest flit that can pay for a stall in this cycle, or -1
  function automatic int payer();
    foreach (flits[i])
      if (flits[i].writes && !flits[i].charged && flits[i].arrival < cycle &&
          (flits[i].credit < 0 || cycle <= flits[i].credit + WRITE_SLACK))
        return i;
    return -1;
  endfunction

  initial begin
    errors = 0;
    stalls = 0;
    operands_beside_r = 0;
  end

  always @(posedge clk) begin
    int op;
    int key;
    int index;
    flit_t flit;
    if (rst) begin
      flits.delete();
      atomic_request.delete();
      for (int t = 0; t < NUM_TRK; t++) atomic_tracker[t] = 1'b0;
      cycle = -1;
      credits = 0;
      retired = 0;
    end else begin
      cycle++;

      // ATOMIC TRACKERS
      if (s_req_valid) begin
        key = int'(s_req_flit[REQ_SRC_LSB+:AGENT_W]) * 256 + int'(s_req_flit[REQ_TXN_LSB+:TXN_W]);
        atomic_request[key] = is_atomic(int'(s_req_flit[REQ_OP_LSB+:REQ_OP_W]));
      end
      if (m_rsp_valid) begin
        op = int'(m_rsp_flit[RSPO_OP_LSB+:RSPO_OP_W]);
        key = int'(m_rsp_flit[RSPO_TGT_LSB+:AGENT_W]) * 256 + int'(m_rsp_flit[RSPO_TXN_LSB+:TXN_W]);
        if (op == RSPO_DBID || op == RSPO_COMP_DBID)
          atomic_tracker[m_rsp_flit[RSPO_HTXN_LSB+:TRK_W]] = op == RSPO_DBID && atomic_request.exists(key) &&
              atomic_request[key];
      end

      // DATA FLITS AND THEIR CREDITS
      if (s_dat_valid) begin
        flit.arrival = cycle;
        flit.credit = -1;
        flit.writes = !(int'(s_dat_flit[DATI_OP_LSB+:DATI_OP_W]) == DATI_WRITE &&
                        atomic_tracker[s_dat_flit[DATI_HTXN_LSB+:TRK_W]]);
        flit.charged = 1'b0;
        flits.push_back(flit);
        if (!flit.writes && m_axi_rvalid) operands_beside_r++;
      end
      if (s_dat_credit) begin
        credits++;
        if (credits > DAT_DEPTH) begin
          index = int'(credits - DAT_DEPTH - 1 - retired);
          if (index < 0 || index >= flits.size()) begin
            errors++;
            $error("cycle %0d: data credit %0d has no flit in the input buffer", cycle, credits);
          end else flits[index].credit = cycle;
        end
      end

      // STALL RULE
      if (m_axi_rvalid && !m_axi_rready) begin
        stalls++;
        index = payer();
        a_rready_stall :
        assert (index >= 0)
        else begin
          errors++;
          foreach (flits[i])
            $display("  data flit on the port in cycle %0d, credit in cycle %0d, %s", flits[i].arrival,
                     flits[i].credit, !flits[i].writes ? "atomic operand" : flits[i].charged ? "already charged" :
                     "too early or too late");
          $error("cycle %0d: RREADY low with RVALID high and no data flit from the mesh to write the data buffer",
                 cycle);
        end
        if (index >= 0) flits[index].charged = 1'b1;
      end
      while (flits.size() > 0 && flits[0].credit >= 0 && cycle >= flits[0].credit + WRITE_SLACK) begin
        void'(flits.pop_front());
        retired++;
      end
    end
  end

endmodule

bind mkh_home tb_rready_check #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) rready_check (
    .clk         (clk),
    .rst         (rst),
    .s_req_valid (s_req_valid),
    .s_req_flit  (s_req_flit),
    .m_rsp_valid (m_rsp_valid),
    .m_rsp_flit  (m_rsp_flit),
    .s_dat_valid (s_dat_valid),
    .s_dat_flit  (s_dat_flit),
    .s_dat_credit(s_dat_credit),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready)
);
