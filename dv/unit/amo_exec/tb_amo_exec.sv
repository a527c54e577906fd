module tb_amo_exec;
  parameter NUM_CA = 64;
  parameter NUM_IO = 16;
  parameter NUM_PTRS = 4;
  parameter NUM_TRK = 64;
  parameter NUM_SETS = 4096;
  parameter NUM_WAYS = 16;
  parameter MAX_RD = 48;
  `include "mkh_defs.vh"

  localparam RES_LAT = 3;
  localparam RD_LAT = 2;
  localparam ROWS = 2 * AMO_LINES;

  // DUT PORTS
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg s_iss_valid = 1'b0;
  reg [AMO_SLOT_W-1:0] s_iss_slot = '0;
  reg [OFFSET_W-1:0] s_iss_offset = '0;
  reg s_iss_cas = 1'b0;
  reg [AMO_OP_W-1:0] s_iss_op = '0;
  reg [AMO_SIZE_W-1:0] s_iss_size = '0;
  reg [DATA_W-1:0] s_iss_operand = '0;
  reg [TRK_W-1:0] s_iss_trk = '0;
  wire m_res_valid;
  wire [TRK_W-1:0] m_res_trk;
  wire m_res_beat;
  wire [BE_W-1:0] m_res_be;
  wire [DATA_W-1:0] m_res_data;
  reg s_wr_valid = 1'b0;
  wire s_wr_ready;
  reg [AMO_SLOT_W-1:0] s_wr_slot = '0;
  reg s_wr_beat = 1'b0;
  reg [DATA_W-1:0] s_wr_data = '0;
  reg s_rd_valid = 1'b0;
  wire s_rd_ready;
  reg [AMO_SLOT_W-1:0] s_rd_slot = '0;
  reg s_rd_beat = 1'b0;
  reg [TRK_W-1:0] s_rd_tag = '0;
  wire m_rd_valid;
  wire [DATA_W-1:0] m_rd_data;
  wire [TRK_W-1:0] m_rd_tag;
  wire [AMO_LINES-1:0] busy;

  mkh_amo_exec #(
      .NUM_CA  (NUM_CA),
      .NUM_IO  (NUM_IO),
      .NUM_PTRS(NUM_PTRS),
      .NUM_TRK (NUM_TRK),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .MAX_RD  (MAX_RD)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .s_iss_valid  (s_iss_valid),
      .s_iss_slot   (s_iss_slot),
      .s_iss_offset (s_iss_offset),
      .s_iss_cas    (s_iss_cas),
      .s_iss_op     (s_iss_op),
      .s_iss_size   (s_iss_size),
      .s_iss_operand(s_iss_operand),
      .s_iss_trk    (s_iss_trk),
      .m_res_valid  (m_res_valid),
      .m_res_trk    (m_res_trk),
      .m_res_beat   (m_res_beat),
      .m_res_be     (m_res_be),
      .m_res_data   (m_res_data),
      .s_wr_valid   (s_wr_valid),
      .s_wr_ready   (s_wr_ready),
      .s_wr_slot    (s_wr_slot),
      .s_wr_beat    (s_wr_beat),
      .s_wr_data    (s_wr_data),
      .s_rd_valid   (s_rd_valid),
      .s_rd_ready   (s_rd_ready),
      .s_rd_slot    (s_rd_slot),
      .s_rd_beat    (s_rd_beat),
      .s_rd_tag     (s_rd_tag),
      .m_rd_valid   (m_rd_valid),
      .m_rd_data    (m_rd_data),
      .m_rd_tag     (m_rd_tag),
      .busy         (busy)
  );

  always #5 clk = ~clk;

  // RANDOM NUMBERS
  longint unsigned rng_state = 64'h9e3779b97f4a7c15;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    rnd = (range == 0) ? 0 : int'(rng_state[47:16] % range);
  endfunction

  function automatic logic [63:0] rnd64();
    logic [63:0] value;
    value[31:0] = rnd(32'hffff_ffff);
    value[63:32] = rnd(32'hffff_ffff);
    rnd64 = value ^ rng_state;
  endfunction

  function automatic logic [DATA_W-1:0] rnd_beat();
    logic [DATA_W-1:0] beat;
    for (int i = 0; i < DATA_W / 64; i++) beat[i*64+:64] = rnd64();
    rnd_beat = beat;
  endfunction

  // STATE
  string test_name;
  int seed;
  int ops_target;
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int issued = 0;
  int results = 0;
  int reads = 0;
  int writes = 0;
  int refused_writes = 0;
  int refused_reads = 0;
  int dropped = 0;
  int resets = 0;
  int cas_hits = 0;
  int cas_misses = 0;
  int same_row_pairs = 0;  // beat read and beat write of one row in one cycle
  int other_beat_writes = 0;  // beat write to the other row of a line issued in one cycle
  int near_pairs[1:4];  // consecutive atomics on one lane, by issue distance

  // model of the home buffer, one entry per row of 32 bytes
  logic [DATA_W-1:0] model_row[ROWS];
  bit row_known[ROWS];
  longint lane_last[2*ROWS];  // cycle of the last atomic on each lane

  typedef struct {
    longint due;
    longint issued_at;
    int row;
    int slot;
    int lane;
    logic [TRK_W-1:0] trk;
    bit beat;
    logic [BE_W-1:0] be;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] prior_row;
  } result_t;

  typedef struct {
    longint due;
    logic [TRK_W-1:0] tag;
    logic [DATA_W-1:0] data;
  } read_t;

  result_t res_q[$];
  read_t read_q[$];
  logic [TRK_W-1:0] next_trk = '0;
  logic [TRK_W-1:0] next_tag = '0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checked++;
    if (!ok) fail(what);
  endtask

  // REFERENCE MODEL
  // Byte b of a row is bits 8b+7..8b, values are little-endian, as in the
  // RISC-V A extension.
  function automatic int size_bytes(input logic [AMO_SIZE_W-1:0] size);
    size_bytes = (size == AMO_SIZE_32) ? 4 : (size == AMO_SIZE_64) ? 8 : 16;
  endfunction

  function automatic logic [127:0] get_value(input logic [DATA_W-1:0] beat, input int first,
                                             input int n);
    logic [127:0] value = '0;
    for (int i = 0; i < n; i++) value[i*8+:8] = beat[(first+i)*8+:8];
    get_value = value;
  endfunction

  function automatic logic [DATA_W-1:0] put_value(input logic [DATA_W-1:0] beat, input int first,
                                                  input int n, input logic [127:0] value);
    logic [DATA_W-1:0] result = beat;
    for (int i = 0; i < n; i++) result[(first+i)*8+:8] = value[i*8+:8];
    put_value = result;
  endfunction

  function automatic bit less_signed(input logic [127:0] a, input logic [127:0] b, input int n);
    if (n == 4) less_signed = $signed(a[31:0]) < $signed(b[31:0]);
    else less_signed = $signed(a[63:0]) < $signed(b[63:0]);
  endfunction

  function automatic bit less_unsigned(input logic [127:0] a, input logic [127:0] b, input int n);
    if (n == 4) less_unsigned = a[31:0] < b[31:0];
    else less_unsigned = a[63:0] < b[63:0];
  endfunction

  // new value of the memory operand
  function automatic logic [127:0] amo_result(
      input bit cas, input logic [AMO_OP_W-1:0] op, input int n, input logic [127:0] old,
      input logic [127:0] operand, input logic [127:0] compare);
    logic [127:0] value;
    logic [127:0] keep;
    keep = (n == 16) ? '1 : ((128'd1 << (n * 8)) - 1);
    if (cas) begin
      value = (old == compare) ? operand : old;
    end else begin
      case (op)
        AMO_SWAP: value = operand;
        AMO_ADD:  value = old + operand;
        AMO_AND:  value = old & operand;
        AMO_OR:   value = old | operand;
        AMO_XOR:  value = old ^ operand;
        AMO_MIN:  value = less_signed(old, operand, n) ? old : operand;
        AMO_MAX:  value = less_signed(old, operand, n) ? operand : old;
        AMO_MINU: value = less_unsigned(old, operand, n) ? old : operand;
        AMO_MAXU: value = less_unsigned(old, operand, n) ? operand : old;
        default:  value = 'x;
      endcase
    end
    amo_result = value & keep;
  endfunction

  // BUSY LINES AND READY, from the atomics the model holds in flight
  function automatic logic [AMO_LINES-1:0] model_busy();
    logic [AMO_LINES-1:0] lines = '0;
    foreach (res_q[i]) lines[res_q[i].slot] = 1'b1;
    model_busy = lines;
  endfunction

  function automatic bit lane_write_now();
    lane_write_now = (res_q.size() > 0) && (res_q[0].due == cycle);
  endfunction

  // STIMULUS
  // Each cycle the test sets the inputs and calls step(). The process at the
  // falling edge checks the outputs of that cycle and applies what was
  // accepted to the model.
  task automatic issue(input int slot, input int offset, input bit cas,
                       input logic [AMO_OP_W-1:0] op, input logic [AMO_SIZE_W-1:0] size,
                       input logic [DATA_W-1:0] operand);
    s_iss_valid = 1'b1;
    s_iss_slot = AMO_SLOT_W'(slot);
    s_iss_offset = OFFSET_W'(offset);
    s_iss_cas = cas;
    s_iss_op = cas ? AMO_OP_W'(rnd(16)) : op;
    s_iss_size = size;
    s_iss_operand = operand;
    s_iss_trk = next_trk;
    next_trk = next_trk + 1'b1;
  endtask

  task automatic write_beat(input int row, input logic [DATA_W-1:0] data);
    s_wr_valid = 1'b1;
    s_wr_slot  = AMO_SLOT_W'(row / 2);
    s_wr_beat  = row[0];
    s_wr_data  = data;
  endtask

  task automatic read_beat(input int row);
    s_rd_valid = 1'b1;
    s_rd_slot  = AMO_SLOT_W'(row / 2);
    s_rd_beat  = row[0];
    s_rd_tag   = next_tag;
  endtask

  task automatic check_outputs();
    logic [AMO_LINES-1:0] busy_expected;
    bit wr_ready_expected;
    busy_expected = rst ? '0 : model_busy();
    wr_ready_expected = !rst && !lane_write_now();
    check(busy === busy_expected, $sformatf("busy %h, expected %h", busy, busy_expected));
    check(s_wr_ready === wr_ready_expected, $sformatf(
          "s_wr_ready %b, expected %b", s_wr_ready, wr_ready_expected));
    check(s_rd_ready === (!rst && !s_iss_valid), $sformatf(
          "s_rd_ready %b with issue %b", s_rd_ready, s_iss_valid));

    // result of the atomic issued RES_LAT cycles ago
    if (!rst && lane_write_now()) begin
      result_t r = res_q.pop_front();
      results++;
      check(m_res_valid === 1'b1, $sformatf("no result for tracker %0d", r.trk));
      check(m_res_trk === r.trk, $sformatf("result tracker %0d, expected %0d", m_res_trk, r.trk));
      check(m_res_beat === r.beat, $sformatf("tracker %0d result beat %b", r.trk, m_res_beat));
      check(m_res_be === r.be, $sformatf("tracker %0d be %h, expected %h", r.trk, m_res_be, r.be));
      check(m_res_data === r.data, $sformatf(
            "tracker %0d data\n  %h\nexpected\n  %h", r.trk, m_res_data, r.data));
    end else begin
      check(m_res_valid === 1'b0, "result with no atomic due");
    end

    // read data
    if (!rst && (read_q.size() > 0) && (read_q[0].due == cycle)) begin
      read_t r = read_q.pop_front();
      check(m_rd_valid === 1'b1, $sformatf("no read data for tag %0d", r.tag));
      check(m_rd_tag === r.tag, $sformatf("read tag %0d, expected %0d", m_rd_tag, r.tag));
      check(m_rd_data === r.data, $sformatf(
            "tag %0d read data\n  %h\nexpected\n  %h", r.tag, m_rd_data, r.data));
    end else begin
      check(m_rd_valid === 1'b0, "read data with no read due");
    end
  endtask

  task automatic apply_inputs(input bit write_taken, input logic [AMO_LINES-1:0] lines);
    if (rst) begin
      // Reset drops every atomic before its lane write: undo them newest first.
      for (int i = res_q.size() - 1; i >= 0; i--) model_row[res_q[i].row] = res_q[i].prior_row;
      dropped += res_q.size();
      for (int lane = 0; lane < 2 * ROWS; lane++) lane_last[lane] = -100;
      res_q.delete();
      read_q.delete();
      return;
    end
    if (s_wr_valid && !write_taken) refused_writes++;
    if (s_rd_valid && s_iss_valid) refused_reads++;

    // the stimulus must keep the rules the engine keeps
    if (s_wr_valid && lines[s_wr_slot]) fail("bench wrote a busy line");
    if (s_wr_valid && s_iss_valid && (s_iss_slot == s_wr_slot) && (s_iss_offset[5] == s_wr_beat))
      fail("bench wrote the issued row");
    if (write_taken && s_iss_valid && (s_iss_slot == s_wr_slot)) other_beat_writes++;
    if (s_rd_valid && lines[s_rd_slot]) fail("bench read a busy line");
    if (s_rd_valid && s_iss_valid && (s_iss_slot == s_rd_slot)) fail("bench read the issued line");
    if (s_rd_valid && !s_iss_valid && write_taken && (s_rd_slot == s_wr_slot) &&
        (s_rd_beat == s_wr_beat))
      same_row_pairs++;

    // read before the write of the same cycle
    if (s_rd_valid && !s_iss_valid) begin
      read_t r;
      int row = {s_rd_slot, s_rd_beat};
      if (!row_known[row]) fail("bench read a row never written");
      r.due  = cycle + RD_LAT;
      r.tag  = s_rd_tag;
      r.data = model_row[row];
      read_q.push_back(r);
      next_tag = next_tag + 1'b1;
      reads++;
    end

    if (s_iss_valid) model_issue();

    if (write_taken) begin
      model_row[{s_wr_slot, s_wr_beat}] = s_wr_data;
      row_known[{s_wr_slot, s_wr_beat}] = 1'b1;
      writes++;
    end
  endtask

  task automatic model_issue();
    result_t r;
    int n = size_bytes(s_iss_size);
    int first = s_iss_offset[4:0];
    logic [127:0] old;
    logic [127:0] operand;
    logic [127:0] compare;
    logic [127:0] value;
    r.row = {s_iss_slot, s_iss_offset[5]};
    if (!row_known[r.row]) fail("bench issued to a row never written");
    if ((first % n) != 0) fail("bench issued an unaligned atomic");
    old = get_value(model_row[r.row], first, n);
    operand = get_value(s_iss_operand, first, n);
    compare = get_value(s_iss_operand, first ^ n, n);
    value = amo_result(s_iss_cas, s_iss_op, n, old, operand, compare);
    if (s_iss_cas && (old == compare)) cas_hits++;
    if (s_iss_cas && (old != compare)) cas_misses++;

    // distance to the last atomic on this lane
    if (lane_last[r.row*2+first/16] >= cycle - 4) near_pairs[cycle-lane_last[r.row*2+first/16]]++;
    lane_last[r.row*2+first/16] = cycle;

    r.due = cycle + RES_LAT;
    r.issued_at = cycle;
    r.slot = s_iss_slot;
    r.lane = first / 16;
    r.trk = s_iss_trk;
    r.beat = s_iss_offset[5];
    r.be = ((BE_W'(1) << n) - 1) << first;
    r.data = put_value('0, first, n, old);
    r.prior_row = model_row[r.row];
    model_row[r.row] = put_value(model_row[r.row], first, n, value);
    res_q.push_back(r);
    issued++;
  endtask

  // Checks and model run once per cycle at the falling edge, halfway
  // between the input change after one rising edge and the next one.
  bit running = 1'b0;
  bit write_taken;
  bit read_taken;

  always @(negedge clk) begin
    logic [AMO_LINES-1:0] lines;
    if (running) begin
      // before check_outputs() retires the atomic of this cycle
      write_taken = !rst && !lane_write_now();
      read_taken = !rst && !s_iss_valid;
      lines = model_busy();
      check_outputs();
      apply_inputs(s_wr_valid && write_taken, lines);
    end
  end

  // A refused beat write or read stays on the port until it is taken, and
  // reset drops it.
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    s_iss_valid = 1'b0;
    if (write_taken || rst) s_wr_valid = 1'b0;
    if (read_taken || rst) s_rd_valid = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    idle(RES_LAT + RD_LAT + 1);
    if (res_q.size() != 0 || read_q.size() != 0) fail("outputs still pending after drain");
  endtask

  // every row written, then read back
  task automatic fill_all();
    for (int row = 0; row < ROWS; row++) begin
      write_beat(row, rnd_beat());
      step();
    end
  endtask

  task automatic read_all();
    drain();
    for (int row = 0; row < ROWS; row++) begin
      read_beat(row);
      step();
    end
    drain();
  endtask

  // VALUES AT THE BOUNDARIES
  function automatic logic [63:0] edge_value(input int pick, input int n);
    logic [63:0] value;
    case (pick)
      0: value = 64'h0;
      1: value = 64'h1;
      2: value = 64'h2;
      3: value = (n == 4) ? 64'h7fff_ffff : 64'h7fff_ffff_ffff_ffff;
      4: value = (n == 4) ? 64'h8000_0000 : 64'h8000_0000_0000_0000;
      5: value = (n == 4) ? 64'h8000_0001 : 64'h8000_0000_0000_0001;
      6: value = (n == 4) ? 64'hffff_ffff : 64'hffff_ffff_ffff_ffff;
      7: value = (n == 4) ? 64'hffff_fffe : 64'hffff_ffff_ffff_fffe;
      default: value = rnd64();
    endcase
    if (n == 4) value[63:32] = '0;
    edge_value = value;
  endfunction

  localparam NUM_EDGES = 9;

  // a line with nothing in flight and no other transfer this cycle
  function automatic bit blocked(input int slot);
    logic [AMO_LINES-1:0] lines = model_busy();
    blocked = lines[slot] || (s_iss_valid && s_iss_slot == slot) ||
        (s_wr_valid && s_wr_slot == slot) || (s_rd_valid && s_rd_slot == slot);
  endfunction

  function automatic int free_slot(input int avoid);
    int slot;
    slot = rnd(AMO_LINES);
    for (int i = 0; i < AMO_LINES; i++) begin
      if (!blocked(slot) && slot != avoid) return slot;
      slot = (slot + 1) % AMO_LINES;
    end
    return -1;
  endfunction

  // a line that may take an atomic this cycle
  function automatic bit can_issue(input int slot);
    can_issue = !(s_wr_valid && s_wr_slot == slot) && !(s_rd_valid && s_rd_slot == slot);
  endfunction

  // TESTS
  task automatic test_smoke();
    logic [DATA_W-1:0] operand;
    fill_all();
    for (int op = 0; op <= AMO_MAXU; op++) begin
      operand = rnd_beat();
      issue(3, op * 4, 1'b0, AMO_OP_W'(op), AMO_SIZE_32, operand);
      step();
    end
    issue(4, 8, 1'b1, AMO_SWAP, AMO_SIZE_64, rnd_beat());
    step();
    read_all();
  endtask

  // one op from a known old value, set by a beat write the cycle before; the
  // row is read back a few cycles later to check the new value
  int readback_row[$];
  longint readback_due[$];

  task automatic one_op(input bit cas, input logic [AMO_OP_W-1:0] op,
                        input logic [AMO_SIZE_W-1:0] size, input int offset,
                        input logic [127:0] old, input logic [127:0] operand,
                        input logic [127:0] compare);
    int slot;
    int row;
    int n = size_bytes(size);
    int first = offset % 32;
    bit waiting;
    logic [DATA_W-1:0] beat;
    do begin
      slot = free_slot(-1);
      waiting = 0;
      foreach (readback_row[i]) if (readback_row[i] / 2 == slot) waiting = 1;
    end while (waiting);
    row  = slot * 2 + offset / 32;
    beat = put_value(rnd_beat(), first, n, old);
    // a beat write waits out a lane write
    while (lane_write_now() || s_wr_valid) step();
    write_beat(row, beat);
    if (readback_row.size() > 0 && readback_due[0] <= cycle) begin
      read_beat(readback_row.pop_front());
      void'(readback_due.pop_front());
    end
    step();
    beat = put_value(rnd_beat(), first, n, operand);
    if (cas) beat = put_value(beat, first ^ n, n, compare);
    issue(slot, offset, cas, op, size, beat);
    readback_row.push_back(row);
    readback_due.push_back(cycle + RES_LAT + 1);
    step();
  endtask

  task automatic test_ops();
    int offset;
    int n;
    logic [127:0] old;
    logic [127:0] operand;
    logic [127:0] compare;
    fill_all();
    for (int size = 0; size < 2; size++) begin
      n = size_bytes(AMO_SIZE_W'(size));
      for (int op = 0; op <= AMO_MAXU; op++) begin
        for (int a = 0; a < NUM_EDGES; a++) begin
          for (int b = 0; b < NUM_EDGES; b++) begin
            offset = rnd(64 / n) * n;
            one_op(1'b0, AMO_OP_W'(op), AMO_SIZE_W'(size), offset, 128'(edge_value(a, n)),
                   128'(edge_value(b, n)), '0);
          end
        end
      end
    end
    // CAS success and failure at every size and position
    for (int size = 0; size < 3; size++) begin
      n = size_bytes(AMO_SIZE_W'(size));
      for (int offset = 0; offset < 64; offset += n) begin
        for (int hit = 0; hit < 2; hit++) begin
          old = {edge_value(rnd(NUM_EDGES), 8), edge_value(rnd(NUM_EDGES), 8)};
          if (n < 16) old = old & ((128'd1 << (n * 8)) - 1);
          operand = {rnd64(), rnd64()};
          if (n < 16) operand = operand & ((128'd1 << (n * 8)) - 1);
          compare = old;
          // a miss in the top or the bottom bit only
          if (hit == 0) compare[rnd(2)?(n*8-1) : 0] ^= 1'b1;
          one_op(1'b1, AMO_SWAP, AMO_SIZE_W'(size), offset, old, operand, compare);
        end
      end
    end
    read_all();
    if (cas_hits == 0 || cas_misses == 0) fail("CAS outcomes not both seen");
  endtask

  // An operand beat with the operand and compare value, where a CAS compares
  // equal half of the time.
  function automatic logic [DATA_W-1:0] make_operand(input int row, input int offset, input bit cas,
                                                     input logic [AMO_SIZE_W-1:0] size);
    logic [DATA_W-1:0] beat = rnd_beat();
    int n = size_bytes(size);
    int first = offset % 32;
    if (rnd(3) == 0) beat = put_value(beat, first, n, 128'(edge_value(rnd(NUM_EDGES), n)));
    if (cas && rnd(2) == 0)
      beat = put_value(beat, first ^ n, n, get_value(model_row[row], first, n));
    make_operand = beat;
  endfunction

  // a second op at a given distance from the first, on a place related to it
  task automatic pair(input int distance, input int relation, input bit side_traffic);
    int slot;
    int offset;
    int offset2;
    int slot2;
    int other;
    logic [AMO_SIZE_W-1:0] size;
    logic [AMO_SIZE_W-1:0] size2;
    bit cas;
    bit cas2;
    logic [AMO_OP_W-1:0] op;
    logic [AMO_OP_W-1:0] op2;
    slot = free_slot(-1);
    size = AMO_SIZE_W'(rnd(3));
    cas = (size == AMO_SIZE_128) || rnd(4) == 0;
    op = AMO_OP_W'(rnd(AMO_MAXU + 1));
    offset = rnd(64 / size_bytes(size)) * size_bytes(size);
    slot2 = slot;
    size2 = size;
    case (relation)
      0: offset2 = offset;  // same word
      1: begin  // other half of the 2n-byte block
        offset2 = offset ^ size_bytes(size);
      end
      2: begin  // other lane of the beat
        offset2 = offset ^ 16;
      end
      3: offset2 = offset ^ 32;  // other beat
      4: begin  // other line
        slot2   = free_slot(slot);
        offset2 = offset;
      end
      5: begin  // smaller op inside the first one
        size2   = (size == AMO_SIZE_32) ? AMO_SIZE_32 : AMO_SIZE_W'(size - 1);
        offset2 = offset + rnd(size_bytes(size) / size_bytes(size2)) * size_bytes(size2);
      end
      default: begin  // larger op around the first one
        size2   = (size == AMO_SIZE_128) ? AMO_SIZE_128 : AMO_SIZE_W'(size + 1);
        offset2 = offset & ~(size_bytes(size2) - 1);
      end
    endcase
    cas2 = (size2 == AMO_SIZE_128) || rnd(4) == 0;
    op2  = AMO_OP_W'(rnd(AMO_MAXU + 1));
    issue(slot, offset, cas, op, size, make_operand(slot * 2 + offset / 32, offset, cas, size));
    for (int gap = 1; gap < distance; gap++) begin
      if (side_traffic) side_cycle(slot, slot2);
      step();
    end
    if (side_traffic) side_cycle(slot, slot2);
    issue(slot2, offset2, cas2, op2, size2, make_operand(
          slot2 * 2 + offset2 / 32, offset2, cas2, size2));
    step();
  endtask

  // a beat write and a beat read on lines other than the given two
  task automatic side_cycle(input int slot_a, input int slot_b);
    int slot;
    slot = rnd(AMO_LINES);
    if (!s_wr_valid && !blocked(
            slot
        ) && slot != slot_a && slot != slot_b && rnd(
            2
        ) == 0 && !lane_write_now()) begin
      write_beat(slot * 2 + rnd(2), rnd_beat());
    end
    slot = rnd(AMO_LINES);
    if (!s_rd_valid && !blocked(slot) && slot != slot_a && slot != slot_b) begin
      read_beat(slot * 2 + rnd(2));
    end
  endtask

  task automatic test_back_to_back();
    int slot;
    int offset;
    fill_all();
    for (int round = 0; round < 6; round++) begin
      for (int relation = 0; relation < 7; relation++) begin
        for (int distance = 1; distance <= 5; distance++) begin
          pair(distance, relation, round % 2 == 1);
          if (rnd(2) == 0) idle(rnd(5));
        end
      end
    end
    // runs on one word, one atomic per cycle
    for (int run = 0; run < 24; run++) begin
      int length = 8 + rnd(24);
      slot   = free_slot(-1);
      offset = rnd(8) * 8;
      for (int i = 0; i < length; i++) begin
        logic [AMO_SIZE_W-1:0] size = AMO_SIZE_W'((run % 3 == 2) ? rnd(2) : run % 2);
        int place = (size == AMO_SIZE_64) ? offset : offset + 4 * rnd(2);
        bit cas = rnd(5) == 0;
        logic [AMO_OP_W-1:0] op = (run % 4 == 0) ? AMO_ADD : AMO_OP_W'(rnd(AMO_MAXU + 1));
        issue(slot, place, cas, op, size, make_operand(slot * 2 + place / 32, place, cas, size));
        side_cycle(slot, slot);
        step();
      end
      // a read and a write of the line as soon as busy falls, an atomic right after
      while (model_busy() != '0 || s_wr_valid || s_rd_valid) step();
      read_beat(slot * 2 + offset / 32);
      step();
      write_beat(slot * 2 + offset / 32, rnd_beat());
      step();
      issue(slot, offset, 1'b0, AMO_ADD, AMO_SIZE_64, make_operand(
            slot * 2 + offset / 32, offset, 1'b0, AMO_SIZE_64));
      step();
    end
    read_all();
    for (int d = 1; d <= 3; d++) begin
      if (near_pairs[d] == 0) fail($sformatf("no atomics on one lane %0d cycles apart", d));
    end
  endtask

  // RANDOM STREAM
  int hot_slots  [4];
  int hot_count;
  int issue_rate;
  int write_rate;
  int read_rate;

  task automatic random_cycle();
    int slot;
    int offset;
    logic [AMO_SIZE_W-1:0] size;
    bit cas;
    if (rnd(100) < issue_rate && !(s_rd_valid && rnd(2) == 0)) begin
      slot = (rnd(4) == 0) ? rnd(AMO_LINES) : hot_slots[rnd(hot_count)];
      size = (rnd(8) == 0) ? AMO_SIZE_128 : AMO_SIZE_W'(rnd(2));
      cas  = (size == AMO_SIZE_128) || rnd(6) == 0;
      // hot words in the first lane of each beat
      if (rnd(2) == 0) offset = (rnd(2) * 32) + rnd(16 / size_bytes(size)) * size_bytes(size);
      else offset = rnd(64 / size_bytes(size)) * size_bytes(size);
      if (can_issue(slot)) begin
        issue(slot, offset, cas, AMO_OP_W'(rnd(AMO_MAXU + 1)), size, make_operand(
              slot * 2 + offset / 32, offset, cas, size));
      end
    end
    // now and then a fill of the other beat of the line being issued
    if (!s_wr_valid && s_iss_valid && !lane_write_now() && rnd(8) == 0) begin
      logic [AMO_LINES-1:0] lines = model_busy();
      if (!lines[s_iss_slot] && !(s_rd_valid && s_rd_slot == s_iss_slot)) begin
        write_beat(s_iss_slot * 2 + !s_iss_offset[5], rnd_beat());
      end
    end
    if (!s_wr_valid && rnd(100) < write_rate) begin
      slot = free_slot(-1);
      // now and then a write into a lane write, which waits a cycle
      if (slot >= 0 && (!lane_write_now() || rnd(4) == 0))
        write_beat(slot * 2 + rnd(2), rnd_beat());
    end
    if (!s_rd_valid && rnd(100) < read_rate) begin
      slot = free_slot(-1);
      if (slot >= 0) read_beat(slot * 2 + rnd(2));
    end
    // a read of the row being written returns the data from before the write
    if (!s_rd_valid && s_wr_valid && !(s_iss_valid && s_iss_slot == s_wr_slot) && rnd(8) == 0) begin
      read_beat(s_wr_slot * 2 + s_wr_beat);
    end
    step();
  endtask

  task automatic random_phase(input int ops);
    int start = issued;
    hot_count = 1 + rnd(4);
    for (int i = 0; i < hot_count; i++) hot_slots[i] = rnd(AMO_LINES);
    issue_rate = 30 + rnd(71);
    write_rate = rnd(40);
    read_rate  = rnd(40);
    while (issued - start < ops) random_cycle();
  endtask

  task automatic test_random();
    fill_all();
    for (int phase = 0; phase < 8; phase++) random_phase(ops_target / 8);
    read_all();
    if (same_row_pairs == 0) fail("no read and write of one row in one cycle");
    if (other_beat_writes == 0) fail("no beat write beside an atomic on the same line");
    for (int d = 1; d <= 3; d++) begin
      if (near_pairs[d] == 0) fail($sformatf("no atomics on one lane %0d cycles apart", d));
    end
  endtask

  // reset for one to four cycles in the middle of the stream, then an
  // access in the first cycle after it
  task automatic test_reset();
    int slot;
    fill_all();
    for (int round = 0; round < 24; round++) begin
      random_phase(40 + rnd(200));
      rst = 1'b1;
      resets++;
      // inputs in reset are ignored
      if (rnd(2) == 0) random_cycle();
      else step();
      repeat (rnd(4)) step();
      rst = 1'b0;
      case (round % 3)
        0:
        issue(hot_slots[0], 0, 1'b0, AMO_ADD, AMO_SIZE_64, make_operand(
              hot_slots[0] * 2, 0, 1'b0, AMO_SIZE_64));
        1: write_beat(hot_slots[0] * 2, rnd_beat());
        default: read_beat(rnd(ROWS));
      endcase
      step();
    end
    read_all();
    if (dropped == 0) fail("no atomic was in flight at a reset");
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "amo_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops_target)) ops_target = 4000;
    rng_state = rng_state ^ (64'(seed) * 64'h2545f4914f6cdd1d);
    void'(rnd(1));
    for (int row = 0; row < ROWS; row++) row_known[row] = 1'b0;
    for (int lane = 0; lane < 2 * ROWS; lane++) lane_last[lane] = -100;
    for (int d = 1; d <= 4; d++) near_pairs[d] = 0;
    if (dut.AMO_RES_LAT != RES_LAT || dut.AMO_RD_LAT != RD_LAT)
      fail("latencies differ from the bench");

    @(posedge clk);
    #1;
    running = 1'b1;
    repeat (3) step();
    rst = 1'b0;

    case (test_name)
      "amo_smoke": test_smoke();
      "amo_ops": test_ops();
      "amo_back_to_back": test_back_to_back();
      "amo_random": test_random();
      "amo_reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();

    if (checked < 100) fail($sformatf("only %0d checks made", checked));
    $display(
        "%s seed %0d: %0d atomics, %0d results, %0d writes (%0d refused), %0d reads (%0d refused), %0d checks, lane pairs at distance 1/2/3/4 %0d/%0d/%0d/%0d, CAS %0d equal %0d not, %0d same-row read and write, %0d writes beside an issue, %0d resets, %0d dropped",
        test_name, seed, issued, results, writes, refused_writes, reads, refused_reads, checked,
        near_pairs[1], near_pairs[2], near_pairs[3], near_pairs[4], cas_hits, cas_misses,
        same_row_pairs, other_beat_writes, resets, dropped);
    if (errors != 0) begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("TEST %s PASSED", test_name);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(64'd10 * 64'd2000000);
    $display("TEST %s FAILED (watchdog)", test_name);
    $fatal(1, "%s: time-out", test_name);
  end

endmodule
