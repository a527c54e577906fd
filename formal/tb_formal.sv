module tb_formal;
  localparam NUM_CA = 4;
  localparam NUM_PTRS = 2;
  localparam NUM_SETS = 4;
  localparam NUM_TRK = 16;
  localparam SET_W = $clog2(NUM_SETS);
  localparam PTR_W = $clog2(NUM_CA);
  localparam TRK_W = $clog2(NUM_TRK);
  localparam SEGMENTS = 8;
  localparam SEGMENT_CYCLES = 2500;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #5 clk = ~clk;

  // SHARER ENCODER STIMULUS
  reg [2:0] enc_op_pick;
  reg enc_agent_io;
  reg [PTR_W-1:0] enc_agent_pick;

  mkh_sharer_enc_fv #(
      .NUM_CA  (NUM_CA),
      .NUM_PTRS(NUM_PTRS)
  ) u_enc (
      .clk       (clk),
      .rst       (rst),
      .op_pick   (enc_op_pick),
      .agent_io  (enc_agent_io),
      .agent_pick(enc_agent_pick)
  );

  // DIRECTORY STIMULUS, one set of inputs per way count
  reg top_want[0:1];
  reg [1:0] top_kind_pick[0:1];
  reg [2:0] top_opcode_pick[0:1];
  reg [2:0] top_tag[0:1];
  reg [SET_W-1:0] top_set[0:1];
  reg [PTR_W-1:0] top_agent_pick[0:1];
  reg [TRK_W-1:0] top_trk[0:1];
  reg [7:0] top_txn[0:1];
  reg aop_want[0:1];
  reg aop_evict[0:1];
  reg [2:0] aop_opcode_pick[0:1];
  reg [2:0] aop_tag[0:1];
  reg [SET_W-1:0] aop_set[0:1];
  reg [PTR_W-1:0] aop_agent_pick[0:1];
  reg [TRK_W-1:0] aop_trk[0:1];
  reg [7:0] aop_txn[0:1];
  reg [3:0] busy_pick[0:1];
  reg [1:0] victim_done[0:1];
  reg [1:0] resv_pick[0:1];
  reg [2*TRK_W-1:0] resv_trk_pick[0:1];
  reg held_pick[0:1];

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
      .held_pick      (held_pick[0])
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
      .held_pick      (held_pick[1])
  );

  // RANDOM DRIVE
  // Busy ways, victim releases and reservations are kept rare so that most ops go through.
  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic draw;
    int bench;
    enc_op_pick = $urandom;
    enc_agent_io = chance(10);
    enc_agent_pick = $urandom;
    for (bench = 0; bench < 2; bench++) begin
      top_want[bench] = chance(45);
      top_kind_pick[bench] = chance(80) ? 2'd0 : $urandom;
      top_opcode_pick[bench] = $urandom;
      top_tag[bench] = $urandom;
      top_set[bench] = chance(60) ? {SET_W{1'b0}} : $urandom;
      top_agent_pick[bench] = $urandom;
      top_trk[bench] = $urandom;
      top_txn[bench] = $urandom;
      aop_want[bench] = chance(60);
      aop_evict[bench] = chance(45);
      aop_opcode_pick[bench] = $urandom;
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
    end
  endtask

  // SCENARIO COUNTS
  int overflows[0:1];
  int count_frees[0:1];
  int count_owners[0:1];
  int same_sets[0:1];
  int races[0:1];
  int victims[0:1];
  int evict_victims[0:1];
  int evicts[0:1];
  int held_bounces[0:1];
  int enc_overflows;
  int enc_count_frees;

  always @(posedge clk) begin
    if (!rst) begin
      overflows[0] += u_dir_ways2.checking && u_dir_ways2.seen_overflow;
      count_frees[0] += u_dir_ways2.checking && u_dir_ways2.seen_count_free;
      count_owners[0] += u_dir_ways2.checking && u_dir_ways2.seen_count_owner;
      same_sets[0] += u_dir_ways2.checking && u_dir_ways2.seen_same_set;
      races[0] += u_dir_ways2.checking && u_dir_ways2.seen_race;
      victims[0] += u_dir_ways2.checking && u_dir_ways2.seen_victim;
      evict_victims[0] += u_dir_ways2.checking && u_dir_ways2.seen_evict_victim;
      evicts[0] += u_dir_ways2.checking && u_dir_ways2.m_ecomp_valid;
      held_bounces[0] += u_dir_ways2.checking && u_dir_ways2.seen_held_bounce;
      overflows[1] += u_dir_ways4.checking && u_dir_ways4.seen_overflow;
      count_frees[1] += u_dir_ways4.checking && u_dir_ways4.seen_count_free;
      count_owners[1] += u_dir_ways4.checking && u_dir_ways4.seen_count_owner;
      same_sets[1] += u_dir_ways4.checking && u_dir_ways4.seen_same_set;
      races[1] += u_dir_ways4.checking && u_dir_ways4.seen_race;
      victims[1] += u_dir_ways4.checking && u_dir_ways4.seen_victim;
      evict_victims[1] += u_dir_ways4.checking && u_dir_ways4.seen_evict_victim;
      evicts[1] += u_dir_ways4.checking && u_dir_ways4.m_ecomp_valid;
      held_bounces[1] += u_dir_ways4.checking && u_dir_ways4.seen_held_bounce;
      enc_overflows += u_enc.checking && u_enc.state_reg == 3'd1 && u_enc.state_next == 3'd2;
      enc_count_frees += u_enc.checking && u_enc.state_reg == 3'd2 && u_enc.frees;
    end
  end

  // RUN
  // Each segment starts from reset, so the init sweep and a reset in mid-traffic are both seen.
  int segment;
  int cycle;
  int bench;
  int missing;
  initial begin
    draw();
    for (segment = 0; segment < SEGMENTS; segment++) begin
      rst = 1'b1;
      repeat (3) @(negedge clk) draw();
      rst = 1'b0;
      for (cycle = 0; cycle < SEGMENT_CYCLES; cycle++) @(negedge clk) draw();
    end

    missing = 0;
    for (bench = 0; bench < 2; bench++) begin
      $display("ways %0d: evicts %0d overflows %0d count frees %0d count to owner %0d same set %0d races %0d victims %0d evicts on victims %0d held bounces %0d",
               bench ? 4 : 2, evicts[bench], overflows[bench], count_frees[bench], count_owners[bench],
               same_sets[bench], races[bench], victims[bench], evict_victims[bench], held_bounces[bench]);
      if (overflows[bench] == 0 || count_frees[bench] == 0 || count_owners[bench] == 0 ||
          same_sets[bench] == 0 || races[bench] == 0 || victims[bench] == 0 ||
          evict_victims[bench] == 0 || held_bounces[bench] == 0)
        missing++;
    end
    $display("encoder: overflows %0d count frees %0d", enc_overflows, enc_count_frees);
    if (enc_overflows == 0 || enc_count_frees == 0) missing++;
    if (missing != 0) $error("a scenario was never reached");
    else $display("TEST formal_sva PASSED");
    $finish;
  end

endmodule
