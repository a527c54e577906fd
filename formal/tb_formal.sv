module tb_formal;
  localparam NUM_CA = 4;
  localparam NUM_PTRS = 2;
  localparam NUM_SETS = 4;
  localparam NUM_TRK = 16;
  localparam SET_W = $clog2(NUM_SETS);
  localparam PTR_W = $clog2(NUM_CA);
  localparam TRK_W = $clog2(NUM_TRK);
  localparam BENCHES = 3;
  localparam SEGMENTS = 8;
  localparam SEGMENT_CYCLES = 20000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #5 clk = ~clk;

  // SHARER ENCODER STIMULUS
  // The encoder runs at two pointers, at one pointer, and at five agents, where the last
  // of the four groups is never used. Each bench draws its own ops.
  reg [2:0] enc_op_pick[0:2];
  reg enc_agent_io[0:2];
  reg [2:0] enc_agent_pick[0:2];
  reg enc_mode;

  mkh_sharer_enc_fv #(
      .NUM_CA  (NUM_CA),
      .NUM_PTRS(NUM_PTRS)
  ) u_enc (
      .clk          (clk),
      .rst          (rst),
      .op_pick      (enc_op_pick[0]),
      .agent_io     (enc_agent_io[0]),
      .agent_pick   (enc_agent_pick[0][PTR_W-1:0]),
      .overflow_mode(enc_mode)
  );

  mkh_sharer_enc_fv #(
      .NUM_CA  (NUM_CA),
      .NUM_PTRS(1)
  ) u_enc_one (
      .clk          (clk),
      .rst          (rst),
      .op_pick      (enc_op_pick[1]),
      .agent_io     (enc_agent_io[1]),
      .agent_pick   (enc_agent_pick[1][PTR_W-1:0]),
      .overflow_mode(enc_mode)
  );

  mkh_sharer_enc_fv #(
      .NUM_CA  (5),
      .NUM_PTRS(NUM_PTRS)
  ) u_enc_odd (
      .clk          (clk),
      .rst          (rst),
      .op_pick      (enc_op_pick[2]),
      .agent_io     (enc_agent_io[2]),
      .agent_pick   (enc_agent_pick[2]),
      .overflow_mode(enc_mode)
  );

  // DIRECTORY STIMULUS, one set of inputs per bench
  // Bench 0 has 2 ways, bench 1 has 4 ways, bench 2 has 2 ways and one pointer.
  reg top_want[0:BENCHES-1];
  reg [1:0] top_kind_pick[0:BENCHES-1];
  reg [2:0] top_opcode_pick[0:BENCHES-1];
  reg [2:0] top_tag[0:BENCHES-1];
  reg [SET_W-1:0] top_set[0:BENCHES-1];
  reg [PTR_W-1:0] top_agent_pick[0:BENCHES-1];
  reg [TRK_W-1:0] top_trk[0:BENCHES-1];
  reg [7:0] top_txn[0:BENCHES-1];
  reg aop_want[0:BENCHES-1];
  reg aop_evict[0:BENCHES-1];
  reg [2:0] aop_opcode_pick[0:BENCHES-1];
  reg [2:0] aop_tag[0:BENCHES-1];
  reg [SET_W-1:0] aop_set[0:BENCHES-1];
  reg [PTR_W-1:0] aop_agent_pick[0:BENCHES-1];
  reg [TRK_W-1:0] aop_trk[0:BENCHES-1];
  reg [7:0] aop_txn[0:BENCHES-1];
  reg [3:0] busy_pick[0:BENCHES-1];
  reg [1:0] victim_done[0:BENCHES-1];
  reg [1:0] resv_pick[0:BENCHES-1];
  reg [2*TRK_W-1:0] resv_trk_pick[0:BENCHES-1];
  reg held_pick[0:BENCHES-1];
  reg mode_pick[0:BENCHES-1];

  mkh_dir_fv #(
      .NUM_CA  (NUM_CA),
      .NUM_PTRS(NUM_PTRS),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(2),
      .TAG_BITS(2)
  ) u_dir_ways2 (
      .clk            (clk),
      .rst            (rst),
      .top_want       (top_want[0]),
      .top_kind_pick  (top_kind_pick[0]),
      .top_opcode_pick(top_opcode_pick[0]),
      .top_tag        (top_tag[0][1:0]),
      .top_set        (top_set[0]),
      .top_agent_pick (top_agent_pick[0]),
      .top_trk        (top_trk[0]),
      .top_txn        (top_txn[0]),
      .aop_want       (aop_want[0]),
      .aop_evict      (aop_evict[0]),
      .aop_opcode_pick(aop_opcode_pick[0]),
      .aop_tag        (aop_tag[0][1:0]),
      .aop_set        (aop_set[0]),
      .aop_agent_pick (aop_agent_pick[0]),
      .aop_trk        (aop_trk[0]),
      .aop_txn        (aop_txn[0]),
      .busy_pick      (busy_pick[0][1:0]),
      .victim_done    (victim_done[0]),
      .resv_pick      (resv_pick[0]),
      .resv_trk_pick  (resv_trk_pick[0]),
      .held_pick      (held_pick[0]),
      .overflow_mode  (mode_pick[0])
  );

  mkh_dir_fv #(
      .NUM_CA  (NUM_CA),
      .NUM_PTRS(NUM_PTRS),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(4),
      .TAG_BITS(3)
  ) u_dir_ways4 (
      .clk            (clk),
      .rst            (rst),
      .top_want       (top_want[1]),
      .top_kind_pick  (top_kind_pick[1]),
      .top_opcode_pick(top_opcode_pick[1]),
      .top_tag        (top_tag[1]),
      .top_set        (top_set[1]),
      .top_agent_pick (top_agent_pick[1]),
      .top_trk        (top_trk[1]),
      .top_txn        (top_txn[1]),
      .aop_want       (aop_want[1]),
      .aop_evict      (aop_evict[1]),
      .aop_opcode_pick(aop_opcode_pick[1]),
      .aop_tag        (aop_tag[1]),
      .aop_set        (aop_set[1]),
      .aop_agent_pick (aop_agent_pick[1]),
      .aop_trk        (aop_trk[1]),
      .aop_txn        (aop_txn[1]),
      .busy_pick      (busy_pick[1]),
      .victim_done    (victim_done[1]),
      .resv_pick      (resv_pick[1]),
      .resv_trk_pick  (resv_trk_pick[1]),
      .held_pick      (held_pick[1]),
      .overflow_mode  (mode_pick[1])
  );

  mkh_dir_fv #(
      .NUM_CA  (NUM_CA),
      .NUM_PTRS(1),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(2),
      .TAG_BITS(2)
  ) u_dir_one (
      .clk            (clk),
      .rst            (rst),
      .top_want       (top_want[2]),
      .top_kind_pick  (top_kind_pick[2]),
      .top_opcode_pick(top_opcode_pick[2]),
      .top_tag        (top_tag[2][1:0]),
      .top_set        (top_set[2]),
      .top_agent_pick (top_agent_pick[2]),
      .top_trk        (top_trk[2]),
      .top_txn        (top_txn[2]),
      .aop_want       (aop_want[2]),
      .aop_evict      (aop_evict[2]),
      .aop_opcode_pick(aop_opcode_pick[2]),
      .aop_tag        (aop_tag[2][1:0]),
      .aop_set        (aop_set[2]),
      .aop_agent_pick (aop_agent_pick[2]),
      .aop_trk        (aop_trk[2]),
      .aop_txn        (aop_txn[2]),
      .busy_pick      (busy_pick[2][1:0]),
      .victim_done    (victim_done[2]),
      .resv_pick      (resv_pick[2]),
      .resv_trk_pick  (resv_trk_pick[2]),
      .held_pick      (held_pick[2]),
      .overflow_mode  (mode_pick[2])
  );

  // RANDOM DRIVE
  // Busy ways, victim releases and reservations are kept rare so that most ops go through.
  // The overflow mode holds for stretches of cycles so that both kinds pile up.
  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic draw;
    int bench;
    for (bench = 0; bench < 3; bench++) begin
      enc_op_pick[bench] = chance(35) ? 3'd1 : chance(50) ? 3'd2 : $urandom;
      enc_agent_io[bench] = chance(10);
      enc_agent_pick[bench] = $urandom;
    end
    if (chance(10)) enc_mode = $urandom;
    for (bench = 0; bench < BENCHES; bench++) begin
      top_want[bench] = chance(45);
      top_kind_pick[bench] = chance(80) ? 2'd0 : $urandom;
      top_opcode_pick[bench] = chance(50) ? 3'd0 : $urandom;
      top_tag[bench] = $urandom;
      top_set[bench] = chance(60) ? {SET_W{1'b0}} : $urandom;
      top_agent_pick[bench] = $urandom;
      top_trk[bench] = $urandom;
      top_txn[bench] = $urandom;
      aop_want[bench] = chance(60);
      aop_evict[bench] = chance(45);
      aop_opcode_pick[bench] = chance(50) ? 3'd0 : $urandom;
      aop_tag[bench] = $urandom;
      aop_set[bench] = chance(60) ? {SET_W{1'b0}} : $urandom;
      aop_agent_pick[bench] = $urandom;
      aop_trk[bench] = $urandom;
      aop_txn[bench] = $urandom;
      busy_pick[bench] = chance(20) ? $urandom : 4'b0;
      victim_done[bench] = {chance(8), chance(8)};
      resv_pick[bench] = {chance(5), chance(5)};
      resv_trk_pick[bench] = $urandom;
      held_pick[bench] = chance(50);
      if (chance(5)) mode_pick[bench] = $urandom;
    end
  endtask

  // Most Evicts come from an agent that holds the line in the model, since the harness
  // holds back an Evict that a counted or coarse entry could not take.
  `define PICK_HOLDER(index, bench, ways, tag_bits) \
    begin \
      holders = '0; \
      for (way = 0; way < ways; way++) begin \
        entry = aop_set[index] * ways + way; \
        if (bench.shadow_state_reg[entry*3+:3] != 3'd0 && \
            bench.shadow_tag_reg[entry*tag_bits+:tag_bits] == aop_tag[index][tag_bits-1:0]) \
          holders = bench.shadow_holders_reg[entry*NUM_CA+:NUM_CA]; \
      end \
      if (aop_evict[index] && holders != 0 && chance(80)) begin \
        do aop_agent_pick[index] = $urandom; while (!holders[aop_agent_pick[index]]); \
      end \
    end

  `define PICK_ENC_HOLDER(index, bench) \
    if (enc_op_pick[index] == 3'd2 && bench.holders_reg != 0 && chance(80)) begin \
      do enc_agent_pick[index] = $urandom; \
      while (enc_agent_pick[index] >= $bits(bench.holders_reg) || !bench.holders_reg[enc_agent_pick[index]]); \
    end

  task automatic pick_holders;
    logic [NUM_CA-1:0] holders;
    int way;
    int entry;
    `PICK_HOLDER(0, u_dir_ways2, 2, 2)
    `PICK_HOLDER(1, u_dir_ways4, 4, 3)
    `PICK_HOLDER(2, u_dir_one, 2, 2)
    `PICK_ENC_HOLDER(0, u_enc)
    `PICK_ENC_HOLDER(1, u_enc_one)
    `PICK_ENC_HOLDER(2, u_enc_odd)
  endtask

  // SCENARIO COUNTS
  int overflows[0:BENCHES-1];
  int count_frees[0:BENCHES-1];
  int count_owners[0:BENCHES-1];
  int same_sets[0:BENCHES-1];
  int races[0:BENCHES-1];
  int victims[0:BENCHES-1];
  int evict_victims[0:BENCHES-1];
  int evicts[0:BENCHES-1];
  int held_bounces[0:BENCHES-1];
  int coarse_overflows[0:BENCHES-1];
  int coarse_adds[0:BENCHES-1];
  int coarse_frees[0:BENCHES-1];
  int coarse_owners[0:BENCHES-1];
  int coarse_races[0:BENCHES-1];
  int coarse_same_sets[0:BENCHES-1];
  int coarse_victims[0:BENCHES-1];
  int coarse_clears[0:BENCHES-1];
  int coarse_atomics[0:BENCHES-1];
  int enc_overflows;
  int enc_count_frees;
  int enc_coarse_overflows[0:2];
  int enc_coarse_frees[0:2];
  int enc_coarse_clears[0:2];

  `define COUNT_BENCH(index, bench) \
    overflows[index] += bench.checking && bench.seen_overflow; \
    count_frees[index] += bench.checking && bench.seen_count_free; \
    count_owners[index] += bench.checking && bench.seen_count_owner; \
    same_sets[index] += bench.checking && bench.seen_same_set; \
    races[index] += bench.checking && bench.seen_race; \
    victims[index] += bench.checking && bench.seen_victim; \
    evict_victims[index] += bench.checking && bench.seen_evict_victim; \
    evicts[index] += bench.checking && bench.m_ecomp_valid; \
    held_bounces[index] += bench.checking && bench.seen_held_bounce; \
    coarse_overflows[index] += bench.checking && bench.seen_overflow_coarse; \
    coarse_adds[index] += bench.checking && bench.seen_coarse_add; \
    coarse_frees[index] += bench.checking && bench.seen_coarse_free; \
    coarse_owners[index] += bench.checking && bench.seen_coarse_owner; \
    coarse_races[index] += bench.checking && bench.seen_coarse_race; \
    coarse_same_sets[index] += bench.checking && bench.seen_coarse_same_set; \
    coarse_victims[index] += bench.checking && bench.seen_coarse_victim; \
    coarse_clears[index] += bench.checking && bench.seen_coarse_clear; \
    coarse_atomics[index] += bench.checking && bench.seen_coarse_atomic;

  `define COUNT_ENC(index, bench) \
    enc_coarse_overflows[index] += bench.checking && bench.seen_overflow_coarse; \
    enc_coarse_frees[index] += bench.checking && bench.seen_coarse_free; \
    enc_coarse_clears[index] += bench.checking && bench.seen_coarse_clear_group;

  always @(posedge clk) begin
    if (!rst) begin
      `COUNT_BENCH(0, u_dir_ways2)
      `COUNT_BENCH(1, u_dir_ways4)
      `COUNT_BENCH(2, u_dir_one)
      enc_overflows += u_enc.checking && u_enc.seen_overflow;
      enc_count_frees += u_enc.checking && u_enc.state_reg == 3'd2 && u_enc.frees;
      `COUNT_ENC(0, u_enc)
      `COUNT_ENC(1, u_enc_one)
      `COUNT_ENC(2, u_enc_odd)
    end
  end

  // RUN
  // Each segment starts from reset, so the init sweep and a reset in mid-traffic are both seen.
  int segment;
  int cycle;
  int bench;
  int missing;
  initial begin
    enc_mode = 1'b0;
    for (bench = 0; bench < BENCHES; bench++) mode_pick[bench] = bench[0];
    draw();
    for (segment = 0; segment < SEGMENTS; segment++) begin
      rst = 1'b1;
      repeat (3) @(negedge clk) draw();
      rst = 1'b0;
      for (cycle = 0; cycle < SEGMENT_CYCLES; cycle++) begin
        @(negedge clk) draw();
        pick_holders();
      end
    end

    missing = 0;
    for (bench = 0; bench < BENCHES; bench++) begin
      $display("bench %0d: evicts %0d overflows %0d count frees %0d count to owner %0d same set %0d races %0d victims %0d evicts on victims %0d held bounces %0d",
               bench, evicts[bench], overflows[bench], count_frees[bench], count_owners[bench],
               same_sets[bench], races[bench], victims[bench], evict_victims[bench], held_bounces[bench]);
      $display("bench %0d coarse: overflows %0d adds %0d frees %0d to owner %0d races %0d same set %0d victims %0d clear groups %0d atomics %0d",
               bench, coarse_overflows[bench], coarse_adds[bench], coarse_frees[bench], coarse_owners[bench],
               coarse_races[bench], coarse_same_sets[bench], coarse_victims[bench], coarse_clears[bench],
               coarse_atomics[bench]);
      if (overflows[bench] == 0 || count_frees[bench] == 0 || count_owners[bench] == 0 ||
          same_sets[bench] == 0 || races[bench] == 0 || victims[bench] == 0 ||
          evict_victims[bench] == 0 || held_bounces[bench] == 0 ||
          coarse_overflows[bench] == 0 || coarse_adds[bench] == 0 || coarse_frees[bench] == 0 ||
          coarse_owners[bench] == 0 || coarse_races[bench] == 0 || coarse_same_sets[bench] == 0 ||
          coarse_victims[bench] == 0 || coarse_atomics[bench] == 0)
        missing++;
    end
    // only one pointer leaves room for a clear group at four agents
    if (coarse_clears[0] != 0 || coarse_clears[1] != 0 || coarse_clears[2] == 0) missing++;

    $display("encoder: overflows %0d count frees %0d", enc_overflows, enc_count_frees);
    for (bench = 0; bench < 3; bench++)
      $display("encoder %0d coarse: overflows %0d frees %0d clear groups %0d", bench,
               enc_coarse_overflows[bench], enc_coarse_frees[bench], enc_coarse_clears[bench]);
    if (enc_overflows == 0 || enc_count_frees == 0) missing++;
    for (bench = 0; bench < 3; bench++)
      if (enc_coarse_overflows[bench] == 0 || enc_coarse_frees[bench] == 0) missing++;
    if (enc_coarse_clears[0] != 0 || enc_coarse_clears[1] == 0 || enc_coarse_clears[2] == 0) missing++;

    if (missing != 0) $error("a scenario count is off");
    else $display("TEST formal_sva PASSED");
    $finish;
  end

endmodule
