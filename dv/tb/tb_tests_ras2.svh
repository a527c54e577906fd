// RAS tests of count saturation, rows with two errors and clears that meet an event.

// FAULTS IN FREED WAYS
// A caching agent takes a new line of an empty set, so its entry lands in the lowest invalid
// way, and its Evict frees that way with injection armed. The corrupted code word is then an
// invalid entry, so even an uncorrectable error loses no coherence.
int ecc_next_set;  // set of the next single event

function automatic int random_code_bit(int avoid = -1);
  int b;
  do b = $urandom_range(code_w() - 1, 0); while (b == avoid);
  return b;
endfunction

task automatic take_new_line(int agent, int set, output longint line);
  int key;
  line = line_in_set(set);
  run(agent, REQ_READ_SHARED, line, key);
endtask

task automatic expect_disarmed(string label);
  bit [31:0] rdata;
  apb_read(MKH_ERR_INJECT, rdata);
  if (rdata & MKH_ERR_INJECT_ARM_MASK) fail($sformatf("%s: ARM still set, ERR_INJECT %h", label, rdata));
endtask

task automatic corrupt_freed_way(int set, int double_flip, int bit_a, int bit_b, output inject_case_t c);
  int key, agent;
  c.set = set;
  c.way = 0;
  c.double_flip = double_flip;
  c.bit_a = bit_a;
  c.bit_b = bit_b;
  c.syndrome = expected_syndrome(bit_a, bit_b, double_flip);
  c.holder = -1;
  agent = other_agent(-1);
  take_new_line(agent, set, c.line);
  wait_quiet();
  wait_cycles(16);
  apb_write(MKH_ERR_INJECT, inject_value(double_flip, bit_a, bit_b));
  run(agent, REQ_EVICT, c.line, key);
  wait_cycles(8);
  expect_disarmed($sformatf("Evict of line %h in set %0d", c.line, set));
endtask

// a ReadOnce of a line without an entry reads the row and changes no entry
task automatic read_row(int set);
  int key;
  run(io_agent(), REQ_READ_ONCE, line_in_set(set), key);
  wait_cycles(4);
endtask

// one event of the given kind in the next set
task automatic ecc_single_event(int double_flip, output inject_case_t c);
  int bit_a;
  bit_a = random_code_bit();
  corrupt_freed_way(ecc_next_set, double_flip, bit_a, random_code_bit(bit_a), c);
  ecc_next_set = (ecc_next_set + 1) % NUM_SETS;
  read_row(c.set);
endtask

// ECC COUNT SATURATION
// Loops of ReadShared and Evict, one line per loop and each line in a set of its own, give a
// stream of entry writes. ERR_INJECT is armed again after every APB write, so nearly every write
// carries a fault, and scrub with INTERVAL 0 or the next op of the loop finds it.
localparam int BULK_LOOPS = 32;
localparam int BULK_READ_EVERY = 32;  // injections between count reads
localparam int BULK_MARGIN = 128;  // the bulk phase stops this far below 0xFFFF
localparam int BULK_PRELOADED = 1024;  // bulk events of each kind after a count preload
longint ecc_preload;  // preloaded value of both counts, zero without a preload

longint bulk_line[BULK_LOOPS];
int bulk_agent[BULK_LOOPS];
bit bulk_on;

task automatic bulk_traffic();
  cline_t c;
  while (bulk_on && !test_over) begin
    for (int i = 0; i < BULK_LOOPS && out_total[OUT_REQ] < 16; i++) begin
      c = get_line(bulk_agent[i], bulk_line[i]);
      if (c.busy_txn >= 0 || c.evict_out || c.wb_out) continue;
      void'(issue(bulk_agent[i], c.state == LST_I ? REQ_READ_SHARED : REQ_EVICT, bulk_line[i]));
    end
    @(negedge clk);
  end
endtask

// Injections of both kinds until both counts are within the margin of 0xFFFF. Counts may lag
// the injections, and an injection that an op in the forwarding window overwrites raises
// nothing, so each count is only bounded by the injections of its kind.
task automatic bulk_injections(output longint singles, output longint doubles);
  bit [31:0] count, status;
  longint corrected, uncorrected, last_corrected, last_uncorrected, injections, checkpoint;
  longint limit;
  int double_flip, bit_a;
  limit = longint'(COUNT_MAX) - BULK_MARGIN;
  singles = 0;
  doubles = 0;
  last_corrected = ecc_preload;
  last_uncorrected = ecc_preload;
  checkpoint = 0;
  injections = 0;
  while (!test_over) begin
    apb_read(MKH_ECC_COUNT, count);
    corrected   = get_field(count, MKH_ECC_COUNT_CORRECTED_MASK, MKH_ECC_COUNT_CORRECTED_SHIFT);
    uncorrected = get_field(count, MKH_ECC_COUNT_UNCORRECTED_MASK, MKH_ECC_COUNT_UNCORRECTED_SHIFT);
    if (corrected < last_corrected || uncorrected < last_uncorrected)
      fail($sformatf(
           "ECC_COUNT fell from %0d and %0d to %0d and %0d", last_corrected, last_uncorrected, corrected, uncorrected));
    if (corrected > ecc_preload + singles || uncorrected > ecc_preload + doubles)
      fail($sformatf("ECC_COUNT %h after %0d single and %0d double injections", count, singles, doubles));
    last_corrected   = corrected;
    last_uncorrected = uncorrected;

    // only the two ECC causes, and irq follows them
    apb_read(MKH_IRQ_STATUS, status);
    if (status & ~(MKH_IRQ_ECC_CE_MASK | MKH_IRQ_ECC_UE_MASK))
      fail($sformatf("IRQ_STATUS %h under ECC injection alone", status));
    if (status != 0 && irq !== 1'b1) fail($sformatf("irq low with IRQ_STATUS %h and both ECC enables", status));
    if (status != 0) apb_write(MKH_IRQ_STATUS, status);

    if (corrected >= limit && uncorrected >= limit) break;
    if (injections - checkpoint >= (ecc_preload != 0 ? BULK_PRELOADED : 8192)) begin
      if (corrected + uncorrected - 2 * ecc_preload < injections / 4)
        fail($sformatf("%0d injections raised only %0d and %0d events", injections, corrected, uncorrected));
      checkpoint = injections;
    end
    if (injections > 8 * longint'(COUNT_MAX)) begin
      fail($sformatf("counts at %0d and %0d after %0d injections", corrected, uncorrected, injections));
      break;
    end

    for (int i = 0; i < BULK_READ_EVERY; i++) begin
      double_flip = corrected >= limit ? 1 : uncorrected >= limit ? 0 : i % 2;
      bit_a = random_code_bit();
      apb_write(MKH_ERR_INJECT, inject_value(double_flip, bit_a, random_code_bit(bit_a)));
      if (double_flip) doubles++;
      else singles++;
      injections++;
    end
  end
  $display("bulk phase: %0d single and %0d double injections, counts %0d and %0d", singles, doubles, last_corrected,
           last_uncorrected);
endtask

task automatic bulk_phase();
  cline_t c;
  longint singles, doubles;
  for (int i = 0; i < BULK_LOOPS; i++) begin
    bulk_agent[i] = i % NUM_CA;
    bulk_line[i]  = line_in_set((ecc_next_set + i) % NUM_SETS);
  end
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
  bulk_on = 1;
  fork
    bulk_traffic();
  join_none
  bulk_injections(singles, doubles);
  bulk_on = 0;
  apb_write(MKH_ERR_INJECT, '0);
  wait_quiet();

  // leave every bulk set empty
  for (int i = 0; i < BULK_LOOPS; i++) begin
    c = get_line(bulk_agent[i], bulk_line[i]);
    if (c.state != LST_I) void'(issue(bulk_agent[i], REQ_EVICT, bulk_line[i]));
  end
  wait_quiet();
  expect_disarmed("after the bulk phase");

  // two more scrub passes find every fault still in the RAM
  scrub_advance(2 * longint'(NUM_SETS) + 1, 400 * longint'(NUM_SETS), "scrub after the bulk phase");
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_RESET);
  wait_cycles(32);
  ecc_next_set = (ecc_next_set + BULK_LOOPS) % NUM_SETS;
endtask

// one event at a time until the count of its kind has stayed at 0xFFFF for three more events;
// each event must add one, saturating, and overwrite the log of its kind alone
task automatic drive_to_saturation(int double_flip, inout longint corrected, inout longint uncorrected,
                                   inout bit [31:0] first_log, input bit [31:0] other_log);
  inject_case_t c;
  longint past;
  string kind;
  bit [31:0] mask;
  kind = double_flip ? "uncorrectable" : "correctable";
  mask = double_flip ? MKH_IRQ_ECC_UE_MASK : MKH_IRQ_ECC_CE_MASK;
  past = 0;
  while (past < 3 && !test_over) begin
    if (past == 0 && (double_flip ? uncorrected : corrected) >= longint'(COUNT_MAX)) apb_write(MKH_IRQ_ENABLE, '0);
    ecc_single_event(double_flip, c);
    if (double_flip) uncorrected++;
    else corrected++;
    if ((double_flip ? uncorrected : corrected) > longint'(COUNT_MAX)) past++;
    expect_ecc(corrected, uncorrected, $sformatf("%s event %0d", kind, double_flip ? uncorrected : corrected));
    apb_expect(double_flip ? MKH_ECC_UE_LOG : MKH_ECC_CE_LOG, ecc_log_value(c), $sformatf(
               "%s event %0d, log of its kind", kind, double_flip ? uncorrected : corrected));
    apb_expect(double_flip ? MKH_ECC_CE_LOG : MKH_ECC_UE_LOG, other_log, $sformatf(
               "%s event, log of the other kind", kind));
    if (first_log == 0) first_log = ecc_first_value(c);
    apb_expect(MKH_ECC_FIRST_LOG, first_log, $sformatf("%s event, ECC_FIRST_LOG", kind));

    // past saturation every event still sets its status bit, and irq follows the enables
    if (past == 1) begin
      irq_source_check(mask, $sformatf("%s event past saturation", kind));
      apb_write(MKH_IRQ_ENABLE, MKH_IRQ_ECC_CE_MASK | MKH_IRQ_ECC_UE_MASK);
    end else begin
      expect_irq_status(mask, $sformatf("%s event %0d", kind, double_flip ? uncorrected : corrected));
      clear_irq_status();
    end
  end
endtask

task automatic test_ecc_count_saturate();
  longint corrected, uncorrected;
  bit [31:0] count, first_log, ce_log, ue_log;
  inject_case_t c;
  mesh_quiet_knobs();
  memory.read_latency = 4;
  memory.ready_rate = 1000;
  watchdog_limit = 4000000;
  ecc_next_set = $urandom_range(NUM_SETS - 1, 0);
  apb_write(MKH_IRQ_ENABLE, MKH_IRQ_ECC_CE_MASK | MKH_IRQ_ECC_UE_MASK);
  ecc_preload = 0;
  if (count_preload()) begin
    ecc_preload = longint'(COUNT_MAX) - BULK_MARGIN - BULK_PRELOADED;
    preload_count(COUNT_CE, ecc_preload);
    preload_count(COUNT_UE, ecc_preload);
    expect_ecc(ecc_preload, ecc_preload, "after the count preload");
  end

  bulk_phase();
  apb_read(MKH_ECC_COUNT, count);
  corrected   = get_field(count, MKH_ECC_COUNT_CORRECTED_MASK, MKH_ECC_COUNT_CORRECTED_SHIFT);
  uncorrected = get_field(count, MKH_ECC_COUNT_UNCORRECTED_MASK, MKH_ECC_COUNT_UNCORRECTED_SHIFT);
  if (corrected == COUNT_MAX || uncorrected == COUNT_MAX)
    $display("a count reached 0xFFFF in the bulk phase, so its last steps are not checked one by one");
  clear_irq_status();

  // one event at a time from here, the correctable count first
  apb_write(MKH_ECC_FIRST_LOG, '0);
  first_log = 0;
  apb_read(MKH_ECC_UE_LOG, ue_log);
  drive_to_saturation(0, corrected, uncorrected, first_log, ue_log);
  apb_read(MKH_ECC_CE_LOG, ce_log);
  drive_to_saturation(1, corrected, uncorrected, first_log, ce_log);
  apb_read(MKH_ECC_UE_LOG, ue_log);
  apb_read(MKH_ECC_CE_LOG, ce_log);

  // a write clears a saturated count and keeps every log
  apb_write(MKH_ECC_COUNT, $urandom());
  expect_ecc(0, 0, "after a write to the saturated ECC_COUNT");
  apb_expect(MKH_ECC_CE_LOG, ce_log, "ECC_CE_LOG after a write to ECC_COUNT");
  apb_expect(MKH_ECC_UE_LOG, ue_log, "ECC_UE_LOG after a write to ECC_COUNT");
  apb_expect(MKH_ECC_FIRST_LOG, first_log, "ECC_FIRST_LOG after a write to ECC_COUNT");
  ecc_single_event(0, c);
  ecc_single_event(1, c);
  expect_ecc(1, 1, "one event of each kind after the clear");
  clear_irq_status();

  // ECC_FIRST_LOG keeps an uncorrectable first event through a correctable one
  apb_write(MKH_ECC_FIRST_LOG, '0);
  apb_expect(MKH_ECC_FIRST_LOG, '0, "ECC_FIRST_LOG after a write of zero");
  ecc_single_event(1, c);
  first_log = ecc_first_value(c);
  ecc_single_event(0, c);
  apb_expect(MKH_ECC_FIRST_LOG, first_log, "ECC_FIRST_LOG after an uncorrectable then a correctable event");
  apb_expect(MKH_ECC_CE_LOG, ecc_log_value(c), "ECC_CE_LOG after the last event");
  expect_ecc(2, 2, "two events of each kind after the clear");
  clear_irq_status();

  if (memory.check_memory() != 0) fail("memory differs from the model after the bulk phase");
  apb_expect(MKH_AXI_ERR_COUNT, '0, "AXI_ERR_COUNT after ECC injection alone");
  apb_expect(MKH_REQ_ERR_COUNT, '0, "REQ_ERR_COUNT after ECC injection alone");
  memory.read_latency = 40;
  memory.ready_rate   = 800;
endtask

// TWO ERRORS IN ONE ROW
// Two lines hold ways 0 and 1 of a set, and their Evicts go out back to back, so the second
// Evict reads the row from the forwarding window and does not see the first one's fault. The
// first injection is armed ahead of them, and a second ERR_INJECT write is swept over the
// cycles around the first Evict's write. It lands in the second way only when it arrives after
// that write has taken the first injection and before the second Evict writes.
localparam int ROW_BOTH = 0;  // the second injection went to the second way
localparam int ROW_EARLY = 1;  // it replaced the first before the first write
localparam int ROW_LATE = 2;  // it was left armed
localparam int ROW_LOST = 3;  // it was taken by nothing and cleared
localparam int ROW_SEEN = 4;  // the second Evict already reported the first fault

typedef struct {
  int first_way;
  int first_double;
  int second_double;
} row_combo_t;

function automatic bit [31:0] row_log(int set, int way, int syndrome);
  inject_case_t c;
  c.set = set;
  c.way = way;
  c.syndrome = syndrome;
  return ecc_log_value(c);
endfunction

task automatic two_error_trial(row_combo_t combo, int set, int gap, int offset, output int outcome);
  longint line[2];
  int agent[2];
  int keys[2];
  int first_a, first_b, second_a, second_b, s1, s2, second_way, reported_double;
  bit armed;
  bit [31:0] count_before, count_after_evicts, count_after, ce_before, ue_before, rdata;
  longint corrected, uncorrected;
  string label;
  second_way = 1 - combo.first_way;
  agent[0]   = other_agent(-1);
  agent[1]   = other_agent(agent[0]);
  take_new_line(agent[0], set, line[0]);
  take_new_line(agent[1], set, line[1]);
  wait_quiet();
  wait_cycles(16);

  // distinct syndromes, so every outcome names its own log value
  first_a = random_code_bit();
  first_b = random_code_bit(first_a);
  s1 = expected_syndrome(first_a, first_b, combo.first_double);
  do begin
    second_a = random_code_bit();
    second_b = random_code_bit(second_a);
    s2 = expected_syndrome(second_a, second_b, combo.second_double);
  end while (s2 == s1);
  label = $sformatf(
      "set %0d, %s fault in way %0d then %s in way %0d, gap %0d, second write at %0d",
      set,
      combo.first_double ? "double" : "single",
      combo.first_way,
      combo.second_double ? "double" : "single",
      second_way,
      gap,
      offset
  );

  apb_read(MKH_ECC_COUNT, count_before);
  apb_read(MKH_ECC_CE_LOG, ce_before);
  apb_read(MKH_ECC_UE_LOG, ue_before);
  apb_write(MKH_ECC_FIRST_LOG, '0);
  clear_irq_status();
  apb_write(MKH_ERR_INJECT, inject_value(combo.first_double, first_a, first_b));
  fork
    begin
      keys[0] = issue(agent[combo.first_way], REQ_EVICT, line[combo.first_way]);
      wait_cycles(gap);
      keys[1] = issue(agent[second_way], REQ_EVICT, line[second_way]);
    end
    begin
      wait_cycles(offset);
      apb_write(MKH_ERR_INJECT, inject_value(combo.second_double, second_a, second_b));
    end
  join
  wait_done(keys[0]);
  wait_done(keys[1]);
  wait_cycles(16);
  apb_read(MKH_ERR_INJECT, rdata);
  armed = (rdata & MKH_ERR_INJECT_ARM_MASK) != 0;
  if (armed) apb_write(MKH_ERR_INJECT, '0);
  apb_read(MKH_ECC_COUNT, count_after_evicts);

  // two ReadOnces back to back, the second in the first one's forwarding window, then a third
  keys[0] = issue(io_agent(), REQ_READ_ONCE, line_in_set(set));
  keys[1] = issue(io_agent(), REQ_READ_ONCE, line_in_set(set));
  wait_done(keys[0]);
  wait_done(keys[1]);
  read_row(set);
  apb_read(MKH_ECC_COUNT, count_after);

  if (count_after_evicts != count_before) begin
    outcome = ROW_SEEN;
    $display("  %s: the second Evict reported the first fault", label);
    return;
  end

  // exactly one event, and the log tells where the second injection went
  corrected = get_field(count_after, MKH_ECC_COUNT_CORRECTED_MASK, MKH_ECC_COUNT_CORRECTED_SHIFT) -
      get_field(count_before, MKH_ECC_COUNT_CORRECTED_MASK, MKH_ECC_COUNT_CORRECTED_SHIFT);
  uncorrected = get_field(count_after, MKH_ECC_COUNT_UNCORRECTED_MASK, MKH_ECC_COUNT_UNCORRECTED_SHIFT) -
      get_field(count_before, MKH_ECC_COUNT_UNCORRECTED_MASK, MKH_ECC_COUNT_UNCORRECTED_SHIFT);
  outcome = -1;
  if (corrected + uncorrected != 1) begin
    fail($sformatf(
         "%s: %0d correctable and %0d uncorrectable events from the row, expected one", label, corrected, uncorrected));
    return;
  end
  apb_read(uncorrected ? MKH_ECC_UE_LOG : MKH_ECC_CE_LOG, rdata);
  apb_expect(uncorrected ? MKH_ECC_CE_LOG : MKH_ECC_UE_LOG, uncorrected ? ce_before : ue_before, $sformatf(
             "%s, log of the kind not reported", label));
  apb_expect(MKH_ECC_FIRST_LOG, rdata | field(uncorrected, MKH_ECC_LOG_FATAL_MASK, MKH_ECC_LOG_FATAL_SHIFT), $sformatf(
             "%s, ECC_FIRST_LOG", label));
  expect_irq_status(uncorrected ? MKH_IRQ_ECC_UE_MASK : MKH_IRQ_ECC_CE_MASK, label);
  clear_irq_status();

  if (rdata == row_log(set, second_way, s2)) begin
    outcome = ROW_BOTH;
    reported_double = combo.second_double;
  end else if (rdata == row_log(set, combo.first_way, s2)) begin
    outcome = ROW_EARLY;
    reported_double = combo.second_double;
  end else if (rdata == row_log(set, combo.first_way, s1)) begin
    outcome = armed ? ROW_LATE : ROW_LOST;
    reported_double = combo.first_double;
  end else begin
    fail($sformatf(
         "%s: the row reported %h, expected %h with both faults in it, %h or %h with one",
         label,
         rdata,
         row_log(
             set, second_way, s2
         ),
         row_log(
             set, combo.first_way, s2
         ),
         row_log(
             set, combo.first_way, s1
         )
         ));
    return;
  end
  if (reported_double != (uncorrected != 0)) fail($sformatf("%s: log %h was counted as the other kind", label, rdata));
  if (armed && outcome != ROW_LATE)
    fail($sformatf("%s: the second injection is still armed, but the row reported %h", label, rdata));
endtask

task automatic test_ecc_two_errors();
  row_combo_t combos[4];
  int outcome, set, trials;
  int tally[5];
  string pattern, first_pattern;
  mesh_quiet_knobs();
  memory.ready_rate = 1000;
  apb_write(MKH_IRQ_ENABLE, MKH_IRQ_ECC_CE_MASK | MKH_IRQ_ECC_UE_MASK);
  // the second fault must be the one that the rule reports, so that two faults show
  combos[0] = '{first_way: 1, first_double: 0, second_double: 0};
  combos[1] = '{first_way: 1, first_double: 1, second_double: 1};
  combos[2] = '{first_way: 0, first_double: 0, second_double: 1};
  combos[3] = '{first_way: 1, first_double: 0, second_double: 1};
  set = $urandom_range(NUM_SETS - 1, 0);
  foreach (combos[i]) begin
    foreach (tally[j]) tally[j] = 0;
    trials  = 0;
    pattern = "";
    for (int gap = 0; gap < 3; gap++) begin
      for (int offset = 0; offset < 16; offset++) begin
        two_error_trial(combos[i], set, gap, offset, outcome);
        if (outcome >= 0) tally[outcome]++;
        pattern = {
          pattern,
          outcome < 0 ? "?" : outcome == ROW_BOTH ? "2" : outcome == ROW_EARLY ? "e" :
                   outcome == ROW_LATE ? "l" : outcome == ROW_LOST ? "x" : "s"
        };
        trials++;
        set = (set + 1) % NUM_SETS;
      end
      pattern = {pattern, gap < 2 ? " " : ""};
    end
    $display("%s in way %0d, then %s: %0d trials, both in the row %0d, one by an early write %0d, %s %0d, %s %0d",
             combos[i].first_double ? "double" : "single", combos[i].first_way,
             combos[i].second_double ? "double" : "single", trials, tally[ROW_BOTH], tally[ROW_EARLY], "left armed",
             tally[ROW_LATE], "lost", tally[ROW_LOST]);
    $display("  Evicts 0, 1 and 2 cycles apart, second write at offsets 0 to 15: %s", pattern);
    if (tally[ROW_BOTH] == 0)
      fail($sformatf("combination %0d: no row held both faults, or its report broke the lowest-way rule", i));

    // where the second injection lands depends on timing alone, so every combination must agree
    if (i == 0) first_pattern = pattern;
    else if (pattern != first_pattern)
      fail($sformatf("combination %0d gave %s, combination 0 gave %s", i, pattern, first_pattern));
  end
endtask

// A WRITE IN THE FORWARDING WINDOW
// An agent's Evict frees way 0 with a single fault injected, and another agent's ReadShared of
// the same line follows a few cycles later and allocates way 0 again. A ReadShared that reads
// the row from the forwarding window rewrites the way, so no event may ever come of the fault.
// One that reads the RAM reports it. Either way the fault is reported at most once.
task automatic window_trial(int set, int gap, output int by_read, output int by_later);
  int a, b, key_evict, key_read, bit_a;
  longint line;
  bit [31:0] count_before, count_middle, count_after;
  string label;
  a = other_agent(-1);
  b = other_agent(a);
  take_new_line(a, set, line);
  wait_quiet();
  wait_cycles(16);
  label = $sformatf("ReadShared %0d cycles behind the Evict in set %0d", gap, set);
  apb_read(MKH_ECC_COUNT, count_before);
  bit_a = random_code_bit();
  apb_write(MKH_ERR_INJECT, inject_value(0, bit_a, 0));
  key_evict = issue(a, REQ_EVICT, line);
  wait_cycles(gap);
  key_read = issue(b, REQ_READ_SHARED, line);
  wait_done(key_evict);
  wait_done(key_read);
  wait_cycles(16);
  expect_disarmed(label);
  apb_read(MKH_ECC_COUNT, count_middle);
  read_row(set);
  apb_read(MKH_ECC_COUNT, count_after);
  by_read  = int'(count_middle - count_before);
  by_later = int'(count_after - count_middle);
  if (by_read + by_later > 1 || by_read < 0 || by_later < 0)
    fail($sformatf("%s: ECC_COUNT %h, then %h and %h for one fault", label, count_before, count_middle, count_after));

  // the entry names the new holder alone
  flow (other_agent(a, b), REQ_READ_UNIQUE, line, label);
  clear_irq_status();
endtask

task automatic test_ecc_window_overwrite();
  int by_read, by_later, set, removed;
  string pattern;
  mesh_quiet_knobs();
  memory.read_latency = 8;
  memory.ready_rate   = 1000;
  apb_write(MKH_IRQ_ENABLE, '0);
  set = $urandom_range(NUM_SETS - 1, 0);
  removed = 0;
  for (int round = 0; round < 2; round++) begin
    pattern = "";
    for (int gap = 0; gap < 12; gap++) begin
      window_trial(set, gap, by_read, by_later);
      set = (set + 1) % NUM_SETS;
      pattern = {pattern, by_read ? "r" : by_later ? "L" : "0"};
      if (by_read == 0 && by_later == 0) removed++;
      if (by_later) fail($sformatf("gap %0d: the fault outlived the ReadShared that rewrote its way", gap));
      if (by_read == 0 && by_later == 0 && pattern.len() > 1 && pattern[pattern.len()-2] == "r")
        fail($sformatf("gap %0d: the ReadShared was in the forwarding window, one cycle less was not", gap));
    end
    $display("ReadShared 0 to 11 cycles behind the Evict, event by the ReadShared (r), later (L) or none (0): %s",
             pattern);
  end
  if (removed == 0) fail("no ReadShared reached the forwarding window of the Evict");
endtask

// SATURATED MEMORY AND REQUEST COUNTS
task automatic test_err_count_clear();
  longint line;
  int key;
  test_err_count_saturate();
  apb_write(MKH_REQ_ERR_COUNT, $urandom());
  req_fails = 0;
  check_req_log("after a write to the saturated REQ_ERR_COUNT");
  refuse_and_check(other_agent(-1), REQ_READ_ONCE, fresh_line() << OFFSET_W, MKH_REQ_ERR_CODE_OPCODE,
                   "first refusal after the saturated count was cleared");
  apb_write(MKH_AXI_ERR_COUNT, '0);
  axi_read_fails  = 0;
  axi_write_fails = 0;
  check_axi_log("after a write to the saturated AXI_ERR_COUNT");
  line = fresh_line();
  ref_set_error(line, REF_ERR_RD_SLVERR | REF_ERR_WR_DECERR);
  run(io_agent(), REQ_READ_ONCE, line, key);
  run(io_agent(), REQ_WRITE_PARTIAL, line, key);
  wait_memory_quiet();
  check_axi_log("one failed read and one failed write after the saturated count was cleared");
  if (axi_read_fails != 1 || axi_write_fails != 1)
    fail($sformatf(
         "the port showed %0d failed reads and %0d failed writes, one each expected", axi_read_fails, axi_write_fails));
endtask

// CLEARS APART AND BIT POSITIONS
// Each ECC register clears alone, and DOUBLE with one position past the code word flips one bit.
task automatic test_ecc_log_clears();
  inject_case_t c, ce, ue;
  bit [31:0] first_log, armed;
  int bit_a;
  mesh_quiet_knobs();
  memory.read_latency = 8;
  apb_write(MKH_IRQ_ENABLE, '0);
  ecc_next_set = $urandom_range(NUM_SETS - 1, 0);

  // DOUBLE with BIT_B, then BIT_A, past the code word is a single fault
  for (int past = 0; past < 2; past++) begin
    bit_a = random_code_bit();
    if (past == 0) corrupt_freed_way(ecc_next_set, 1, bit_a, code_w() + $urandom_range(127 - code_w(), 0), c);
    else corrupt_freed_way(ecc_next_set, 1, code_w() + $urandom_range(127 - code_w(), 0), bit_a, c);
    c.double_flip = 0;
    c.syndrome = expected_syndrome(bit_a, 0, 0);
    ecc_next_set = (ecc_next_set + 1) % NUM_SETS;
    read_row(c.set);
    if (past == 0) first_log = ecc_first_value(c);
    expect_ecc(past + 1, 0, $sformatf("DOUBLE with BIT_%s past the code word", past ? "A" : "B"));
    apb_expect(MKH_ECC_CE_LOG, ecc_log_value(c), $sformatf(
               "DOUBLE with BIT_%s past the code word, ECC_CE_LOG", past ? "A" : "B"));
  end
  apb_expect(MKH_ECC_UE_LOG, '0, "ECC_UE_LOG after two single faults");

  // one register cleared at a time, by a write of zero, the rest kept
  ecc_single_event(1, ue);
  ecc_single_event(0, ce);
  expect_ecc(3, 1, "three correctable and one uncorrectable event");
  apb_write(MKH_ECC_CE_LOG, '0);
  apb_expect(MKH_ECC_CE_LOG, '0, "ECC_CE_LOG after a write of zero");
  apb_expect(MKH_ECC_UE_LOG, ecc_log_value(ue), "ECC_UE_LOG after a write to ECC_CE_LOG");
  apb_expect(MKH_ECC_FIRST_LOG, first_log, "ECC_FIRST_LOG after a write to ECC_CE_LOG");
  expect_ecc(3, 1, "after a write to ECC_CE_LOG");
  apb_write(MKH_ECC_UE_LOG, '0);
  apb_expect(MKH_ECC_UE_LOG, '0, "ECC_UE_LOG after a write of zero");
  apb_expect(MKH_ECC_FIRST_LOG, first_log, "ECC_FIRST_LOG after a write to ECC_UE_LOG");
  expect_ecc(3, 1, "after a write to ECC_UE_LOG");
  ecc_single_event(0, ce);
  apb_write(MKH_ECC_FIRST_LOG, '0);
  apb_expect(MKH_ECC_FIRST_LOG, '0, "ECC_FIRST_LOG after a write of zero");
  apb_expect(MKH_ECC_CE_LOG, ecc_log_value(ce), "ECC_CE_LOG after a write to ECC_FIRST_LOG");
  expect_ecc(4, 1, "after a write to ECC_FIRST_LOG");
  ecc_single_event(1, ue);
  apb_expect(MKH_ECC_FIRST_LOG, ecc_first_value(ue), "ECC_FIRST_LOG takes the next event");
  apb_expect(MKH_ECC_CE_LOG, ecc_log_value(ce), "ECC_CE_LOG after an uncorrectable event");
  apb_write(MKH_ECC_COUNT, '0);
  expect_ecc(0, 0, "after a write of zero to ECC_COUNT");
  apb_expect(MKH_ECC_UE_LOG, ecc_log_value(ue), "ECC_UE_LOG after a write to ECC_COUNT");
  apb_expect(MKH_ECC_FIRST_LOG, ecc_first_value(ue), "ECC_FIRST_LOG after a write to ECC_COUNT");
  clear_irq_status();

  // scrub's rewrite of a way in error leaves an armed injection alone
  bit_a = random_code_bit();
  corrupt_freed_way(ecc_next_set, 0, bit_a, 0, c);
  ecc_next_set = (ecc_next_set + 1) % NUM_SETS;
  apb_write(MKH_ERR_INJECT, inject_value(1, bit_a, random_code_bit(bit_a)));
  apb_read(MKH_ERR_INJECT, armed);
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_ENABLE_MASK);
  scrub_advance(longint'(NUM_SETS) + 1, 400 * longint'(NUM_SETS), "scrub over a fault with injection armed");
  expect_ecc(1, 0, "scrub over a fault with injection armed");
  apb_expect(MKH_ECC_CE_LOG, ecc_log_value(c), "ECC_CE_LOG after scrub found the fault");
  apb_expect(MKH_ERR_INJECT, armed, "ERR_INJECT after scrub rewrote a way in error");
  scrub_advance(longint'(NUM_SETS) + 1, 400 * longint'(NUM_SETS), "second scrub pass with injection armed");
  expect_ecc(1, 0, "second scrub pass with injection armed");
  apb_write(MKH_SCRUB_CTRL, MKH_SCRUB_CTRL_RESET);
  apb_write(MKH_ERR_INJECT, '0);
  clear_irq_status();
endtask

// CLEARS THAT MEET AN EVENT
// Each event is fired at cycle T0 in a quiet slice, so it reaches the register block at a fixed
// cycle, and one APB access is started at T0 plus an offset. A read sweep finds the first offset
// whose read shows the event, and a write sweep the last offset whose clear keeps it. irq shows
// IRQ_STATUS every cycle, which ties the two sweeps together: the rise gives the event's cycle,
// and the fall after a clear gives the write's. We take the read and write timing of the
// register block as the same for every register, so the distance between the two transitions
// must be the same for every register as for IRQ_STATUS. A clear that won over an event in the
// same cycle would move the write switch_offset one offset early.
localparam int EV_REQ = 0;  // refused request
localparam int EV_AXI_RD = 1;  // failed memory read
localparam int EV_AXI_WR = 2;  // failed memory write
localparam int EV_CE = 3;  // correctable directory error
localparam int EV_UE = 4;  // uncorrectable directory error
localparam int EV_FLUSH = 5;  // end of a flush
localparam int NUM_EV = 6;
localparam int SEL_LOG = 0;
localparam int SEL_COUNT = 1;
localparam int SEL_FIRST = 2;
localparam int SEL_IRQ = 3;
localparam int ACCESS_NONE = 0;
localparam int ACCESS_READ = 1;
localparam int ACCESS_WRITE = 2;
localparam int SWEEP_BEFORE = 12;  // offsets swept ahead of the irq rise
localparam int SWEEP_AFTER = 6;

typedef struct {
  bit [31:0] log;
  bit [31:0] first;
  longint addr;
} sweep_event_t;

bit sweep_watch;
longint sweep_rise;  // cycles of the first irq rise and the fall after it
longint sweep_fall;

always @(negedge clk) begin
  if (sweep_watch) begin
    if (irq === 1'b1 && sweep_rise < 0) sweep_rise = now;
    if (irq === 1'b0 && sweep_rise >= 0 && sweep_fall < 0) sweep_fall = now;
  end
end

function automatic string ev_name(int source);
  case (source)
    EV_REQ: return "refusal";
    EV_AXI_RD: return "read error";
    EV_AXI_WR: return "write error";
    EV_CE: return "correctable error";
    EV_UE: return "uncorrectable error";
    default: return "flush end";
  endcase
endfunction

function automatic string sel_name(int source, int sel);
  case (sel)
    SEL_LOG:
    return source == EV_REQ ? "REQ_ERR_LOG" : source <= EV_AXI_WR ? "AXI_ERR_LOG" :
        source == EV_CE ? "ECC_CE_LOG" : "ECC_UE_LOG";
    SEL_COUNT: return source == EV_REQ ? "REQ_ERR_COUNT" : source <= EV_AXI_WR ? "AXI_ERR_COUNT" : "ECC_COUNT";
    SEL_FIRST: return "ECC_FIRST_LOG";
    default: return "IRQ_STATUS";
  endcase
endfunction

function automatic bit [31:0] ev_irq_bit(int source);
  case (source)
    EV_REQ: return MKH_IRQ_REQ_ERR_MASK;
    EV_AXI_RD: return MKH_IRQ_AXI_RD_ERR_MASK;
    EV_AXI_WR: return MKH_IRQ_AXI_WR_ERR_MASK;
    EV_CE: return MKH_IRQ_ECC_CE_MASK;
    EV_UE: return MKH_IRQ_ECC_UE_MASK;
    default: return MKH_IRQ_FLUSH_DONE_MASK;
  endcase
endfunction

function automatic bit [APB_ADDR_W-1:0] sel_offset(int source, int sel);
  case (sel)
    SEL_LOG:
    return source == EV_REQ ? MKH_REQ_ERR_LOG : source <= EV_AXI_WR ? MKH_AXI_ERR_LOG :
        source == EV_CE ? MKH_ECC_CE_LOG : MKH_ECC_UE_LOG;
    SEL_COUNT: return source == EV_REQ ? MKH_REQ_ERR_COUNT : source <= EV_AXI_WR ? MKH_AXI_ERR_COUNT : MKH_ECC_COUNT;
    SEL_FIRST: return MKH_ECC_FIRST_LOG;
    default: return MKH_IRQ_STATUS;
  endcase
endfunction

function automatic bit [31:0] ev_count_value(int source, int n);
  case (source)
    EV_REQ: return n;
    EV_AXI_RD: return field(n, MKH_AXI_ERR_COUNT_READS_MASK, MKH_AXI_ERR_COUNT_READS_SHIFT);
    EV_AXI_WR: return field(n, MKH_AXI_ERR_COUNT_WRITES_MASK, MKH_AXI_ERR_COUNT_WRITES_SHIFT);
    EV_CE: return field(n, MKH_ECC_COUNT_CORRECTED_MASK, MKH_ECC_COUNT_CORRECTED_SHIFT);
    default: return field(n, MKH_ECC_COUNT_UNCORRECTED_MASK, MKH_ECC_COUNT_UNCORRECTED_SHIFT);
  endcase
endfunction

// every register of the source cleared, and its monitor with it
task automatic ev_clear(int source);
  case (source)
    EV_REQ: clear_req_logs();
    EV_AXI_RD, EV_AXI_WR: clear_axi_logs();
    EV_CE, EV_UE: begin
      apb_write(MKH_ECC_COUNT, '0);
      apb_write(source == EV_CE ? MKH_ECC_CE_LOG : MKH_ECC_UE_LOG, '0);
      apb_write(MKH_ECC_FIRST_LOG, '0);
    end
    default: apb_write(MKH_FLUSH_STATUS, MKH_FLUSH_STATUS_DONE_MASK);
  endcase
  apb_write(MKH_IRQ_STATUS, IRQ_ALL);
endtask

// an earlier event takes the other response code, so that the memory error log changes
task automatic ev_prepare(int source, bit earlier, output longint line, output inject_case_t c);
  int bit_a;
  line = fresh_line();
  case (source)
    EV_AXI_RD: ref_set_error(line, earlier ? REF_ERR_RD_DECERR : REF_ERR_RD_SLVERR);
    EV_AXI_WR: ref_set_error(line, earlier ? REF_ERR_WR_SLVERR : REF_ERR_WR_DECERR);
    EV_CE, EV_UE: begin
      bit_a = random_code_bit();
      corrupt_freed_way(ecc_next_set, source == EV_UE, bit_a, random_code_bit(bit_a), c);
      ecc_next_set = (ecc_next_set + 1) % NUM_SETS;
      line = line_in_set(c.set);
    end
    default:   ;
  endcase
endtask

// the request that raises the event, or -1 for a flush
task automatic ev_fire(int source, longint line, output int key);
  key = -1;
  case (source)
    EV_REQ: key = issue(other_agent(-1), REQ_READ_ONCE, line, -1, '1, '0, 1);
    EV_AXI_WR: key = issue(io_agent(), REQ_WRITE_PARTIAL, line, -1, '1, random_line());
    EV_FLUSH: apb_write(MKH_FLUSH_CTRL, MKH_FLUSH_CTRL_START_MASK);
    default: key = issue(io_agent(), REQ_READ_ONCE, line);
  endcase
endtask

task automatic ev_settle(int source, int key, inject_case_t c, output sweep_event_t e);
  bit [31:0] status;
  if (key >= 0) wait_done(key);
  if (source == EV_AXI_WR) wait_memory_quiet();
  if (source == EV_FLUSH) wait_flush_done(100 * NUM_SETS, "flush for a clear sweep");
  wait_cycles(16);
  e = '{default: 0};
  case (source)
    EV_REQ: begin
      e.log  = req_log_value(req_events[$]);
      e.addr = req_events[$].addr;
    end
    EV_AXI_RD, EV_AXI_WR: begin
      e.log  = axi_log_value(axi_events[$]);
      e.addr = axi_events[$].addr;
    end
    EV_CE, EV_UE: begin
      e.log   = ecc_log_value(c);
      e.first = ecc_first_value(c);
    end
    default: ;
  endcase
endtask

// One trial. outcome is 1 when the access found the event (a read) or left it in the register
// (a write), 0 when it did not, -1 on a value that is neither.
task automatic sweep_trial(int source, int sel, int access, int offset, output int outcome, output longint rise,
                           output longint fall);
  sweep_event_t old_event, new_event;
  inject_case_t c;
  longint line, t0, setup;
  int key;
  bit preload;
  bit [31:0] bitmask, rdata, final_value, new_value, old_value, lo, hi;
  bit [APB_ADDR_W-1:0] offset_reg;
  string label;
  bitmask = ev_irq_bit(source);
  offset_reg = sel_offset(source, sel);
  label = $sformatf(
      "%s, %s %s at offset %0d",
      ev_name(
          source
      ),
      sel_name(
          source, sel
      ),
      access == ACCESS_WRITE ? "cleared" : "read",
      offset
  );
  outcome = -1;
  ev_clear(source);
  apb_write(MKH_IRQ_ENABLE, bitmask);

  // an earlier event, so that a clear that is lost shows
  preload = sel != SEL_IRQ && source != EV_FLUSH && !(sel == SEL_FIRST && access == ACCESS_READ);
  if (preload) begin
    ev_prepare(source, 1, line, c);
    ev_fire(source, line, key);
    ev_settle(source, key, c, old_event);
    apb_write(MKH_IRQ_STATUS, bitmask);
  end

  ev_prepare(source, 0, line, c);
  sweep_rise  = -1;
  sweep_fall  = -1;
  sweep_watch = 1;
  fork
    begin
      wait_cycles(offset < 0 ? -offset : 0);
      t0 = now;
      ev_fire(source, line, key);
    end
    begin
      wait_cycles(offset > 0 ? offset : 0);
      setup = now;
      if (access == ACCESS_WRITE) apb_write(offset_reg, sel == SEL_IRQ ? bitmask : $urandom());
      else if (access == ACCESS_READ) apb_read(offset_reg, rdata);
    end
  join
  ev_settle(source, key, c, new_event);
  sweep_watch = 0;
  rise = sweep_rise < 0 ? -1 : sweep_rise - t0;
  fall = sweep_fall < 0 ? -1 : sweep_fall - setup;
  if (rise < 0) fail($sformatf("%s: irq never rose for the event", label));
  if (access == ACCESS_NONE) begin
    outcome = 1;
    return;
  end

  case (sel)
    SEL_LOG: begin
      new_value = new_event.log;
      old_value = old_event.log;
    end
    SEL_FIRST: begin
      new_value = new_event.first;
      old_value = preload ? old_event.first : 0;
    end
    SEL_COUNT: begin
      new_value = ev_count_value(source, access == ACCESS_READ ? 2 : 1);
      old_value = ev_count_value(source, access == ACCESS_READ ? 1 : 2);
    end
    default: begin
      new_value = bitmask;
      old_value = 0;
    end
  endcase
  if (sel == SEL_IRQ) begin
    new_value &= bitmask;
    old_value &= bitmask;
  end

  if (access == ACCESS_READ) begin
    if (new_value == old_value)
      fail($sformatf("%s: the event leaves the register at %h, as before it", label, new_value));
    if (sel == SEL_IRQ) rdata &= bitmask;
    if (rdata == new_value) outcome = 1;
    else if (rdata == old_value) outcome = 0;
    else
      fail($sformatf("%s: read %h, expected %h before the event or %h after it", label, rdata, old_value, new_value));
    return;
  end

  // a write leaves the event or nothing, never the earlier value
  apb_read(offset_reg, final_value);
  if (sel == SEL_IRQ) final_value &= bitmask;
  if (final_value == new_value) outcome = 1;
  else if (final_value == 0) outcome = 0;
  else
    fail($sformatf(
         "%s: %h after the clear, expected %h with the event kept or zero (%h before it)",
         label,
         final_value,
         new_value,
         old_value
         ));
  if (sel == SEL_LOG && source <= EV_AXI_WR) begin
    apb_read(source == EV_REQ ? MKH_REQ_ERR_ADDR_LO : MKH_AXI_ERR_ADDR_LO, lo);
    apb_read(source == EV_REQ ? MKH_REQ_ERR_ADDR_HI : MKH_AXI_ERR_ADDR_HI, hi);
    if (outcome == 1 && {hi[15:0], lo} !== new_event.addr[47:0])
      fail($sformatf(
           "%s: the log kept the event but its address reads %h_%h, expected %h", label, hi, lo, new_event.addr));
    if (outcome == 0 && {hi, lo} !== 0)
      fail($sformatf("%s: the log was cleared but its address reads %h_%h", label, hi, lo));
  end
endtask

// Sweeps one register with one kind of access. switch_offset is the first offset that found the
// event (a read) or the last that kept it (a write).
task automatic sweep_register(int source, int sel, int access, int first_offset, int last_offset, longint rise,
                              output int switch_offset, output longint fall);
  int outcome, previous;
  longint trial_rise, trial_fall;
  string pattern;
  switch_offset = -1000;
  fall = -1;
  previous = access == ACCESS_READ ? 0 : 1;
  pattern = "";
  for (int offset = first_offset; offset <= last_offset && !test_over; offset++) begin
    sweep_trial(source, sel, access, offset, outcome, trial_rise, trial_fall);
    pattern = {pattern, outcome < 0 ? "?" : outcome ? "1" : "0"};
    if (trial_rise >= 0 && trial_rise != rise)
      fail($sformatf(
           "%s, %s: irq rose %0d cycles after the event was fired, %0d in the first trial",
           ev_name(
               source
           ),
           sel_name(
               source, sel
           ),
           trial_rise,
           rise
           ));
    if (outcome < 0) continue;
    if (access == ACCESS_WRITE && sel == SEL_IRQ && outcome == 0) begin
      if (fall >= 0 && trial_fall != fall)
        fail($sformatf("%s: irq fell %0d and %0d cycles after a clear", ev_name(source), fall, trial_fall));
      fall = trial_fall;
    end
    if (outcome != previous) begin
      if (switch_offset != -1000)
        fail($sformatf("%s, %s: outcome changed twice along the sweep", ev_name(source), sel_name(source, sel)));
      switch_offset = access == ACCESS_READ ? offset : offset - 1;
    end
    previous = outcome;
  end
  $display("%s, %s %s at offsets %0d to %0d: %s", ev_name(source), sel_name(source, sel),
           access == ACCESS_READ ? "read" : "cleared", first_offset, last_offset, pattern);
  if (switch_offset == -1000 || switch_offset < first_offset || switch_offset >= last_offset)
    fail($sformatf("%s, %s: the sweep did not cross the event", ev_name(source), sel_name(source, sel)));
endtask

task automatic sweep_source(int source, ref int same_cycle[NUM_EV]);
  int sels[$];
  int outcome, first_offset, last_offset, irq_read, irq_write, read_at, write_at, distance;
  longint rise, fall, unused;
  sels = source == EV_FLUSH ?
  '{SEL_IRQ}
  : source >= EV_CE ?
  '{SEL_IRQ, SEL_LOG, SEL_COUNT, SEL_FIRST}
  :
  '{SEL_IRQ, SEL_LOG, SEL_COUNT};

  // the cycle of the irq rise, then the sweep around it
  sweep_trial(source, SEL_IRQ, ACCESS_NONE, 0, outcome, rise, unused);
  first_offset = int'(rise) - SWEEP_BEFORE;
  last_offset  = int'(rise) + SWEEP_AFTER;
  if (source == EV_FLUSH && first_offset < 4) first_offset = 4;

  sweep_register(source, SEL_IRQ, ACCESS_WRITE, first_offset, last_offset, rise, irq_write, fall);
  if (fall < 0) begin
    fail($sformatf("%s: no clear of IRQ_STATUS after the event was seen on irq", ev_name(source)));
    return;
  end
  // the clear at the offset whose fall would meet the rise is the one in the event's cycle
  same_cycle[source] = int'(rise - fall);
  if (irq_write != same_cycle[source])
    fail($sformatf(
         "%s: IRQ_STATUS kept the event up to offset %0d, the clear in the event's cycle is at %0d",
         ev_name(
             source
         ),
         irq_write,
         same_cycle[source]
         ));
  if (source == EV_FLUSH) return;
  sweep_register(source, SEL_IRQ, ACCESS_READ, first_offset, last_offset, rise, irq_read, unused);
  distance = irq_write - irq_read;

  foreach (sels[i]) begin
    if (sels[i] == SEL_IRQ) continue;
    sweep_register(source, sels[i], ACCESS_READ, first_offset, last_offset, rise, read_at, unused);
    sweep_register(source, sels[i], ACCESS_WRITE, first_offset, last_offset, rise, write_at, unused);
    $display("%s, %s: first read with the event at %0d, last clear that keeps it at %0d, in its cycle at %0d", ev_name(
             source), sel_name(source, sels[i]), read_at, write_at, read_at + distance);
    if (write_at != read_at + distance)
      fail($sformatf(
           "%s, %s: kept by clears up to offset %0d, but the clear in the event's cycle is at %0d",
           ev_name(
               source
           ),
           sel_name(
               source, sels[i]
           ),
           write_at,
           read_at + distance
           ));
  end
endtask

task automatic test_clear_same_cycle();
  int same_cycle[NUM_EV];
  mesh_quiet_knobs();
  memory.read_latency = 8;
  memory.ready_rate = 1000;
  memory.interleave = 0;
  memory.error_beats_force = 1;
  memory.b_delay_min = 6;
  memory.b_delay_max = 6;
  memory.exokay_rate = 0;
  data_delay_min = 0;
  data_delay_max = 0;
  ecc_next_set = $urandom_range(NUM_SETS - 1, 0);
  for (int source = 0; source < NUM_EV; source++) sweep_source(source, same_cycle);
  apb_write(MKH_IRQ_ENABLE, MKH_IRQ_ENABLE_RESET);
  memory.defaults();
endtask

// TEST SELECTION
task automatic run_test_ras2(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  ras_monitor_reset();
  case (name)
    "top_ecc_count_saturate": test_ecc_count_saturate();
    "top_ecc_two_errors": test_ecc_two_errors();
    "top_clear_same_cycle": test_clear_same_cycle();
    "top_ecc_window_overwrite": test_ecc_window_overwrite();
    "top_err_count_clear": test_err_count_clear();
    "top_ecc_log_clears": test_ecc_log_clears();
    default: found = 1'b0;
  endcase
endtask
