// Registered round-robin output stage shared by the tracker request streams.
module mkh_trk_oarb #(
    parameter N = 64,
    parameter W = 8,
    parameter TWO_CLASS = 0,
    parameter PICK_STAGE = 0
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [                        N-1:0] req_hi,
    input  wire [                        N-1:0] req_lo,
    input  wire [                      N*W-1:0] payload,
    output wire [                        N-1:0] grant,
    output wire [                        N-1:0] held,
    output wire                                 m_valid,
    input  wire                                 m_ready,
    output wire                                 m_hi,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] m_idx,
    output wire [                        W-1:0] m_data
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam CLASSES = (TWO_CLASS != 0) ? 2 : 1;
  localparam LO = 0;
  localparam HI = 1;

  reg valid_reg;
  reg hi_reg;
  reg [N-1:0] held_reg;
  reg [IDX_W-1:0] idx_reg;
  reg [W-1:0] data_reg;

  wire slot_free = !valid_reg || m_ready;

  // PICK STAGE
  // With PICK_STAGE set, the arbiters register a one-hot pick and the payload
  // is selected from that register a cycle later. The pick waits in its own
  // register, so the requester is granted only when its payload is read, and
  // a request withdrawn meanwhile leaves a bubble. The held pick takes no part
  // in the next round.
  // Either the pick register or the direct payload select goes unused.
  // verilator lint_off UNUSEDSIGNAL
  reg pick_valid_reg;
  reg [N-1:0] pick_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire pick_free;
  wire [N-1:0] arb_hi;
  wire [N-1:0] arb_lo;

  generate
    if (PICK_STAGE != 0) begin : g_pick_free
      assign pick_free = !pick_valid_reg || slot_free;
      assign arb_hi = req_hi & ~pick_reg;
      assign arb_lo = req_lo & ~pick_reg;
    end else begin : g_no_pick_free
      assign pick_free = slot_free;
      assign arb_hi = req_hi;
      assign arb_lo = req_lo;
    end
  endgenerate

  wire any_hi = |arb_hi;
  wire any_lo = |arb_lo;
  // verilator lint_off UNUSEDSIGNAL
  wire load = (any_hi || any_lo) && slot_free;
  // verilator lint_on UNUSEDSIGNAL

  // PAYLOAD AND INDEX OF THE LOWEST REQUEST
  // A tree of two-way choices, each steered by the OR of the requests on its
  // lower side. The requests reach the payload through one choice per level,
  // and the selects of the upper levels settle while the payload climbs, so
  // the wide select does not wait for the grant vector.
  localparam LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam LEAVES = 1 << LEVELS;
  localparam LEAF_W = IDX_W + W;

  function [LEAF_W-1:0] lowest;
    input [N-1:0] requests;
    input [N*W-1:0] words;
    reg [LEAVES-1:0] found;
    reg [LEAVES*LEAF_W-1:0] leaf;
    integer level;
    integer k;
    begin
      for (k = 0; k < N; k = k + 1) begin
        found[k] = requests[k];
        leaf[k*LEAF_W+:LEAF_W] = {k[IDX_W-1:0], words[k*W+:W]};
      end
      for (k = N; k < LEAVES; k = k + 1) begin
        found[k] = 1'b0;
        leaf[k*LEAF_W+:LEAF_W] = {LEAF_W{1'b0}};
      end
      for (level = 1; level <= LEVELS; level = level + 1) begin
        for (k = 0; k < (LEAVES >> level); k = k + 1) begin
          leaf[k*LEAF_W+:LEAF_W] = found[2*k] ? leaf[(2*k)*LEAF_W+:LEAF_W]
              : leaf[(2*k+1)*LEAF_W+:LEAF_W];
          found[k] = found[2*k] | found[2*k+1];
        end
      end
      lowest = leaf[LEAF_W-1:0];
    end
  endfunction

  // ARBITERS
  // Each class picks both ways round, from the pointer and from bit 0, and
  // selects payload and index for each. Whether any request lies at or above
  // the pointer then only steers the last multiplexer, not the wide
  // payload select.
  wire [CLASSES*N-1:0] class_req;
  wire [CLASSES-1:0] class_step;
  wire [CLASSES*N-1:0] class_grant;
  wire [CLASSES*IDX_W-1:0] class_idx;
  wire [CLASSES*W-1:0] class_data;

  assign class_req[LO*N+:N] = arb_lo;
  assign class_step[LO] = pick_free && any_lo && !any_hi;

  generate
    if (TWO_CLASS != 0) begin : g_hi_req
      assign class_req[HI*N+:N] = arb_hi;
      assign class_step[HI] = pick_free && any_hi;
    end
  endgenerate

  // PICK STAGE ARBITERS
  // The pointer moves past the registered pick one cycle late, and the old
  // mask stays in use until then. The held pick takes no part in that round,
  // so every pick still lies past the one two picks before it, and a waiting
  // requester is reached within 2*N picks.
  localparam LAG_CLASSES = (PICK_STAGE != 0) ? CLASSES : 0;
  localparam STEP_CLASSES = (PICK_STAGE != 0) ? 0 : CLASSES;
  // verilator lint_off UNUSEDSIGNAL
  wire [N-1:0] pick_below;
  // verilator lint_on UNUSEDSIGNAL

  mkh_rr_arb_below #(
      .N(N)
  ) u_pick_below (
      .bits (pick_reg),
      .below(pick_below)
  );

  genvar c;
  generate
    for (c = 0; c < LAG_CLASSES; c = c + 1) begin : g_lag_class
      wire [N-1:0] req = class_req[c*N+:N];
      reg [N-1:0] mask_reg;  // requesters at or above the pointer
      reg step_reg;  // the last cycle picked, pick_below holds the new mask
      wire [N-1:0] kept_req = req & mask_reg;
      wire [N-1:0] kept_below;
      wire [N-1:0] plain_below;

      mkh_rr_arb_below #(
          .N(N)
      ) u_kept_below (
          .bits (kept_req),
          .below(kept_below)
      );

      mkh_rr_arb_below #(
          .N(N)
      ) u_plain_below (
          .bits (req),
          .below(plain_below)
      );

      wire any_masked = |kept_req;

      assign class_grant[c*N+:N] = any_masked ? (kept_req & ~kept_below) : (req & ~plain_below);
      assign class_idx[c*IDX_W+:IDX_W] = {IDX_W{1'b0}};
      assign class_data[c*W+:W] = {W{1'b0}};

      always @(posedge clk) begin
        if (rst) begin
          mask_reg <= {N{1'b1}};
          step_reg <= 1'b0;
        end else begin
          mask_reg <= step_reg ? pick_below : mask_reg;
          step_reg <= class_step[c];
        end
      end
    end

    for (c = 0; c < STEP_CLASSES; c = c + 1) begin : g_class
      wire [N-1:0] req = class_req[c*N+:N];
      reg [N-1:0] mask_reg;  // requesters at or above the pointer
      reg step_reg;  // the last cycle granted, step_mask_reg holds the new mask
      reg [N-1:0] step_mask_reg;

      // Both masks, the kept one and the one after the last grant, get their
      // own prefix ORs, and step_reg picks among the results. Its fanout tree
      // then settles beside the ORs instead of in front of them.
      wire [N-1:0] kept_req = req & mask_reg;
      wire [N-1:0] step_req = req & step_mask_reg;
      wire [N-1:0] kept_below;
      wire [N-1:0] step_below;
      wire [N-1:0] plain_below;

      mkh_rr_arb_below #(
          .N(N)
      ) u_kept_below (
          .bits (kept_req),
          .below(kept_below)
      );

      mkh_rr_arb_below #(
          .N(N)
      ) u_step_below (
          .bits (step_req),
          .below(step_below)
      );

      mkh_rr_arb_below #(
          .N(N)
      ) u_plain_below (
          .bits (req),
          .below(plain_below)
      );

      wire [N-1:0] masked_req = step_reg ? step_req : kept_req;
      wire [N-1:0] masked_below = step_reg ? step_below : kept_below;
      wire any_masked = step_reg ? (|step_req) : (|kept_req);
      wire [N-1:0] grant_masked = masked_req & ~masked_below;
      wire [N-1:0] grant_plain = req & ~plain_below;

      // The step flag steers the picks of both masks at the end, as it does
      // the prefix ORs, so its fan-out stays off the front of the trees.
      wire [LEAF_W-1:0] pick_kept = lowest(kept_req, payload);
      wire [LEAF_W-1:0] pick_step = lowest(step_req, payload);
      wire [LEAF_W-1:0] pick_masked = step_reg ? pick_step : pick_kept;
      wire [LEAF_W-1:0] pick_plain = lowest(req, payload);

      assign class_grant[c*N+:N] = any_masked ? grant_masked : grant_plain;
      assign {class_idx[c*IDX_W+:IDX_W], class_data[c*W+:W]} = any_masked ? pick_masked : pick_plain;

      // POINTER
      // A grant moves the pointer past the winner one cycle late, and the
      // mask in use is taken from the stored step until then. The prefix ORs
      // thus end in a plain register and not in a wide enable.
      always @(posedge clk) begin
        if (rst) begin
          mask_reg <= {N{1'b1}};
          step_reg <= 1'b0;
        end else begin
          mask_reg <= step_reg ? step_mask_reg : mask_reg;
          step_reg <= class_step[c];
        end
      end

      // Read only behind step_reg, which is reset.
      always @(posedge clk) begin
        step_mask_reg <= any_masked ? masked_below : plain_below;
      end
    end
  endgenerate

  // CLASS PICK
  wire [N-1:0] grant_hi;
  wire [IDX_W-1:0] idx_hi;
  wire [W-1:0] data_hi;

  generate
    if (TWO_CLASS != 0) begin : g_hi
      assign grant_hi = class_grant[HI*N+:N];
      assign idx_hi   = class_idx[HI*IDX_W+:IDX_W];
      assign data_hi  = class_data[HI*W+:W];
    end else begin : g_no_hi
      assign grant_hi = {N{1'b0}};
      assign idx_hi   = {IDX_W{1'b0}};
      assign data_hi  = {W{1'b0}};
    end
  endgenerate

  wire [N-1:0] pick = any_hi ? grant_hi : class_grant[LO*N+:N];
  // verilator lint_off UNUSEDSIGNAL
  wire [IDX_W-1:0] pick_idx = any_hi ? idx_hi : class_idx[LO*IDX_W+:IDX_W];
  wire [W-1:0] data_next = any_hi ? data_hi : class_data[LO*W+:W];
  // verilator lint_on UNUSEDSIGNAL

  // OUTPUT REGISTER
  // The held vector is empty exactly while the output is idle, and the pick
  // is empty without a request, so the held vector takes the pick whenever
  // the slot is free. The request OR then stays off its enable.
  generate
    if (PICK_STAGE != 0) begin : g_staged
      wire [N-1:0] pick_live = pick_reg & (req_hi | req_lo);
      wire pick_load = (|pick_live) && slot_free;
      reg [W-1:0] pick_data;
      reg [IDX_W-1:0] pick_code;
      integer k;

      always @(*) begin
        pick_data = {W{1'b0}};
        pick_code = {IDX_W{1'b0}};
        for (k = 0; k < N; k = k + 1) begin
          pick_data = pick_data | ({W{pick_reg[k]}} & payload[k*W+:W]);
          pick_code = pick_code | ({IDX_W{pick_reg[k]}} & k[IDX_W-1:0]);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          pick_valid_reg <= 1'b0;
          pick_reg <= {N{1'b0}};
          valid_reg <= 1'b0;
          held_reg <= {N{1'b0}};
        end else begin
          if (pick_free) begin
            pick_valid_reg <= any_hi || any_lo;
            pick_reg <= pick;
          end
          valid_reg <= pick_load || (valid_reg && !m_ready);
          if (slot_free) begin
            held_reg <= pick_live;
          end
        end
      end

      always @(posedge clk) begin
        if (pick_load) begin
          hi_reg   <= |(pick_reg & req_hi);
          idx_reg  <= pick_code;
          data_reg <= pick_data;
        end
      end

      assign grant = pick_live & {N{slot_free}};
    end else begin : g_direct
      always @(posedge clk) begin
        if (rst) begin
          pick_valid_reg <= 1'b0;
          pick_reg <= {N{1'b0}};
          valid_reg <= 1'b0;
          held_reg <= {N{1'b0}};
        end else begin
          valid_reg <= load || (valid_reg && !m_ready);
          if (slot_free) begin
            held_reg <= pick;
          end
        end
      end

      always @(posedge clk) begin
        if (load) begin
          hi_reg   <= any_hi;
          idx_reg  <= pick_idx;
          data_reg <= data_next;
        end
      end

      // The pick is empty without a request, so the grant needs no request OR.
      assign grant = pick & {N{slot_free}};
    end
  endgenerate

  assign held    = held_reg;
  assign m_valid = valid_reg;
  assign m_hi    = hi_reg;
  assign m_idx   = idx_reg;
  assign m_data  = data_reg;

endmodule
