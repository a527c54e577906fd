// RAS and configuration tests.

// REGISTER TABLE
localparam int REG_RO = 0;
localparam int REG_RW = 1;
localparam int REG_W1C = 2;
localparam int REG_W1S = 3;
localparam int REG_WC = 4;
localparam int REG_RO_W1C = 5;  // FLUSH_STATUS: BUSY read only, DONE write 1 to clear
localparam int NUM_REGS = 25;
localparam bit [31:0] COUNT_MAX = 32'hFFFF;
localparam int RETRIES_PER_CLASS = 31;  // retried requests of one class an agent may have waiting
localparam bit [31:0] IRQ_ALL = MKH_IRQ_ECC_CE_MASK | MKH_IRQ_ECC_UE_MASK | MKH_IRQ_AXI_RD_ERR_MASK |
    MKH_IRQ_AXI_WR_ERR_MASK | MKH_IRQ_REQ_ERR_MASK | MKH_IRQ_FLUSH_DONE_MASK;

typedef struct {
  string name;
  bit [APB_ADDR_W-1:0] offset;
  int kind;
  bit [31:0] reset;
  bit [31:0] fields;  // every bit the map lists
  bit [31:0] writable;  // bits of an RW register that hold what is written, its fields unless given
} reg_info_t;

reg_info_t reg_table[$];

function automatic void add_reg(string name, bit [31:0] offset, int kind, bit [31:0] reset, bit [31:0] fields,
                                bit [31:0] writable = 0);
  reg_info_t r;
  r.name = name;
  r.offset = offset[APB_ADDR_W-1:0];
  r.kind = kind;
  r.reset = reset;
  r.fields = fields;
  r.writable = kind == REG_RW && writable == 0 ? fields : writable;
  reg_table.push_back(r);
endfunction

function automatic bit [31:0] param0_value();
  return field(NUM_CA, MKH_PARAM0_NUM_CA_MASK, MKH_PARAM0_NUM_CA_SHIFT) |
      field(NUM_IO, MKH_PARAM0_NUM_IO_MASK, MKH_PARAM0_NUM_IO_SHIFT) |
      field(NUM_PTRS, MKH_PARAM0_NUM_PTRS_MASK, MKH_PARAM0_NUM_PTRS_SHIFT) |
      field(NUM_GROUPS, MKH_PARAM0_GROUPS_MASK, MKH_PARAM0_GROUPS_SHIFT) |
      field(GROUP_SHIFT, MKH_PARAM0_GROUP_SHIFT_MASK, MKH_PARAM0_GROUP_SHIFT_SHIFT);
endfunction

function automatic bit [31:0] param1_value();
  return field(NUM_TRK, MKH_PARAM1_NUM_TRK_MASK, MKH_PARAM1_NUM_TRK_SHIFT) |
      field($clog2(NUM_SETS), MKH_PARAM1_SET_BITS_MASK, MKH_PARAM1_SET_BITS_SHIFT) |
      field(NUM_WAYS, MKH_PARAM1_NUM_WAYS_MASK, MKH_PARAM1_NUM_WAYS_SHIFT) |
      field(MAX_RD, MKH_PARAM1_MAX_RD_MASK, MKH_PARAM1_MAX_RD_SHIFT);
endfunction

// after the init sweep
function automatic bit [31:0] status_value();
  return field(slice_id, MKH_STATUS_SLICE_ID_MASK, MKH_STATUS_SLICE_ID_SHIFT) | MKH_STATUS_INIT_DONE_MASK;
endfunction

// HIGH_RESERVE keeps TRK_W bits
function automatic bit [31:0] qos_writable();
  return MKH_QOS_LOW_WEIGHT_MASK | (MKH_QOS_HIGH_RESERVE_MASK & (((32'd1 << $clog2(NUM_TRK)) - 1) <<
                                                                 MKH_QOS_HIGH_RESERVE_SHIFT));
endfunction

function automatic void build_reg_table();
  bit [31:0] ecc_log;
  bit [31:0] inject;
  ecc_log = MKH_ECC_LOG_SET_MASK | MKH_ECC_LOG_WAY_MASK | MKH_ECC_LOG_SYNDROME_MASK | MKH_ECC_LOG_VALID_MASK;
  inject = MKH_ERR_INJECT_ARM_MASK | MKH_ERR_INJECT_DOUBLE_MASK | MKH_ERR_INJECT_BIT_A_MASK |
      MKH_ERR_INJECT_BIT_B_MASK;
  reg_table.delete();
  add_reg("ID", MKH_ID, REG_RO, MKH_ID_RESET, MKH_ID_PART_MASK | MKH_ID_MAJOR_MASK | MKH_ID_MINOR_MASK);
  add_reg("PARAM0", MKH_PARAM0, REG_RO, param0_value(), MKH_PARAM0_NUM_CA_MASK | MKH_PARAM0_NUM_IO_MASK |
          MKH_PARAM0_NUM_PTRS_MASK | MKH_PARAM0_GROUPS_MASK | MKH_PARAM0_GROUP_SHIFT_MASK);
  add_reg("PARAM1", MKH_PARAM1, REG_RO, param1_value(), MKH_PARAM1_NUM_TRK_MASK | MKH_PARAM1_SET_BITS_MASK |
          MKH_PARAM1_NUM_WAYS_MASK | MKH_PARAM1_MAX_RD_MASK);
  add_reg("STATUS", MKH_STATUS, REG_RO, status_value(), MKH_STATUS_SLICE_ID_MASK | MKH_STATUS_INIT_DONE_MASK);
  add_reg("QOS", MKH_QOS, REG_RW, MKH_QOS_RESET, MKH_QOS_LOW_WEIGHT_MASK | MKH_QOS_HIGH_RESERVE_MASK,
          qos_writable());
  add_reg("FEATURE_CTRL", MKH_FEATURE_CTRL, REG_RW, MKH_FEATURE_CTRL_RESET, MKH_FEATURE_CTRL_STASH_EN_MASK |
          MKH_FEATURE_CTRL_OVERFLOW_MODE_MASK);
  add_reg("SCRUB_CTRL", MKH_SCRUB_CTRL, REG_RW, MKH_SCRUB_CTRL_RESET, MKH_SCRUB_CTRL_ENABLE_MASK |
          MKH_SCRUB_CTRL_INTERVAL_MASK);
  add_reg("SCRUB_STATUS", MKH_SCRUB_STATUS, REG_RO, 0, MKH_SCRUB_STATUS_NEXT_SET_MASK |
          MKH_SCRUB_STATUS_PASSES_MASK);
  add_reg("FLUSH_CTRL", MKH_FLUSH_CTRL, REG_W1S, 0, MKH_FLUSH_CTRL_START_MASK);
  add_reg("FLUSH_STATUS", MKH_FLUSH_STATUS, REG_RO_W1C, 0, MKH_FLUSH_STATUS_BUSY_MASK |
          MKH_FLUSH_STATUS_DONE_MASK);
  add_reg("ECC_COUNT", MKH_ECC_COUNT, REG_WC, 0, MKH_ECC_COUNT_CORRECTED_MASK | MKH_ECC_COUNT_UNCORRECTED_MASK);
  add_reg("ECC_CE_LOG", MKH_ECC_CE_LOG, REG_WC, 0, ecc_log);
  add_reg("ECC_UE_LOG", MKH_ECC_UE_LOG, REG_WC, 0, ecc_log);
  add_reg("ECC_FIRST_LOG", MKH_ECC_FIRST_LOG, REG_WC, 0, ecc_log | MKH_ECC_LOG_FATAL_MASK);
  add_reg("AXI_ERR_LOG", MKH_AXI_ERR_LOG, REG_WC, 0, MKH_AXI_ERR_LOG_ID_MASK | MKH_AXI_ERR_LOG_RESP_MASK |
          MKH_AXI_ERR_LOG_WRITE_MASK | MKH_AXI_ERR_LOG_VALID_MASK);
  add_reg("AXI_ERR_ADDR_LO", MKH_AXI_ERR_ADDR_LO, REG_RO, 0, MKH_AXI_ERR_ADDR_LO_ADDR_MASK);
  add_reg("AXI_ERR_ADDR_HI", MKH_AXI_ERR_ADDR_HI, REG_RO, 0, MKH_AXI_ERR_ADDR_HI_ADDR_MASK);
  add_reg("AXI_ERR_COUNT", MKH_AXI_ERR_COUNT, REG_WC, 0, MKH_AXI_ERR_COUNT_READS_MASK |
          MKH_AXI_ERR_COUNT_WRITES_MASK);
  add_reg("REQ_ERR_LOG", MKH_REQ_ERR_LOG, REG_WC, 0, MKH_REQ_ERR_LOG_SRC_MASK | MKH_REQ_ERR_LOG_TXN_MASK |
          MKH_REQ_ERR_LOG_CODE_MASK | MKH_REQ_ERR_LOG_VALID_MASK);
  add_reg("REQ_ERR_ADDR_LO", MKH_REQ_ERR_ADDR_LO, REG_RO, 0, MKH_REQ_ERR_ADDR_LO_ADDR_MASK);
  add_reg("REQ_ERR_ADDR_HI", MKH_REQ_ERR_ADDR_HI, REG_RO, 0, MKH_REQ_ERR_ADDR_HI_ADDR_MASK);
  add_reg("REQ_ERR_COUNT", MKH_REQ_ERR_COUNT, REG_WC, 0, MKH_REQ_ERR_COUNT_COUNT_MASK);
  add_reg("ERR_INJECT", MKH_ERR_INJECT, REG_RW, 0, inject);
  add_reg("IRQ_STATUS", MKH_IRQ_STATUS, REG_W1C, 0, IRQ_ALL);
  add_reg("IRQ_ENABLE", MKH_IRQ_ENABLE, REG_RW, MKH_IRQ_ENABLE_RESET, IRQ_ALL);
  if (reg_table.size() != NUM_REGS) fail($sformatf("register table has %0d rows, the map %0d", reg_table.size(),
                                                    NUM_REGS));
endfunction

function automatic int reg_index(bit [APB_ADDR_W-1:0] addr);
  foreach (reg_table[i]) if (reg_table[i].offset == {addr[APB_ADDR_W-1:2], 2'b00}) return i;
  return -1;
endfunction

task automatic expect_reset_values(string label);
  foreach (reg_table[i]) apb_expect(reg_table[i].offset, reg_table[i].reset, $sformatf("%s, %s", label,
                                                                                       reg_table[i].name));
endtask

// DIRECTORY CODE WORD
// Widths from the entry layout of the interface specification, kept apart from the RTL's own.
localparam int RAS_SET_W = $clog2(NUM_SETS);
localparam int RAS_LIST_W = NUM_PTRS * ($clog2(NUM_CA) + 1);
localparam int RAS_SHR_W = RAS_LIST_W > $clog2(NUM_CA + 1) + 2 ? RAS_LIST_W : $clog2(NUM_CA + 1) + 2;
localparam int RAS_ENTRY_W = 3 + (LINE_W - SLICE_W - RAS_SET_W) + RAS_SHR_W;

function automatic int ecc_r();
  for (int r = 1; r < 16; r++) if ((1 << r) >= RAS_ENTRY_W + r + 1) return r;
  return 16;
endfunction

function automatic int code_w();
  return RAS_ENTRY_W + ecc_r() + 1;
endfunction

// Hamming position of a code word bit, 0 for the overall parity bit
function automatic int hamming_position(int bit_index);
  int data_bit;
  if (bit_index == RAS_ENTRY_W + ecc_r()) return 0;
  if (bit_index >= RAS_ENTRY_W) return 1 << (bit_index - RAS_ENTRY_W);
  data_bit = -1;
  for (int p = 3; p < 1024; p++)
    if ((p & (p - 1)) != 0) begin
      data_bit++;
      if (data_bit == bit_index) return p;
    end
  return -1;
endfunction

function automatic int expected_syndrome(int bit_a, int bit_b, bit double_flip);
  if (!double_flip) return (1 << ecc_r()) | hamming_position(bit_a);
  return hamming_position(bit_a) ^ hamming_position(bit_b);
endfunction

// MEMORY ERROR MONITOR
typedef struct {
  int id;
  int resp;
  int write;
  longint addr;
  longint stamp;
} axi_event_t;

axi_event_t axi_events[$];  // since the log was last cleared
longint axi_read_addr[int];
bit axi_read_failed[int];
longint axi_write_addr[int];
longint axi_read_fails;  // since the count was last cleared
longint axi_write_fails;

// REQUEST ERROR MONITOR
typedef struct {
  int src;
  int txn;
  int code;
  longint addr;
  longint stamp;
} req_event_t;

req_event_t req_events[$];
longint req_fails;

// IRQ AND FLUSH MONITOR
longint irq_rise;  // cycle irq last went high
bit irq_seen;
bit flush_watch;
longint flush_start;  // cycle of the START write
longint new_in_flush[int];  // requests sent during a flush, by source and txn
longint flush_last_start = -1;  // START of the last watched flush
longint flush_last_end = -1;  // its FLUSH_DONE interrupt, -1 while it runs

function automatic void ras_monitor_reset();
  axi_events.delete();
  axi_read_addr.delete();
  axi_read_failed.delete();
  axi_write_addr.delete();
  axi_read_fails = 0;
  axi_write_fails = 0;
  req_events.delete();
  req_fails = 0;
  irq_seen = 0;
  flush_watch = 0;
  new_in_flush.delete();
  flush_last_start = -1;
  flush_last_end = -1;
  qos_low_weight = QOS_LOW_WEIGHT_RESET;
endfunction

// expected refusal code, or -1 for a request that passes the checks
function automatic int refusal_code(int agent, int op, longint addr, int stash_tgt);
  if (op > REQ_WRITE_STASH || agent >= NUM_AGENTS_TB) return MKH_REQ_ERR_CODE_OPCODE;
  if (agent < NUM_CA && (op == REQ_READ_ONCE || op == REQ_WRITE_PARTIAL)) return MKH_REQ_ERR_CODE_OPCODE;
  if (agent >= NUM_CA && op <= REQ_EVICT) return MKH_REQ_ERR_CODE_OPCODE;
  if (op == REQ_WRITE_STASH && (agent < NUM_CA || stash_tgt >= NUM_CA)) return MKH_REQ_ERR_CODE_STASH;
  if (!in_slice(addr)) return MKH_REQ_ERR_CODE_ADDR;
  if (op == REQ_ATOMIC_ALU || op == REQ_ATOMIC_CAS) return MKH_REQ_ERR_CODE_ATOMIC;
  return -1;
endfunction

// Sampled on the falling edge, where the ports hold what the next rising edge takes.
always @(negedge clk) begin
  int id, key, op, status;
  if (rst) begin
    axi_read_addr.delete();
    axi_read_failed.delete();
    axi_write_addr.delete();
  end else begin
    if (m_axi_arvalid && m_axi_arready) begin
      axi_read_addr[int'(m_axi_arid)] = longint'(m_axi_araddr);
      axi_read_failed[int'(m_axi_arid)] = 0;
    end
    if (m_axi_awvalid && m_axi_awready) axi_write_addr[int'(m_axi_awid)] = longint'(m_axi_awaddr);
    if (m_axi_rvalid && m_axi_rready && m_axi_rresp >= 2) begin
      id = int'(m_axi_rid);
      if (!axi_read_failed[id]) begin
        axi_read_failed[id] = 1;
        axi_read_fails++;
        axi_events.push_back('{id, int'(m_axi_rresp), 0, axi_read_addr[id], now});
      end
    end
    if (m_axi_bvalid && m_axi_bready && m_axi_bresp >= 2) begin
      id = int'(m_axi_bid);
      axi_write_fails++;
      axi_events.push_back('{id, int'(m_axi_bresp), 1, axi_write_addr[id], now});
    end
    if (axi_events.size() > 64) void'(axi_events.pop_front());

    if (m_rsp_valid) begin
      op = int'(m_rsp_flit[RSPO_OP_LSB+:RSPO_OP_W]);
      status = int'(m_rsp_flit[RSPO_STATUS_LSB+:STS_W]);
      key = req_key(int'(m_rsp_flit[RSPO_TGT_LSB+:AGENT_W]), int'(m_rsp_flit[RSPO_TXN_LSB+:TXN_W]));
      if (op == RSPO_COMP && status == STS_REQ_ERR && reqs.exists(key)) begin
        req_fails++;
        req_events.push_back('{reqs[key].agent, reqs[key].txn,
                               refusal_code(reqs[key].agent, reqs[key].op, reqs[key].addr, reqs[key].stash_tgt),
                               reqs[key].addr, now});
        if (req_events.size() > 64) void'(req_events.pop_front());
      end
      if (flush_watch && new_in_flush.exists(key)) begin
        if (op == RSPO_RETRY || (op == RSPO_COMP && status == STS_REQ_ERR)) new_in_flush.delete(key);
        else begin
          fail($sformatf("request of agent %0d txn %0d sent in cycle %0d during the flush got response %0d",
                         reqs[key].agent, reqs[key].txn, new_in_flush[key] - reset_end, op));
          new_in_flush.delete(key);
        end
      end
      // grants decided before START may still be on their way for a few cycles
      if (flush_watch && op == RSPO_GRANT && now > flush_start + 64 && !irq_seen)
        fail($sformatf("CreditGrant in cycle %0d during the flush", now - reset_end));
    end

    if (flush_watch && s_req_valid && s_req_flit[REQ_OP_LSB+:REQ_OP_W] != REQ_EVICT && now > flush_start + 2 &&
        !irq_seen)
      new_in_flush[req_key(int'(s_req_flit[REQ_SRC_LSB+:AGENT_W]), int'(s_req_flit[REQ_TXN_LSB+:TXN_W]))] = now;

    if (irq && !irq_seen) begin
      irq_seen = 1;
      irq_rise = now;
      if (flush_watch && flush_last_end < 0) flush_last_end = now;
    end
  end
end

// LOG CHECKS
function automatic bit [31:0] axi_log_value(axi_event_t e);
  return MKH_AXI_ERR_LOG_VALID_MASK | field(e.write, MKH_AXI_ERR_LOG_WRITE_MASK, MKH_AXI_ERR_LOG_WRITE_SHIFT) |
      field(e.resp, MKH_AXI_ERR_LOG_RESP_MASK, MKH_AXI_ERR_LOG_RESP_SHIFT) |
      field(e.id, MKH_AXI_ERR_LOG_ID_MASK, MKH_AXI_ERR_LOG_ID_SHIFT);
endfunction

function automatic bit [31:0] saturated(longint count);
  return count > COUNT_MAX ? COUNT_MAX : count[31:0];
endfunction

// The log must hold the last error seen at the port. Errors within LOG_SLACK cycles of it may
// have reached the log in the other order, because reads log at R and writes at B.
localparam int LOG_SLACK = 4;

task automatic check_axi_log(string label);
  bit [31:0] log, addr_lo, addr_hi, count;
  bit matched;
  apb_read(MKH_AXI_ERR_LOG, log);
  apb_read(MKH_AXI_ERR_ADDR_LO, addr_lo);
  apb_read(MKH_AXI_ERR_ADDR_HI, addr_hi);
  apb_read(MKH_AXI_ERR_COUNT, count);
  if (count !== (field(saturated(axi_read_fails), MKH_AXI_ERR_COUNT_READS_MASK, MKH_AXI_ERR_COUNT_READS_SHIFT) |
                 field(saturated(axi_write_fails), MKH_AXI_ERR_COUNT_WRITES_MASK, MKH_AXI_ERR_COUNT_WRITES_SHIFT)))
    fail($sformatf("%s: AXI_ERR_COUNT %h, the port showed %0d failed reads and %0d failed writes", label, count,
                   axi_read_fails, axi_write_fails));
  if (axi_events.size() == 0) begin
    if (log !== 0 || addr_lo !== 0 || addr_hi !== 0)
      fail($sformatf("%s: AXI error log %h address %h_%h with no error since the clear", label, log, addr_hi,
                     addr_lo));
    return;
  end
  matched = 0;
  for (int i = axi_events.size() - 1; i >= 0 && !matched; i--) begin
    if (axi_events[i].stamp + LOG_SLACK < axi_events[$].stamp) break;
    if (log === axi_log_value(axi_events[i]) && addr_lo === axi_events[i].addr[31:0] &&
        addr_hi === {16'd0, axi_events[i].addr[47:32]})
      matched = 1;
  end
  if (!matched)
    fail($sformatf("%s: AXI error log %h address %h_%h, expected %h address %h for the %s error of ID %0d", label,
                   log, addr_hi, addr_lo, axi_log_value(axi_events[$]), axi_events[$].addr,
                   axi_events[$].write ? "write" : "read", axi_events[$].id));
endtask

function automatic bit [31:0] req_log_value(req_event_t e);
  return MKH_REQ_ERR_LOG_VALID_MASK | field(e.code, MKH_REQ_ERR_LOG_CODE_MASK, MKH_REQ_ERR_LOG_CODE_SHIFT) |
      field(e.txn, MKH_REQ_ERR_LOG_TXN_MASK, MKH_REQ_ERR_LOG_TXN_SHIFT) |
      field(e.src, MKH_REQ_ERR_LOG_SRC_MASK, MKH_REQ_ERR_LOG_SRC_SHIFT);
endfunction

task automatic check_req_log(string label);
  bit [31:0] log, addr_lo, addr_hi, count;
  req_event_t e;
  apb_read(MKH_REQ_ERR_LOG, log);
  apb_read(MKH_REQ_ERR_ADDR_LO, addr_lo);
  apb_read(MKH_REQ_ERR_ADDR_HI, addr_hi);
  apb_read(MKH_REQ_ERR_COUNT, count);
  if (count !== saturated(req_fails))
    fail($sformatf("%s: REQ_ERR_COUNT %h, the port showed %0d refusals", label, count, req_fails));
  if (req_events.size() == 0) begin
    if (log !== 0 || addr_lo !== 0 || addr_hi !== 0)
      fail($sformatf("%s: request error log %h address %h_%h with no refusal since the clear", label, log, addr_hi,
                     addr_lo));
    return;
  end
  e = req_events[$];
  if (log !== req_log_value(e) || addr_lo !== e.addr[31:0] || addr_hi !== {16'd0, e.addr[47:32]})
    fail($sformatf("%s: request error log %h address %h_%h, expected %h address %h (agent %0d txn %0d code %0d)",
                   label, log, addr_hi, addr_lo, req_log_value(e), e.addr, e.src, e.txn, e.code));
endtask

task automatic clear_axi_logs();
  apb_write(MKH_AXI_ERR_LOG, $urandom());
  apb_write(MKH_AXI_ERR_COUNT, $urandom());
  axi_events.delete();
  axi_read_fails = 0;
  axi_write_fails = 0;
endtask

task automatic clear_req_logs();
  apb_write(MKH_REQ_ERR_LOG, $urandom());
  apb_write(MKH_REQ_ERR_COUNT, $urandom());
  req_events.delete();
  req_fails = 0;
endtask

// IRQ_STATUS must hold exactly these bits, and irq must follow the enables
task automatic expect_irq_status(bit [31:0] bits, string label);
  bit [31:0] enable;
  apb_expect(MKH_IRQ_STATUS, bits, $sformatf("%s, IRQ_STATUS", label));
  apb_read(MKH_IRQ_ENABLE, enable);
  wait_cycles(2);
  if (irq !== ((bits & enable) != 0))
    fail($sformatf("%s: irq is %b with IRQ_STATUS %h and IRQ_ENABLE %h", label, irq, bits, enable));
endtask

task automatic clear_irq_status();
  apb_write(MKH_IRQ_STATUS, IRQ_ALL);
  irq_seen = 0;
endtask

// SETUP HELPERS
// A write can reach memory after its request has completed, so wait for the memory to stay idle.
task automatic wait_memory_quiet();
  int idle_cycles;
  longint start;
  idle_cycles = 0;
  start = now;
  while (idle_cycles < 64 && now - start < 100000) begin
    @(negedge clk);
    idle_cycles = memory.idle() ? idle_cycles + 1 : 0;
  end
  if (idle_cycles < 64) fail("memory still busy 100,000 cycles after traffic stopped");
endtask

task automatic wait_request_credits();
  longint start;
  start = now;
  while (tb_credit_pulses[OUT_REQ] < 8 && now - start < NUM_SETS + 200) @(negedge clk);
  if (tb_credit_pulses[OUT_REQ] < 8)
    fail($sformatf("only %0d request credits %0d cycles after reset", tb_credit_pulses[OUT_REQ], now - start));
endtask

// reset in the middle of a test: the fabric and the model start again from memory
task automatic reset_fabric();
  reset_pulse(3);
  resync_model();
  ras_monitor_reset();
  wait_request_credits();
  wait_cycles(10);
endtask

function automatic bit set_used(int set, int sets[$]);
  foreach (sets[i]) if (sets[i] == set) return 1;
  return 0;
endfunction

// random traffic lines in sets that directed cases do not use
function automatic void set_pool_avoiding(int lines, int sets, int avoid[$]);
  int chosen[$];
  int set;
  pool.delete();
  set = $urandom_range(NUM_SETS - 1, 0);
  while (chosen.size() < sets) begin
    if (!set_used(set, avoid)) chosen.push_back(set);
    set = (set + 1) % NUM_SETS;
  end
  for (int i = 0; i < lines; i++) pool.push_back(line_in_set(chosen[i%sets]));
endfunction

function automatic int next_free_set(int avoid[$]);
  int set;
  do set = line_set(fresh_line()); while (set_used(set, avoid));
  return set;
endfunction

// ERROR INJECTION
typedef struct {
  longint line;
  int set;
  int way;
  int holder;  // sharer left in the entry
  int double_flip;
  int bit_a;
  int bit_b;
  int syndrome;
} inject_case_t;

function automatic bit [31:0] inject_value(int double_flip, int bit_a, int bit_b);
  return MKH_ERR_INJECT_ARM_MASK | field(double_flip, MKH_ERR_INJECT_DOUBLE_MASK, MKH_ERR_INJECT_DOUBLE_SHIFT) |
      field(bit_a, MKH_ERR_INJECT_BIT_A_MASK, MKH_ERR_INJECT_BIT_A_SHIFT) |
      field(bit_b, MKH_ERR_INJECT_BIT_B_MASK, MKH_ERR_INJECT_BIT_B_SHIFT);
endfunction

function automatic bit [31:0] ecc_first_value(inject_case_t c);
  return ecc_log_value(c) | field(c.double_flip, MKH_ECC_LOG_FATAL_MASK, MKH_ECC_LOG_FATAL_SHIFT);
endfunction

function automatic bit [31:0] ecc_log_value(inject_case_t c);
  return MKH_ECC_LOG_VALID_MASK | field(c.syndrome, MKH_ECC_LOG_SYNDROME_MASK, MKH_ECC_LOG_SYNDROME_SHIFT) |
      field(c.way, MKH_ECC_LOG_WAY_MASK, MKH_ECC_LOG_WAY_SHIFT) |
      field(c.set, MKH_ECC_LOG_SET_MASK, MKH_ECC_LOG_SET_SHIFT);
endfunction

// Ways below the target are filled first, so the target entry takes the lowest invalid way.
// Two agents then share the line and one of them evicts with injection armed, so the
// corrupted code word comes from one directory write and no later op of the line precedes it.
task automatic inject_into_entry(int set, int double_flip, int bit_a, int bit_b, output inject_case_t c);
  int key, a, b;
  bit [31:0] rdata;
  c.set = set;
  c.way = $urandom_range(NUM_WAYS > 4 ? 3 : NUM_WAYS - 1, 0);
  c.double_flip = double_flip;
  c.bit_a = bit_a;
  c.bit_b = bit_b;
  c.syndrome = expected_syndrome(bit_a, bit_b, double_flip);
  for (int w = 0; w < c.way; w++) run(other_agent(-1), REQ_READ_UNIQUE, line_in_set(set), key);
  c.line = line_in_set(set);
  a = other_agent(-1);
  b = other_agent(a);
  run(a, REQ_READ_SHARED, c.line, key);
  run(b, REQ_READ_SHARED, c.line, key);
  c.holder = b;
  wait_quiet();
  wait_cycles(64);

  apb_write(MKH_ERR_INJECT, inject_value(double_flip, bit_a, bit_b));
  apb_expect(MKH_ERR_INJECT, inject_value(double_flip, bit_a, bit_b), "ERR_INJECT armed with no directory write");
  run(a, REQ_EVICT, c.line, key);
  wait_cycles(20);
  apb_read(MKH_ERR_INJECT, rdata);
  if (rdata & MKH_ERR_INJECT_ARM_MASK) fail($sformatf("ARM still set after the Evict of line %h", c.line));
endtask

// the next request on the line, checked against the model; an uncorrectable entry is gone
task automatic use_injected_entry(inject_case_t c, string label);
  int key;
  if (c.double_flip) set_state(c.holder, c.line, LST_I);
  flow(other_agent(c.holder), REQ_READ_UNIQUE, c.line, label);
  key = issue(c.holder, REQ_READ_SHARED, c.line);
  wait_done(key);
endtask

task automatic expect_ecc(longint corrected, longint uncorrected, string label);
  apb_expect(MKH_ECC_COUNT, field(saturated(corrected), MKH_ECC_COUNT_CORRECTED_MASK, MKH_ECC_COUNT_CORRECTED_SHIFT) |
             field(saturated(uncorrected), MKH_ECC_COUNT_UNCORRECTED_MASK, MKH_ECC_COUNT_UNCORRECTED_SHIFT),
             $sformatf("%s, ECC_COUNT", label));
endtask

// REGISTER TESTS
// reset values, access types and reserved bits of every register
task automatic test_regs();
  bit [31:0] value;
  bit [31:0] bit_value;
  reg_info_t r;
  build_reg_table();
  expect_reset_values("after reset");

  foreach (reg_table[i]) begin
    r = reg_table[i];
    // ENABLE would move SCRUB_STATUS, so it is checked last
    if (r.offset == MKH_SCRUB_CTRL) r.writable &= ~MKH_SCRUB_CTRL_ENABLE_MASK;
    case (r.kind)
      REG_RW: begin
        apb_write(r.offset, r.offset == MKH_SCRUB_CTRL ? r.writable : '1);
        apb_expect(r.offset, r.writable, $sformatf("%s written with ones", r.name));
        apb_write(r.offset, '0);
        apb_expect(r.offset, '0, $sformatf("%s written with zero", r.name));
        for (int b = 0; b < 32; b++) begin
          bit_value = 32'd1 << b;
          if (r.offset == MKH_SCRUB_CTRL && b == MKH_SCRUB_CTRL_ENABLE_SHIFT) continue;
          apb_write(r.offset, bit_value);
          apb_expect(r.offset, bit_value & r.writable, $sformatf("%s written with bit %0d", r.name, b));
        end
        apb_write(r.offset, r.reset);
        apb_expect(r.offset, r.reset, $sformatf("%s restored", r.name));
      end
      REG_RO: begin
        apb_write(r.offset, ~r.reset);
        apb_expect(r.offset, r.reset, $sformatf("%s after a write of %h", r.name, ~r.reset));
        apb_write(r.offset, $urandom());
        apb_expect(r.offset, r.reset, $sformatf("%s after a random write", r.name));
      end
      REG_W1S: begin
        // bit 0 would start a flush, which is checked below
        apb_write(r.offset, 32'hFFFF_FFFE);
        apb_expect(r.offset, '0, $sformatf("%s after a write without START", r.name));
        apb_expect(MKH_FLUSH_STATUS, '0, "FLUSH_STATUS after a write to FLUSH_CTRL without START");
      end
      default: begin
        apb_write(r.offset, '1);
        apb_expect(r.offset, '0, $sformatf("%s after a write of ones", r.name));
      end
    endcase
  end
  if (irq !== 1'b0) fail("irq high with no event");

  // a flush of an empty directory
  apb_write(MKH_FLUSH_CTRL, MKH_FLUSH_CTRL_START_MASK);
  apb_expect(MKH_FLUSH_CTRL, '0, "FLUSH_CTRL after START");
  wait_flush_done(50 * NUM_SETS, "flush of an empty directory");
  apb_expect(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK, "FLUSH_STATUS after a flush");
  apb_expect(MKH_IRQ_STATUS, MKH_IRQ_FLUSH_DONE_MASK, "IRQ_STATUS after a flush");
  apb_write(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_BUSY_MASK);
  apb_expect(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK, "FLUSH_STATUS after writing BUSY");
  apb_write(MKH_FLUSH_STATUS, '0);
  apb_expect(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK, "FLUSH_STATUS after writing zero");
  apb_write(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK);
  apb_expect(MKH_FLUSH_STATUS, '0, "FLUSH_STATUS after clearing DONE");
  apb_write(MKH_IRQ_STATUS, ~MKH_IRQ_FLUSH_DONE_MASK);
  apb_expect(MKH_IRQ_STATUS, MKH_IRQ_FLUSH_DONE_MASK, "IRQ_STATUS after writing ones to other bits");
  apb_write(MKH_IRQ_STATUS, MKH_IRQ_FLUSH_DONE_MASK);
  expect_reset_values("after the access type checks");
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
  apb_expect(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK, "SCRUB_CTRL with ENABLE");
  wait_cycles(100);
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_RESET);
  apb_read(MKH_SCRUB_STATUS, value);
  if (value == 0) fail("SCRUB_STATUS did not move in 100 idle cycles with scrub enabled");

  // traffic still runs with the registers as they are
  mesh_defaults();
  set_pool_random(16, 4);
  random_traffic(2000);
endtask

task automatic wait_flush_done(int limit, string label);
  bit [31:0] status;
  longint start;
  start = now;
  do begin
    wait_cycles(16);
    apb_read(MKH_FLUSH_STATUS, status);
  end while (!(status & MKH_FLUSH_STATUS_DONE_MASK) && now - start < limit && !test_over);
  if (!(status & MKH_FLUSH_STATUS_DONE_MASK)) fail($sformatf("%s: DONE not set after %0d cycles", label, limit));
  if (status & MKH_FLUSH_STATUS_BUSY_MASK) fail($sformatf("%s: BUSY and DONE set together", label));
endtask

// random accesses at random addresses, idle and under traffic, against a register shadow
bit [31:0] shadow[NUM_REGS];

task automatic random_apb_access(bit under_traffic);
  bit [APB_ADDR_W-1:0] addr;
  bit [31:0] wdata;
  bit write;
  int index;
  addr = 12'($urandom_range(4095, 0));
  if ($urandom_range(1, 0)) addr = reg_table[$urandom_range(NUM_REGS - 1, 0)].offset | 12'($urandom_range(3, 0));
  index = reg_index(addr);
  write = $urandom_range(1, 0);
  if (index < 0) begin
    apb_check_unmapped(write, addr);
    return;
  end
  if (!write) begin
    apb_expect(addr, shadow[index], $sformatf("random read of %s", reg_table[index].name));
    return;
  end

  // nothing that starts an action or changes admission under traffic
  wdata = $urandom();
  case (reg_table[index].offset)
    MKH_QOS: begin
      if (under_traffic) wdata = shadow[index];
      else wdata[23:16] = 8'($urandom_range((NUM_TRK - 2) / 2, 0));
      qos_low_weight = int'(get_field(wdata, MKH_QOS_LOW_WEIGHT_MASK, MKH_QOS_LOW_WEIGHT_SHIFT));
    end
    // the overflow mode may change in mid-traffic, stashing may not
    MKH_FEATURE_CTRL:
    if (under_traffic)
      wdata = (shadow[index] & ~MKH_FEATURE_CTRL_OVERFLOW_MODE_MASK) | (wdata & MKH_FEATURE_CTRL_OVERFLOW_MODE_MASK);
    MKH_SCRUB_CTRL: wdata[0] = 1'b0;
    MKH_ERR_INJECT: wdata[0] = 1'b0;
    MKH_FLUSH_CTRL: wdata[0] = 1'b0;
    default: ;
  endcase
  apb_write(addr, wdata);
  if (reg_table[index].kind == REG_RW) shadow[index] = wdata & reg_table[index].writable;
endtask

task automatic test_apb();
  build_reg_table();
  foreach (reg_table[i]) shadow[i] = reg_table[i].reset;
  for (int i = 0; i < 200; i++) random_apb_access(0);
  // the low class must keep moving under traffic
  apb_write(MKH_QOS, MKH_QOS_RESET);
  shadow[reg_index(MKH_QOS)] = MKH_QOS_RESET;
  qos_low_weight = QOS_LOW_WEIGHT_RESET;
  mesh_defaults();
  set_pool_random(16, 4);
  traffic_on = 1;
  for (int i = 0; i < 200; i++) random_apb_access(1);
  traffic_on = 0;
  drain();
  foreach (reg_table[i]) apb_expect(reg_table[i].offset, shadow[i], $sformatf("%s at the end", reg_table[i].name));
endtask

// unmapped addresses, address bits [1:0], accesses in and right after reset
task automatic test_apb_protocol();
  bit [APB_ADDR_W-1:0] addr;
  bit [31:0] rdata;
  bit slverr;
  build_reg_table();
  apb_other_waits = 0;
  apb_early_errors = 0;

  for (int word = 0; word < 1024; word++) begin
    addr = 12'(word * 4);
    if (reg_index(addr) >= 0) continue;
    apb_check_unmapped(0, addr | 12'($urandom_range(3, 0)));
    apb_check_unmapped(1, addr | 12'($urandom_range(3, 0)));
  end
  expect_reset_values("after writes to every unmapped address");

  // PADDR[1:0] are ignored
  for (int low = 1; low < 4; low++) begin
    apb_expect(MKH_ID | low, MKH_ID_RESET, $sformatf("ID at byte offset %0d", low));
    apb_write(MKH_IRQ_ENABLE | low, 32'h0000_0015);
    apb_expect(MKH_IRQ_ENABLE, 32'h0000_0015, $sformatf("IRQ_ENABLE written at byte offset %0d", low));
    apb_write(MKH_IRQ_ENABLE, MKH_IRQ_ENABLE_RESET);
  end

  // an access held through reset is never taken
  for (int round = 0; round < 2; round++) begin
    @(negedge clk);
    rst = 1'b1;
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = round == 0;
    s_apb_paddr = MKH_IRQ_ENABLE;
    s_apb_pwdata = IRQ_ALL;
    @(negedge clk);
    s_apb_penable = 1'b1;
    // the first reset edge may still show the registered PREADY of before
    @(posedge clk);
    repeat (6) begin
      @(posedge clk);
      if (s_apb_pready !== 1'b0) fail("PREADY high in reset");
    end
    @(negedge clk);
    apb_idle();
    @(negedge clk);
    rst = 1'b0;
    ras_monitor_reset();
    wait_request_credits();
    apb_expect(MKH_IRQ_ENABLE, MKH_IRQ_ENABLE_RESET, "IRQ_ENABLE after a write held through reset");
  end

  // a write, then a read, with the setup phase in cycle 0
  reset_pulse(2);
  apb_write(MKH_QOS, 32'h0001_0003);
  apb_read(MKH_STATUS, rdata);
  if (rdata & MKH_STATUS_INIT_DONE_MASK) fail($sformatf("STATUS reads %h during the init sweep", rdata));
  if (get_field(rdata, MKH_STATUS_SLICE_ID_MASK, MKH_STATUS_SLICE_ID_SHIFT) != slice_id)
    fail($sformatf("STATUS reads %h in the sweep, slice %0d", rdata, slice_id));
  apb_expect(MKH_QOS, 32'h0001_0003, "QOS written in cycle 0");
  wait_request_credits();
  apb_expect(MKH_STATUS, status_value(), "STATUS after the sweep");
  reset_pulse(2);
  apb_access(0, MKH_PARAM1, '0, rdata, slverr);
  if (slverr !== 1'b0 || rdata !== param1_value())
    fail($sformatf("PARAM1 read in cycle 0 gives %h, PSLVERR %b", rdata, slverr));
  wait_request_credits();
  ras_monitor_reset();
  expect_reset_values("after the last reset");
  if (apb_other_waits != 0) fail($sformatf("%0d of %0d accesses did not have exactly one wait state",
                                           apb_other_waits, apb_accesses));
  if (apb_early_errors != 0) fail($sformatf("PSLVERR high before PREADY in %0d cycles", apb_early_errors));
  mesh_defaults();
  set_pool_random(16, 4);
  random_traffic(1000);
endtask

// MEMORY AND REQUEST ERROR LOGS
task automatic test_axi_err_log();
  longint line;
  int a, b, io, key;
  int read_ops[3] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE};
  mesh_quiet_knobs();
  apb_write(MKH_IRQ_ENABLE, '0);
  check_axi_log("after reset");

  // reads, with each beat pattern and with a mixed pair of codes
  for (int kind = 0; kind < 2; kind++)
    foreach (read_ops[i])
      for (int beats = 1; beats <= 4; beats++) begin
        line = fresh_line();
        ref_set_error(line, kind ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
        memory.error_beats_force = beats < 4 ? beats : 3;
        memory.mixed_error_rate = beats == 4 ? 1000 : 0;
        a = read_ops[i] == REQ_READ_ONCE ? io_agent() : other_agent(-1);
        flow(a, read_ops[i], line, $sformatf("%s with read error %0d, beats %0d", op_name(read_ops[i]), kind, beats));
        ref_set_error(line, 0);
        check_axi_log($sformatf("%s read error %0d beats %0d", op_name(read_ops[i]), kind, beats));
        expect_irq_status(MKH_IRQ_AXI_RD_ERR_MASK, "after a read error");
        clear_irq_status();
      end
  memory.error_beats_force = 0;
  memory.mixed_error_rate = 0;

  // writes of each kind
  for (int kind = 0; kind < 2; kind++)
    for (int source = 0; source < 3; source++) begin
      line = fresh_line();
      a = other_agent(-1);
      b = other_agent(a);
      io = io_agent();
      make_owner(a, line, 1);
      ref_set_error(line, kind ? REF_ERR_WR_DECERR : REF_ERR_WR_SLVERR);
      case (source)
        0: run(a, REQ_WRITE_BACK, line, key);
        1: run(b, REQ_READ_SHARED, line, key);
        default: run(io, REQ_WRITE_PARTIAL, line, key);
      endcase
      wait_memory_quiet();
      check_axi_log($sformatf("write error %0d from source %0d", kind, source));
      expect_irq_status(MKH_IRQ_AXI_WR_ERR_MASK, "after a write error");
      clear_irq_status();
    end

  // clearing the log keeps the count, clearing the count keeps the log
  apb_write(MKH_AXI_ERR_LOG, '0);
  axi_events.delete();
  check_axi_log("after a write to AXI_ERR_LOG");
  apb_write(MKH_AXI_ERR_ADDR_LO, '1);
  apb_write(MKH_AXI_ERR_ADDR_HI, '1);
  check_axi_log("after writes to the address registers");
  line = fresh_line();
  ref_set_error(line, REF_ERR_RD_SLVERR);
  flow(io_agent(), REQ_READ_ONCE, line, "ReadOnce with a read error after the log clear");
  check_axi_log("first error after the log clear");
  clear_irq_status();
  apb_write(MKH_AXI_ERR_COUNT, '1);
  axi_read_fails = 0;
  axi_write_fails = 0;
  check_axi_log("after a write to AXI_ERR_COUNT");

  // EXOKAY is success
  clear_axi_logs();
  memory.exokay_rate = 1000;
  for (int i = 0; i < 8; i++) flow(other_agent(-1), REQ_READ_SHARED, fresh_line(), "ReadShared answered EXOKAY");
  memory.exokay_rate = 50;
  check_axi_log("after EXOKAY answers");
  expect_irq_status(0, "after EXOKAY answers");
endtask

task automatic refuse_and_check(int agent, int op, longint addr, int expected_code, string label);
  int key;
  if (op == REQ_ATOMIC_ALU || op == REQ_ATOMIC_CAS)
    key = issue_atomic(agent, op == REQ_ATOMIC_CAS, addr, AMO_ADD, AMO_SIZE_64);
  else key = issue(agent, op, addr >> OFFSET_W, -1, '1, '0, 1);
  wait_done(key);
  wait_cycles(4);
  if (req_events.size() == 0 || req_events[$].code != expected_code)
    fail($sformatf("%s: the testbench expects code %0d, computed %0d", label, expected_code,
                   req_events.size() ? req_events[$].code : -1));
  check_req_log(label);
endtask

function automatic longint outside_addr(longint line);
  return ((line ^ longint'($urandom_range(15, 1))) << OFFSET_W) | longint'($urandom_range(63, 0));
endfunction

task automatic test_req_err_log();
  longint line;
  mesh_quiet_knobs();
  apb_write(MKH_IRQ_ENABLE, '0);
  check_req_log("after reset");
  line = fresh_line();
  refuse_and_check(other_agent(-1), REQ_READ_ONCE, line << OFFSET_W | 7, MKH_REQ_ERR_CODE_OPCODE,
                   "ReadOnce from a caching agent");
  expect_irq_status(MKH_IRQ_REQ_ERR_MASK, "after a refusal");
  refuse_and_check(io_agent(), REQ_READ_SHARED, fresh_line() << OFFSET_W, MKH_REQ_ERR_CODE_OPCODE,
                   "ReadShared from an I/O agent");
  for (int op = REQ_WRITE_STASH + 1; op < 16; op++)
    refuse_and_check(op % 2 ? io_agent() : other_agent(-1), op, fresh_line() << OFFSET_W | 1,
                     MKH_REQ_ERR_CODE_OPCODE, $sformatf("opcode %0d", op));
  for (int op = REQ_READ_SHARED; op <= REQ_EVICT; op++)
    refuse_and_check(other_agent(-1), op, outside_addr(fresh_line()), MKH_REQ_ERR_CODE_ADDR,
                     $sformatf("%s outside the slice", op_name(op)));
  refuse_and_check(io_agent(), REQ_WRITE_PARTIAL, outside_addr(fresh_line()), MKH_REQ_ERR_CODE_ADDR,
                   "WritePartial outside the slice");

  // the check order: opcode, address, atomic
  refuse_and_check(io_agent(), REQ_READ_UNIQUE, outside_addr(fresh_line()), MKH_REQ_ERR_CODE_OPCODE,
                   "ReadUnique from an I/O agent outside the slice");
  refuse_and_check(other_agent(-1), REQ_ATOMIC_ALU, outside_addr(fresh_line()) & ~64'h7, MKH_REQ_ERR_CODE_ADDR,
                   "AtomicAlu outside the slice");
  refuse_and_check(io_agent(), REQ_ATOMIC_CAS, (fresh_line() << OFFSET_W) | 2, MKH_REQ_ERR_CODE_ATOMIC,
                   "misaligned AtomicCas");
  refuse_and_check(other_agent(-1), REQ_ATOMIC_ALU, (fresh_line() << OFFSET_W) | 3, MKH_REQ_ERR_CODE_ATOMIC,
                   "misaligned AtomicAlu");

  // clearing the log keeps the count, clearing the count keeps the log
  apb_write(MKH_REQ_ERR_ADDR_LO, '1);
  apb_write(MKH_REQ_ERR_ADDR_HI, '1);
  check_req_log("after writes to the address registers");
  apb_write(MKH_REQ_ERR_LOG, '0);
  req_events.delete();
  check_req_log("after a write to REQ_ERR_LOG");
  apb_write(MKH_REQ_ERR_COUNT, '0);
  req_fails = 0;
  check_req_log("after a write to REQ_ERR_COUNT");
  refuse_and_check(other_agent(-1), REQ_WRITE_PARTIAL, fresh_line() << OFFSET_W, MKH_REQ_ERR_CODE_OPCODE,
                   "first refusal after the clears");
  expect_irq_status(MKH_IRQ_REQ_ERR_MASK, "at the end");
  clear_irq_status();
endtask

// every log and count against the ports under random traffic with errors
task automatic test_err_logs_random();
  longint line;
  mesh_defaults();
  apb_write(MKH_IRQ_ENABLE, '0);
  set_pool_random(40, 10);
  ref_set_error(pool[0], REF_ERR_RD_SLVERR);
  ref_set_error(pool[1], REF_ERR_RD_DECERR);
  ref_set_error(pool[2], REF_ERR_WR_SLVERR);
  ref_set_error(pool[3], REF_ERR_WR_DECERR);
  ref_set_error(pool[4], REF_ERR_RD_DECERR | REF_ERR_WR_SLVERR);
  memory.mixed_error_rate = 300;
  weight_atomic = 2;
  for (int round = 0; round < 3; round++) begin
    traffic_on = 1;
    for (int i = 0; i < 8; i++) begin
      wait_cycles($urandom_range(600, 100));
      // one of each kind on a line of its own as well, so that every round has all three
      case (i % 4)
        0: void'(issue(io_agent(), REQ_READ_SHARED, fresh_line(), -1, '1, '0, 1));
        1: begin
          line = fresh_line();
          ref_set_error(line, REF_ERR_WR_SLVERR);
          void'(issue(io_agent(), REQ_WRITE_PARTIAL, line, -1, random_mask(), random_line()));
        end
        2: begin
          line = fresh_line();
          ref_set_error(line, REF_ERR_RD_DECERR);
          void'(issue(io_agent(), REQ_READ_ONCE, line));
        end
        default: ;
      endcase
    end
    traffic_on = 0;
    drain();
    wait_memory_quiet();
    check_axi_log($sformatf("round %0d", round));
    check_req_log($sformatf("round %0d", round));
    if (axi_read_fails == 0 || axi_write_fails == 0 || req_fails == 0)
      fail($sformatf("round %0d: %0d failed reads, %0d failed writes and %0d refusals, every kind is needed", round,
                     axi_read_fails, axi_write_fails, req_fails));
    expect_irq_status(MKH_IRQ_AXI_RD_ERR_MASK | MKH_IRQ_AXI_WR_ERR_MASK | MKH_IRQ_REQ_ERR_MASK,
                      $sformatf("round %0d", round));
    clear_irq_status();
    if (round == 1) begin
      clear_axi_logs();
      clear_req_logs();
    end
  end
  memory.mixed_error_rate = 0;
endtask

// COUNT PRELOAD
// With +count_preload a saturation test writes the counts it drives to a value close to
// 0xFFFF from the testbench before its events start, so that only the last events before
// saturation and those past it run. Counting from zero at the specification's width is
// checked in the count's own unit bench.
localparam int PRELOAD_GAP = 256;  // events from the preloaded value to 0xFFFF

typedef enum {
  COUNT_CE,
  COUNT_UE,
  COUNT_AXI_RD,
  COUNT_AXI_WR,
  COUNT_REQ
} ras_count_t;

function automatic bit count_preload();
  return $test$plusargs("count_preload");
endfunction

// Written at a falling edge while no event of the count is in flight.
task automatic preload_count(ras_count_t which, longint value);
`ifdef GATE_LEVEL
  fail("the count preload writes RTL registers, which a netlist does not keep");
`else
  // The count's checker would see the count move without an event, so the RAS unit's
  // assertions rest for the cycle of the write. Nothing else runs at that time.
  $assertkill(0, dut.u_ras);
  @(negedge clk);
  case (which)
    COUNT_CE: dut.u_ras.u_ce_count.count_reg = value[15:0];
    COUNT_UE: dut.u_ras.u_ue_count.count_reg = value[15:0];
    COUNT_AXI_RD: dut.u_ras.u_axi_rd_count.count_reg = value[15:0];
    COUNT_AXI_WR: dut.u_ras.u_axi_wr_count.count_reg = value[15:0];
    default: dut.u_ras.u_req_count.count_reg = value[15:0];
  endcase
  @(posedge clk);
  @(negedge clk);
  $asserton(0, dut.u_ras);
`endif
endtask

// counts stop at 0xFFFF while the logs go on
task automatic test_err_count_saturate();
  longint target;
  longint line;
  int agent;
  mesh_quiet_knobs();
  apb_write(MKH_IRQ_ENABLE, '0);
  target = longint'(COUNT_MAX) + 40;
  if (count_preload()) begin
    preload_count(COUNT_REQ, longint'(COUNT_MAX) - PRELOAD_GAP);
    preload_count(COUNT_AXI_RD, longint'(COUNT_MAX) - PRELOAD_GAP);
    preload_count(COUNT_AXI_WR, longint'(COUNT_MAX) - PRELOAD_GAP);
    req_fails = longint'(COUNT_MAX) - PRELOAD_GAP;
    axi_read_fails = req_fails;
    axi_write_fails = req_fails;
    check_req_log("after the count preload");
    check_axi_log("after the count preload");
  end

  // refusals: opcodes the sender's kind may not send
  while (req_fails < target && !test_over) begin
    agent = $urandom_range(NUM_AGENTS_TB - 1, 0);
    if (out_total[OUT_REQ] < 16 && outstanding[agent] < 4)
      void'(issue(agent, agent < NUM_CA ? REQ_READ_ONCE : REQ_READ_SHARED, fresh_line(), -1, '1, '0, 1));
    @(negedge clk);
  end
  wait_quiet();
  check_req_log("after more than 0xFFFF refusals");

  // failed reads and writes, from I/O agents on lines that fail both
  memory.read_latency = 4;
  memory.ready_rate = 1000;
  memory.b_delay_max = 2;
  set_pool_random(256, 64);
  foreach (pool[i]) ref_set_error(pool[i], i % 2 ? REF_ERR_RD_SLVERR | REF_ERR_WR_DECERR :
                                               REF_ERR_RD_DECERR | REF_ERR_WR_SLVERR);
  while ((axi_read_fails < target || axi_write_fails < target) && !test_over) begin
    agent = NUM_CA + $urandom_range(NUM_IO - 1, 0);
    line = pool[$urandom_range(pool.size() - 1, 0)];
    if (out_total[OUT_REQ] < 16 && outstanding[agent] < RETRIES_PER_CLASS && get_line(agent, line).busy_txn < 0) begin
      if (axi_write_fails < target && (axi_read_fails >= target || $urandom_range(1, 0)))
        void'(issue(agent, REQ_WRITE_PARTIAL, line, -1, '1, random_line()));
      else void'(issue(agent, REQ_READ_ONCE, line));
    end
    @(negedge clk);
  end
  wait_quiet();
  wait_memory_quiet();
  check_axi_log("after more than 0xFFFF failed reads and writes");
  memory.read_latency = 40;
endtask

// ERROR INJECTION
task automatic test_ecc_inject();
  inject_case_t c;
  int bit_a, bit_b;
  longint corrected, uncorrected;
  bit [31:0] rdata;
  bit [31:0] first_log;
  string label;
  int used_sets[$];
  int key;
  mesh_quiet_knobs();
  apb_write(MKH_IRQ_ENABLE, '0);
  first_log = 0;
  corrected = 0;
  uncorrected = 0;
  $display("directory code word: %0d entry bits, %0d check bits", RAS_ENTRY_W, ecc_r() + 1);

  for (int round = 0; round < 12; round++) begin
    // every bit class: entry bits, Hamming check bits, the overall parity bit
    case (round % 4)
      0: bit_a = $urandom_range(RAS_ENTRY_W - 1, 0);
      1: bit_a = RAS_ENTRY_W + $urandom_range(ecc_r() - 1, 0);
      2: bit_a = code_w() - 1;
      default: bit_a = $urandom_range(code_w() - 1, 0);
    endcase
    do bit_b = $urandom_range(code_w() - 1, 0); while (bit_b == bit_a);
    inject_into_entry(next_free_set(used_sets), round % 2, bit_a, bit_b, c);
    used_sets.push_back(c.set);
    label = $sformatf("%s error at bits %0d and %0d, set %0d way %0d", c.double_flip ? "double" : "single",
                      bit_a, bit_b, c.set, c.way);
    expect_ecc(corrected, uncorrected, $sformatf("%s, before the entry is read", label));
    use_injected_entry(c, label);
    if (c.double_flip) uncorrected++;
    else corrected++;
    expect_ecc(corrected, uncorrected, label);
    apb_expect(c.double_flip ? MKH_ECC_UE_LOG : MKH_ECC_CE_LOG, ecc_log_value(c), $sformatf("%s, log", label));
    if (first_log == 0) first_log = ecc_first_value(c);
    apb_expect(MKH_ECC_FIRST_LOG, first_log, $sformatf("%s, first log", label));
    // the first log starts again after a clear, halfway through
    if (round == 5) begin
      apb_write(MKH_ECC_FIRST_LOG, '1);
      apb_expect(MKH_ECC_FIRST_LOG, '0, "ECC_FIRST_LOG after a write");
      first_log = 0;
    end
    expect_irq_status(c.double_flip ? MKH_IRQ_ECC_UE_MASK : MKH_IRQ_ECC_CE_MASK, label);
    clear_irq_status();
  end

  // a bit position past the code word flips nothing but still takes the arm
  bit_a = code_w() + $urandom_range(127 - code_w(), 0);
  inject_into_entry(next_free_set(used_sets), 0, bit_a, 0, c);
  used_sets.push_back(c.set);
  c.double_flip = 0;
  use_injected_entry(c, $sformatf("injection at bit %0d past the code word", bit_a));
  expect_ecc(corrected, uncorrected, "after an injection past the code word");

  // the logs clear apart from the counts
  apb_write(MKH_ECC_CE_LOG, '1);
  apb_write(MKH_ECC_UE_LOG, '1);
  apb_expect(MKH_ECC_CE_LOG, '0, "ECC_CE_LOG after a write");
  apb_expect(MKH_ECC_UE_LOG, '0, "ECC_UE_LOG after a write");
  apb_expect(MKH_ECC_FIRST_LOG, first_log, "ECC_FIRST_LOG after writes to the other logs");
  expect_ecc(corrected, uncorrected, "after the log writes");
  apb_write(MKH_ECC_COUNT, '0);
  corrected = 0;
  uncorrected = 0;
  expect_ecc(0, 0, "after a write to ECC_COUNT");

  // irq from an uncorrectable error with the reset enables
  apb_write(MKH_IRQ_ENABLE, MKH_IRQ_ENABLE_RESET);
  inject_into_entry(next_free_set(used_sets), 1, 0, RAS_ENTRY_W, c);
  used_sets.push_back(c.set);
  use_injected_entry(c, "double error with the reset enables");
  expect_ecc(0, 1, "double error with the reset enables");
  apb_expect(MKH_ECC_UE_LOG, ecc_log_value(c), "double error with the reset enables, log");
  expect_irq_status(MKH_IRQ_ECC_UE_MASK, "double error with the reset enables");
  if (!irq_seen) fail("irq never rose for an uncorrectable error");
  clear_irq_status();

  // ARM written during the sweep waits for the first entry write
  drain();
  reset_pulse(2);
  apb_write(MKH_ERR_INJECT, inject_value(0, 5, 0));
  resync_model();
  ras_monitor_reset();
  wait_request_credits();
  wait_cycles(16);
  apb_read(MKH_ERR_INJECT, rdata);
  if (!(rdata & MKH_ERR_INJECT_ARM_MASK)) fail("the init sweep took the injection armed in cycle 0");
  apb_write(MKH_IRQ_ENABLE, '0);

  // the first entry write, a miss into an empty set, takes it, and the second request finds it
  c.line = fresh_line();
  c.set = line_set(c.line);
  c.way = 0;
  c.syndrome = expected_syndrome(5, 0, 0);
  c.double_flip = 0;
  c.bit_a = 5;
  run(other_agent(-1), REQ_READ_SHARED, c.line, key);
  wait_quiet();
  wait_cycles(64);
  apb_expect(MKH_ERR_INJECT, '0, "ERR_INJECT after the first entry write", MKH_ERR_INJECT_ARM_MASK);
  flow(other_agent(-1), REQ_READ_SHARED, c.line, "ReadShared of the entry written with the armed injection");
  expect_ecc(1, 0, "injection armed during the sweep");
  apb_expect(MKH_ECC_CE_LOG, ecc_log_value(c), "injection armed during the sweep, log");
  apb_expect(MKH_ECC_FIRST_LOG, ecc_first_value(c), "injection armed during the sweep, first log");
endtask

// SCRUB
function automatic longint scrub_position(bit [31:0] status);
  return longint'(get_field(status, MKH_SCRUB_STATUS_PASSES_MASK, MKH_SCRUB_STATUS_PASSES_SHIFT)) * NUM_SETS +
      longint'(get_field(status, MKH_SCRUB_STATUS_NEXT_SET_MASK, MKH_SCRUB_STATUS_NEXT_SET_SHIFT));
endfunction

// Polls SCRUB_STATUS until scrub has moved by the given number of sets.
task automatic scrub_advance(longint sets, longint limit, string label);
  bit [31:0] status;
  longint start_position, last_position, position;
  longint start;
  apb_read(MKH_SCRUB_STATUS, status);
  start_position = scrub_position(status);
  last_position = start_position;
  position = start_position;
  start = now;
  while (position - start_position < sets && !test_over) begin
    wait_cycles(200);
    apb_read(MKH_SCRUB_STATUS, status);
    position = scrub_position(status);
    if (position < last_position) fail($sformatf("%s: scrub went back from %0d to %0d", label, last_position,
                                                 position));
    last_position = position;
    if (now - start > limit) begin
      fail($sformatf("%s: scrub moved %0d of %0d sets in %0d cycles", label, position - start_position, sets,
                     now - start));
      break;
    end
  end
  $display("%s: scrub moved %0d sets in %0d cycles", label, position - start_position, now - start);
endtask

// With nothing else in the directory, scrub issues one op and then waits INTERVAL times 256
// cycles. The lower bound allows 64 cycles per op for the op itself.
task automatic scrub_idle_rate(int interval, longint cycles, bit [31:0] resume_status);
  bit [31:0] status;
  longint first, position, most, least;
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK | field(interval, MKH_SCRUB_CTRL_INTERVAL_MASK,
                                                               MKH_SCRUB_CTRL_INTERVAL_SHIFT));
  apb_read(MKH_SCRUB_STATUS, status);
  first = scrub_position(status);
  if (first < scrub_position(resume_status) || first > scrub_position(resume_status) + 2)
    fail($sformatf("INTERVAL %0d: scrub at %0d right after ENABLE, it stopped at %0d", interval, first,
                   scrub_position(resume_status)));
  wait_cycles(int'(cycles));
  apb_read(MKH_SCRUB_STATUS, status);
  position = scrub_position(status);
  most = cycles / (interval * 256) + 2;
  least = cycles / (interval * 256 + 64) - 1;
  $display("INTERVAL %0d: scrub moved %0d sets in %0d idle cycles", interval, position - first, cycles);
  if (position - first > most || position - first < least)
    fail($sformatf("INTERVAL %0d: scrub moved %0d sets in %0d idle cycles, expected %0d to %0d", interval,
                   position - first, cycles, least, most));
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_RESET & ~MKH_SCRUB_CTRL_ENABLE_MASK);
endtask

task automatic test_scrub();
  inject_case_t cases[$];
  inject_case_t c;
  int used_sets[$];
  int bit_a, bit_b, last_ce, last_ue, first;
  longint corrected, uncorrected, offset, best_ce, best_ue, least;
  bit [31:0] status;
  int start_set;
  mesh_quiet_knobs();
  apb_write(MKH_IRQ_ENABLE, '0);
  apb_expect(MKH_SCRUB_STATUS, '0, "SCRUB_STATUS before scrub is enabled");

  // errors in sets that traffic leaves alone
  corrected = 0;
  uncorrected = 0;
  for (int i = 0; i < 8; i++) begin
    bit_a = $urandom_range(code_w() - 1, 0);
    do bit_b = $urandom_range(code_w() - 1, 0); while (bit_b == bit_a);
    inject_into_entry(next_free_set(used_sets), i % 3 == 2, bit_a, bit_b, c);
    used_sets.push_back(c.set);
    cases.push_back(c);
    if (c.double_flip) uncorrected++;
    else corrected++;
  end
  expect_ecc(0, 0, "before scrub");
  apb_expect(MKH_SCRUB_STATUS, '0, "SCRUB_STATUS with scrub disabled");

  // one pass under traffic, taking every free cycle
  mesh_defaults();
  set_pool_avoiding(48, 12, used_sets);
  traffic_on = 1;
  apb_read(MKH_SCRUB_STATUS, status);
  start_set = int'(get_field(status, MKH_SCRUB_STATUS_NEXT_SET_MASK, MKH_SCRUB_STATUS_NEXT_SET_SHIFT));
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
  scrub_advance(NUM_SETS + 1, 200 * longint'(NUM_SETS), "first pass under traffic");
  traffic_on = 0;
  drain();

  // every error reported once, the first and the last of each kind in scrub order
  expect_ecc(corrected, uncorrected, "after one scrub pass");
  best_ce = -1;
  best_ue = -1;
  least = NUM_SETS;
  last_ce = -1;
  last_ue = -1;
  first = -1;
  foreach (cases[i]) begin
    offset = (cases[i].set - start_set + NUM_SETS) % NUM_SETS;
    if (cases[i].double_flip && offset > best_ue) begin
      best_ue = offset;
      last_ue = i;
    end
    if (!cases[i].double_flip && offset > best_ce) begin
      best_ce = offset;
      last_ce = i;
    end
    if (offset < least) begin
      least = offset;
      first = i;
    end
  end
  apb_expect(MKH_ECC_CE_LOG, ecc_log_value(cases[last_ce]), "ECC_CE_LOG after one pass");
  apb_expect(MKH_ECC_UE_LOG, ecc_log_value(cases[last_ue]), "ECC_UE_LOG after one pass");
  apb_expect(MKH_ECC_FIRST_LOG, ecc_first_value(cases[first]), "ECC_FIRST_LOG after one pass");
  expect_irq_status(MKH_IRQ_ECC_CE_MASK | MKH_IRQ_ECC_UE_MASK, "after one scrub pass");
  clear_irq_status();

  // rewritten rows report nothing on the next pass or on use
  scrub_advance(NUM_SETS + 1, 200 * longint'(NUM_SETS), "second pass");
  expect_ecc(corrected, uncorrected, "after the second pass");
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_RESET);
  mesh_quiet_knobs();
  foreach (cases[i]) use_injected_entry(cases[i], $sformatf("%s error scrubbed in set %0d way %0d",
                                                            cases[i].double_flip ? "double" : "single",
                                                            cases[i].set, cases[i].way));
  expect_ecc(corrected, uncorrected, "after using the scrubbed entries");

  // disabled, scrub stays where it is, and it resumes there at the rate INTERVAL gives
  apb_read(MKH_SCRUB_STATUS, status);
  wait_cycles(1000);
  apb_expect(MKH_SCRUB_STATUS, status, "SCRUB_STATUS with scrub disabled again");
  scrub_idle_rate(1, 256 * 12, status);
  apb_read(MKH_SCRUB_STATUS, status);
  scrub_idle_rate(3, 768 * 6, status);
endtask

// FLUSH
task automatic watch_flush_start();
  new_in_flush.delete();
  irq_seen = 0;
  apb_write(MKH_FLUSH_CTRL, MKH_FLUSH_CTRL_START_MASK);
  flush_start = now;
  flush_watch = 1;
  flush_last_start = now;
  flush_last_end = -1;
endtask

task automatic wait_flush_irq(int limit, string label);
  longint start;
  start = now;
  while (!irq_seen && now - start < limit && !test_over) @(negedge clk);
  if (!irq_seen) fail($sformatf("%s: no FLUSH_DONE interrupt after %0d cycles", label, limit));
endtask

bit cached_at_start[longint];  // lines some agent held when the flush started

// requests sent up to this many cycles before DONE may be admitted after it
localparam int FLUSH_ADMIT_SLACK = 32;

// A granted request reaching admission while a flush runs gets RetryAck and is granted again.
function automatic bit flush_may_retry(longint sent);
  if (flush_last_start < 0 || sent + FLUSH_ADMIT_SLACK < flush_last_start) return 0;
  return flush_last_end < 0 || sent <= flush_last_end;
endfunction

// Requests open during a watched flush have their bounds counted from its end, and Evicts
// are taken only every other cycle while it runs.
function automatic longint flush_allowance(longint first_send, bit evict);
  if (flush_last_start < 0 || (flush_last_end >= 0 && first_send > flush_last_end)) return 0;
  return evict ? 8 : bound_flush();
endfunction

task automatic close_flush_watch(string label);
  foreach (new_in_flush[key])
    if (new_in_flush[key] + FLUSH_ADMIT_SLACK > irq_rise) new_in_flush.delete(key);
  wait_cycles(2000);
  foreach (new_in_flush[key])
    fail($sformatf("%s: request of agent %0d txn %0d sent in cycle %0d during the flush got no RetryAck", label,
                   key / 256, key % 256, new_in_flush[key] - reset_end));
  new_in_flush.delete();
  flush_watch = 0;
endtask

// no agent holds a line that no request reached after the flush, and the next request on it
// is answered from memory without a snoop
task automatic check_flushed(longint excluded[$], string label);
  longint flushed[$];
  int bad, key, agent, cached;
  foreach (pool[i]) if (!(pool[i] inside {excluded}) && !(pool[i] inside {flushed})) flushed.push_back(pool[i]);
  bad = 0;
  foreach (flushed[i])
    for (int a = 0; a < NUM_CA; a++)
      if (get_line(a, flushed[i]).state != LST_I) begin
        bad++;
        if (bad <= 5) fail($sformatf("%s: agent %0d holds line %h in state %0d", label, a, flushed[i],
                                     get_line(a, flushed[i]).state));
      end
  if (memory.check_memory() != 0) fail($sformatf("%s: memory differs from the model", label));
  cached = 0;
  foreach (flushed[i]) if (cached_at_start.exists(flushed[i])) cached++;
  foreach (flushed[i]) begin
    agent = i % 3 == 2 ? io_agent() : other_agent(-1);
    flow(agent, agent < NUM_CA ? REQ_READ_UNIQUE : REQ_READ_ONCE, flushed[i], $sformatf("%s, line %h", label,
                                                                                        flushed[i]));
  end
  $display("%s: %0d lines checked after the flush, %0d of them cached at START, %0d left out", label,
           flushed.size(), cached, pool.size() - flushed.size());
  if (cached == 0) fail($sformatf("%s: no line cached at START was left to check", label));
endtask

// Traffic runs on the whole pool before START and on its first half during the flush, so the
// second half keeps lines that were cached and that no retried request reaches afterwards.
task automatic flush_under_traffic(int warmup, string label, bit with_scrub = 0);
  longint excluded[$];
  longint whole[$];
  bit [31:0] status;
  bit [31:0] scrub_before;
  bit [31:0] scrub_after;
  apb_write(MKH_IRQ_ENABLE, MKH_IRQ_FLUSH_DONE_MASK);
  if (with_scrub) apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
  whole = pool;
  traffic_on = 1;
  wait_cycles(warmup);
  pool = whole[0:whole.size()/2-1];
  cached_at_start.delete();
  foreach (lines[key]) if (lines[key].state != LST_I) cached_at_start[longint'(key[47:0])] = 1;
  watch_flush_start();
  apb_read(MKH_FLUSH_STATUS, status);
  if (!(status & MKH_FLUSH_STATUS_BUSY_MASK) && !irq_seen)
    fail($sformatf("%s: FLUSH_STATUS %h right after START", label, status));
  if (status & MKH_FLUSH_STATUS_DONE_MASK && !irq_seen) fail($sformatf("%s: DONE set right after START", label));
  // START while BUSY is ignored
  apb_write(MKH_FLUSH_CTRL, MKH_FLUSH_CTRL_START_MASK);

  // scrub pauses while the flush runs
  if (with_scrub) begin
    apb_read(MKH_SCRUB_STATUS, scrub_before);
    wait_cycles(100);
    apb_read(MKH_SCRUB_STATUS, scrub_after);
    apb_read(MKH_FLUSH_STATUS, status);
    if (!(status & MKH_FLUSH_STATUS_BUSY_MASK) || irq_seen)
      $display("%s: the flush ended within 100 cycles, scrub pause not checked", label);
    else if (scrub_after != scrub_before)
      fail($sformatf("%s: scrub moved from %h to %h while the flush was busy", label, scrub_before, scrub_after));
  end
  wait_flush_irq(200 * NUM_SETS + 200000, label);
  traffic_on = 0;
  foreach (reqs[key]) if (reqs[key].phase != RQ_DONE) excluded.push_back(reqs[key].line);
  apb_expect(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK, $sformatf("%s, FLUSH_STATUS at the interrupt", label));
  close_flush_watch(label);
  wait_quiet();
  wait_memory_quiet();
  apb_expect(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK, $sformatf("%s, no second flush", label));
  pool = whole;
  check_flushed(excluded, label);
  if (with_scrub) begin
    scrub_advance(4, 100000, $sformatf("%s, scrub after the flush", label));
    apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_RESET);
  end
  apb_write(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK);
  clear_irq_status();
endtask

task automatic test_flush();
  mesh_defaults();
  withhold_rate = 0;
  set_pool_random(128, 32);
  if ($test$plusargs("amo")) weight_atomic = 2;
  for (int round = 0; round < 3; round++) begin
    flush_under_traffic(1000 + 1000 * round, $sformatf("flush %0d", round), round == 1);
    random_traffic(2000);
  end
endtask

task automatic test_reset_mid_flush();
  bit [31:0] status;
  mesh_defaults();
  withhold_rate = 0;
  set_pool_random(64, 16);
  build_reg_table();
  for (int round = 0; round < 3; round++) begin
    traffic_on = 1;
    wait_cycles(1500);
    apb_write(MKH_IRQ_ENABLE, MKH_IRQ_FLUSH_DONE_MASK);
    watch_flush_start();
    wait_cycles($urandom_range(NUM_SETS, 5));
    apb_read(MKH_FLUSH_STATUS, status);
    if (!(status & MKH_FLUSH_STATUS_BUSY_MASK))
      $display("round %0d: the flush had ended before the reset, FLUSH_STATUS %h", round, status);
    traffic_on = 0;
    reset_fabric();
    expect_reset_values($sformatf("reset in a flush, round %0d", round));
    random_traffic(1500);
    drain();
  end
  // a whole flush after the resets
  flush_under_traffic(1000, "flush after the resets");
endtask

task automatic test_reset_mid_scrub();
  bit [31:0] status;
  mesh_defaults();
  set_pool_random(32, 8);
  build_reg_table();
  for (int round = 0; round < 3; round++) begin
    apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
    traffic_on = 1;
    wait_cycles($urandom_range(3000, 300));
    apb_read(MKH_SCRUB_STATUS, status);
    if (status == 0) fail($sformatf("round %0d: scrub had not moved before the reset", round));
    traffic_on = 0;
    reset_fabric();
    expect_reset_values($sformatf("reset in a scrub pass, round %0d", round));
    random_traffic(1000);
    apb_expect(MKH_SCRUB_STATUS, '0, "SCRUB_STATUS under traffic after the reset");
    drain();
    scrub_idle_rate(1, 256 * 4, 0);
  end
endtask

// QOS
task automatic set_qos(int low_weight, int high_reserve);
  apb_write(MKH_QOS, field(low_weight, MKH_QOS_LOW_WEIGHT_MASK, MKH_QOS_LOW_WEIGHT_SHIFT) |
            field(high_reserve, MKH_QOS_HIGH_RESERVE_MASK, MKH_QOS_HIGH_RESERVE_SHIFT));
  qos_low_weight = low_weight;
endtask

// ReadOnce of one class against a slow memory, which leaves no entry that would need a victim;
// returns the most reads open at once
task automatic class_burst(int qos, int count, output int most_reads);
  int keys[$];
  int agent;
  memory.max_reads_seen = 0;
  for (int i = 0; i < count; i++) begin
    agent = io_agent();
    while (outstanding[agent] >= RETRIES_PER_CLASS) begin
      wait_cycles(1);
      agent = io_agent();
    end
    keys.push_back(issue(agent, REQ_READ_ONCE, fresh_line(), qos));
    if (i % 8 == 7) wait_cycles(1);
  end
  foreach (keys[i]) wait_done(keys[i], 800000);
  most_reads = memory.max_reads_seen;
endtask

task automatic test_qos_weights();
  int weights[6] = '{0, 1, 2, 7, 15, 4};
  int keys[$];
  int agent, checks_before, most, limit, reserve, request_trackers;
  memory.read_latency = 300;
  mesh_defaults();
  withhold_rate = 0;

  // grant order under each weight, checked by the mirror
  foreach (weights[w]) begin
    // the streak of high grants carries over from the last round, as in the hardware
    set_qos(weights[w], 2);
    checks_before = qos_checks;
    keys.delete();
    for (int i = 0; i < 3 * NUM_TRK; i++) begin
      do agent = $urandom_range(NUM_AGENTS_TB - 1, 0); while (outstanding[agent] >= RETRIES_PER_CLASS);
      if (agent < NUM_CA) keys.push_back(issue(agent, REQ_READ_SHARED, fresh_line(), $urandom_range(1, 0)));
      else keys.push_back(issue(agent, REQ_READ_ONCE, fresh_line(), $urandom_range(1, 0)));
      if (i % 8 == 7) wait_cycles(1);
    end
    foreach (keys[i]) wait_done(keys[i], 800000);
    wait_quiet();
    $display("LOW_WEIGHT %0d: %0d grants checked", weights[w], qos_checks - checks_before);
    if (qos_checks == checks_before) fail($sformatf("LOW_WEIGHT %0d: no CreditGrant was seen", weights[w]));
  end

  // HIGH_RESERVE bounds the trackers that low-class reads can hold
  request_trackers = NUM_TRK - 2;
  limit = (MAX_RD < request_trackers ? MAX_RD : request_trackers) / 2;
  for (int w = 0; w < 3; w++) begin
    reserve = w == 0 ? request_trackers - 1 : w == 1 ? request_trackers - limit : 0;
    set_qos(QOS_LOW_WEIGHT_RESET, reserve);
    class_burst(QOS_LOW, 3 * NUM_TRK, most);
    $display("HIGH_RESERVE %0d: %0d low-class reads open at most", reserve, most);
    if (most > request_trackers - reserve)
      fail($sformatf("HIGH_RESERVE %0d: %0d low-class reads open at once, at most %0d allowed", reserve, most,
                     request_trackers - reserve));
    if (most < request_trackers - reserve && request_trackers - reserve <= MAX_RD)
      fail($sformatf("HIGH_RESERVE %0d: low-class reads reached only %0d open of %0d", reserve, most,
                     request_trackers - reserve));
    class_burst(QOS_HIGH, 3 * NUM_TRK, most);
    if (most <= request_trackers - reserve && request_trackers - reserve < MAX_RD)
      fail($sformatf("HIGH_RESERVE %0d: high-class reads reached only %0d open", reserve, most));
  end
  set_qos(QOS_LOW_WEIGHT_RESET, HIGH_RESERVE_RESET);
  memory.read_latency = 40;
endtask

// INTERRUPTS
// Each source sets its status bit whatever the enables say, and irq follows status and enable.
task automatic irq_source_check(bit [31:0] bit_mask, string label);
  bit [31:0] status;
  apb_expect(MKH_IRQ_STATUS, bit_mask, $sformatf("%s, IRQ_STATUS with every enable off", label));
  if (irq !== 1'b0) fail($sformatf("%s: irq high with every enable off", label));
  apb_write(MKH_IRQ_ENABLE, IRQ_ALL & ~bit_mask);
  wait_cycles(2);
  if (irq !== 1'b0) fail($sformatf("%s: irq high with only the other enables on", label));
  apb_write(MKH_IRQ_ENABLE, bit_mask);
  wait_cycles(2);
  if (irq !== 1'b1) fail($sformatf("%s: irq low with its enable on", label));
  apb_write(MKH_IRQ_STATUS, IRQ_ALL & ~bit_mask);
  wait_cycles(2);
  if (irq !== 1'b1) fail($sformatf("%s: irq dropped after writing ones to the other status bits", label));
  apb_write(MKH_IRQ_STATUS, bit_mask);
  wait_cycles(2);
  if (irq !== 1'b0) fail($sformatf("%s: irq high after its status bit was cleared", label));
  apb_read(MKH_IRQ_STATUS, status);
  if (status != 0) fail($sformatf("%s: IRQ_STATUS %h after the clear", label, status));
  apb_write(MKH_IRQ_ENABLE, '0);
endtask

task automatic test_irq();
  inject_case_t c;
  int used_sets[$];
  longint line;
  int a, key;
  mesh_quiet_knobs();
  if (irq !== 1'b0) fail("irq high after reset");
  apb_write(MKH_IRQ_ENABLE, '0);

  inject_into_entry(next_free_set(used_sets), 0, $urandom_range(code_w() - 1, 0), 0, c);
  used_sets.push_back(c.set);
  use_injected_entry(c, "correctable error for irq");
  irq_source_check(MKH_IRQ_ECC_CE_MASK, "ECC_CE");

  inject_into_entry(next_free_set(used_sets), 1, 1, RAS_ENTRY_W + 1, c);
  used_sets.push_back(c.set);
  use_injected_entry(c, "uncorrectable error for irq");
  irq_source_check(MKH_IRQ_ECC_UE_MASK, "ECC_UE");

  line = fresh_line();
  ref_set_error(line, REF_ERR_RD_DECERR);
  flow(io_agent(), REQ_READ_ONCE, line, "ReadOnce with a read error for irq");
  ref_set_error(line, 0);
  irq_source_check(MKH_IRQ_AXI_RD_ERR_MASK, "AXI_RD_ERR");

  line = fresh_line();
  ref_set_error(line, REF_ERR_WR_SLVERR);
  run(io_agent(), REQ_WRITE_PARTIAL, line, key);
  wait_memory_quiet();
  irq_source_check(MKH_IRQ_AXI_WR_ERR_MASK, "AXI_WR_ERR");

  a = other_agent(-1);
  key = issue(a, REQ_READ_SHARED, outside_addr(fresh_line()) >> OFFSET_W, -1, '1, '0, 1);
  wait_done(key);
  wait_cycles(4);
  irq_source_check(MKH_IRQ_REQ_ERR_MASK, "REQ_ERR");

  run(a, REQ_READ_UNIQUE, fresh_line(), key);
  wait_quiet();
  apb_write(MKH_FLUSH_CTRL, MKH_FLUSH_CTRL_START_MASK);
  wait_flush_done(100 * NUM_SETS, "flush for irq");
  irq_source_check(MKH_IRQ_FLUSH_DONE_MASK, "FLUSH_DONE");
  apb_write(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK);

  // with the reset enables a failed write raises irq at once
  apb_write(MKH_IRQ_ENABLE, MKH_IRQ_ENABLE_RESET);
  irq_seen = 0;
  line = fresh_line();
  ref_set_error(line, REF_ERR_WR_DECERR);
  run(io_agent(), REQ_WRITE_PARTIAL, line, key);
  wait_memory_quiet();
  if (!irq_seen || irq !== 1'b1) fail("a failed write left irq low with the reset enables");
  clear_irq_status();
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq high after IRQ_STATUS was cleared");
endtask

// TEST SELECTION
task automatic run_test_ras(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  ras_monitor_reset();
  case (name)
    "top_regs": test_regs();
    "top_apb": test_apb();
    "top_apb_protocol": test_apb_protocol();
    "top_axi_err_log": test_axi_err_log();
    "top_req_err_log": test_req_err_log();
    "top_err_logs_random": test_err_logs_random();
    "top_err_count_saturate": test_err_count_saturate();
    "top_ecc_inject": test_ecc_inject();
    "top_scrub": test_scrub();
    "top_flush": test_flush();
    "top_reset_mid_flush": test_reset_mid_flush();
    "top_reset_mid_scrub": test_reset_mid_scrub();
    "top_qos_weights": test_qos_weights();
    "top_irq": test_irq();
    default: found = 1'b0;
  endcase
endtask
