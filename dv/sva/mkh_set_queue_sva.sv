module mkh_set_queue_sva #(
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
    res_valid,
    res_trk,
    res_kind,
    res_bounce,
    res_bounce_why,
    res_way_valid,
    res_set,
    busy,
    line,
    set_wait,
    set_join,
    set_join_me,
    set_join_pred_valid,
    set_join_pred,
    set_head_match,
    set_tail_match
);
  `include "mkh_defs.vh"

  input wire clk;
  input wire rst;
  input wire res_valid;
  input wire [TRK_W-1:0] res_trk;
  input wire [DOP_W-1:0] res_kind;
  input wire res_bounce;
  input wire [BNC_W-1:0] res_bounce_why;
  input wire res_way_valid;
  input wire [SET_W-1:0] res_set;
  input wire [NUM_TRK-1:0] busy;
  input wire [NUM_TRK*LINE_W-1:0] line;
  input wire [NUM_TRK-1:0] set_wait;
  input wire set_join;
  input wire [NUM_REQ_TRK-1:0] set_join_me;
  input wire set_join_pred_valid;
  input wire [TRK_W-1:0] set_join_pred;
  input wire [NUM_REQ_TRK-1:0] set_head_match;
  input wire [NUM_REQ_TRK-1:0] set_tail_match;

  wire lookup_ok = res_valid && (res_kind == DOP_LOOKUP) && !res_bounce;
  wire lookup_claim = lookup_ok && res_way_valid;
  wire lookup_join = res_valid && (res_kind == DOP_LOOKUP) && res_bounce
      && (res_bounce_why != BNC_VICTIM_MATCH);

  // QUEUE MODEL
  // Queue membership, join cycle and set of every tracker, kept from the lookup results
  // alone. ahead and behind count the waiters of the same set that joined before and
  // after, and passed counts the lookups accepted from that queue since the join.
  reg [NUM_TRK-1:0] waiting;
  longint cycle;
  longint join_cycle[NUM_TRK];
  reg [SET_W-1:0] join_set[NUM_TRK];
  int ahead[NUM_TRK];
  int ahead_at_join[NUM_TRK];
  int behind[NUM_TRK];
  int passed[NUM_TRK];
  int res_set_count;
  wire res_waits = waiting[res_trk];
  wire model_join = lookup_join && !res_waits;
  wire model_leave = lookup_ok && res_waits;

  always @* begin
    res_set_count = 0;
    for (int u = 0; u < NUM_TRK; u++) begin
      if (waiting[u] && join_set[u] == res_set) res_set_count++;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      waiting <= {NUM_TRK{1'b0}};
      cycle   <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int u = 0; u < NUM_TRK; u++) begin
        if (waiting[u] && (u != int'(res_trk)) && (join_set[u] == res_set)) begin
          if (model_join) behind[u] <= behind[u] + 1;
          if (model_leave) begin
            passed[u] <= passed[u] + 1;
            if (join_cycle[res_trk] < join_cycle[u]) ahead[u] <= ahead[u] - 1;
            else behind[u] <= behind[u] - 1;
          end
        end
      end
      if (model_join) begin
        waiting[res_trk]       <= 1'b1;
        join_cycle[res_trk]    <= cycle;
        join_set[res_trk]      <= res_set;
        ahead[res_trk]         <= res_set_count;
        ahead_at_join[res_trk] <= res_set_count;
        behind[res_trk]        <= 0;
        passed[res_trk]        <= 0;
      end
      if (lookup_ok) waiting[res_trk] <= 1'b0;
    end
  end

  // QUEUE SHAPE
  // One head per set, seen at every busy-way query, and one tail per set at every join.
  a_set_one_head :
  assert property (@(posedge clk) disable iff (rst) $onehot0(set_head_match));
  a_set_one_tail :
  assert property (@(posedge clk) disable iff (rst) set_join |-> $onehot0(set_tail_match));
  a_set_one_join :
  assert property (@(posedge clk) disable iff (rst) $onehot0(set_join_me));
  a_set_join_bounce :
  assert property (@(posedge clk) disable iff (rst)
      set_join |-> res_valid && (res_kind == DOP_LOOKUP) && res_bounce
      && (res_bounce_why != BNC_VICTIM_MATCH));
  a_set_join_behind_waiter :
  assert property (@(posedge clk) disable iff (rst)
      set_join && set_join_pred_valid |-> set_wait[set_join_pred] && !set_join_me[set_join_pred]);

  a_set_wait_model :
  assert property (@(posedge clk) disable iff (rst) set_wait == waiting);

  // A lookup that claims a way of a set with waiters comes from the head of that queue.
  a_set_claim_head :
  assert property (@(posedge clk) disable iff (rst)
      lookup_claim && (res_set_count != 0) |-> res_waits && (ahead[res_trk] == 0)
      && (join_set[res_trk] == res_set));

  // PER TRACKER
  wire [NUM_REQ_TRK-1:0] claim_over_wait;

  genvar t;
  generate
    for (t = 0; t < NUM_REQ_TRK; t = t + 1) begin : g_trk_check
      localparam [TRK_W-1:0] TRK = t;
      wire head = g_trk[t].u_entry.set_head;
      wire chained = g_trk[t].u_entry.set_chained_reg;
      wire succ = g_trk[t].u_entry.set_succ_reg;
      wire [TRK_W-1:0] pred = g_trk[t].u_entry.set_pred_reg;
      wire [SET_W-1:0] own_set = line[t*LINE_W+LINE_SET_LSB+:SET_W];

      a_set_wait_busy :
      assert property (@(posedge clk) disable iff (rst) set_wait[t] |-> busy[t]);

      a_set_same_set :
      assert property (@(posedge clk) disable iff (rst) waiting[t] |-> own_set == join_set[t]);

      // The head is the oldest waiter of its set, and every other waiter links to the
      // waiter just ahead of it, so each set has one chain without a cycle.
      a_set_head_oldest :
      assert property (@(posedge clk) disable iff (rst) head == (waiting[t] && (ahead[t] == 0)));
      a_set_link_ahead :
      assert property (@(posedge clk) disable iff (rst)
          waiting[t] && (ahead[t] != 0) |-> chained && waiting[pred]
          && (join_set[pred] == join_set[t]) && (join_cycle[pred] < join_cycle[t])
          && (ahead[pred] == ahead[t] - 1));
      a_set_tail_youngest :
      assert property (@(posedge clk) disable iff (rst) waiting[t] |-> succ == (behind[t] != 0));

      // A waiter heads its queue after exactly as many acceptances from that queue as
      // it had waiters ahead when it joined, at most one per other request tracker.
      a_set_served :
      assert property (@(posedge clk) disable iff (rst)
          waiting[t] |-> (ahead[t] + passed[t] == ahead_at_join[t])
          && (ahead_at_join[t] <= NUM_REQ_TRK - 1));

      // Only the head of a queue has its lookup accepted.
      a_set_accept_head :
      assert property (@(posedge clk) disable iff (rst)
          lookup_ok && (res_trk == TRK) && set_wait[t] |-> head);

      // The oldest lookup in a set's queue takes the set's next way. A claim on the set
      // of a waiting tracker comes from a tracker that waits in the same queue and
      // joined it earlier. The history is kept in the queue model, not with $past,
      // because Verilator gives every iteration of this loop the $past of the first
      // iteration's own nets.
      assign claim_over_wait[t] = lookup_claim && (res_trk != TRK) && waiting[t]
          && (line[t*LINE_W+LINE_SET_LSB+:SET_W] == res_set);

      a_set_no_overtake :
      assert property (@(posedge clk) disable iff (rst)
          claim_over_wait[t] |-> waiting[res_trk] && (join_cycle[res_trk] < join_cycle[t]));
    end
  endgenerate

  // COVER
  c_set_join_behind :
  cover property (@(posedge clk) disable iff (rst) set_join && set_join_pred_valid);
  c_set_claim_over_wait :
  cover property (@(posedge clk) disable iff (rst) |claim_over_wait);
  c_set_head_accepted :
  cover property (@(posedge clk) disable iff (rst) lookup_claim && set_wait[res_trk]);
  c_set_three_waiters :
  cover property (@(posedge clk) disable iff (rst) model_join && (res_set_count >= 2));

endmodule

bind mkh_trk mkh_set_queue_sva #(
    .NUM_CA  (NUM_CA),
    .NUM_IO  (NUM_IO),
    .NUM_PTRS(NUM_PTRS),
    .NUM_TRK (NUM_TRK),
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS),
    .MAX_RD  (MAX_RD)
) u_mkh_set_queue_sva (
    .clk                (clk),
    .rst                (rst),
    .res_valid          (res_valid),
    .res_trk            (res_trk),
    .res_kind           (res_kind),
    .res_bounce         (res_bounce),
    .res_bounce_why     (res_bounce_why),
    .res_way_valid      (res_way_valid),
    .res_set            (res_set),
    .busy               (busy),
    .line               (line),
    .set_wait           (set_wait),
    .set_join           (set_join),
    .set_join_me        (set_join_me),
    .set_join_pred_valid(set_join_pred_valid),
    .set_join_pred      (set_join_pred),
    .set_head_match     (set_head_match),
    .set_tail_match     (set_tail_match)
);
