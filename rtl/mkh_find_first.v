// Rotating find-first: the first set request at or after base, wrapping to zero.
module mkh_find_first #(
    parameter N = 16
) (
    input  wire [        N-1:0] req,
    input  wire [$clog2(N)-1:0] base,
    output wire                 found,
    output wire [$clog2(N)-1:0] idx
);

  localparam IDX_W = $clog2(N);
  localparam LEVELS = (IDX_W < 1) ? 1 : IDX_W;
  localparam PAD_N = 1 << LEVELS;

  // UPPER PART AT OR AFTER BASE
  wire [PAD_N-1:0] upper_mask = {PAD_N{1'b1}} << base;
  wire [PAD_N-1:0] req_all;
  wire [PAD_N-1:0] req_upper;

  generate
    if (PAD_N > N) begin : g_pad
      assign req_all = {{(PAD_N - N) {1'b0}}, req};
    end else begin : g_exact
      assign req_all = req;
    end
  endgenerate

  assign req_upper = req_all & upper_mask;

  // TWO FIND-FIRST TREES
  wire              upper_found;
  wire [LEVELS-1:0] upper_idx;
  wire              all_found;
  wire [LEVELS-1:0] all_idx;

  mkh_find_first_tree #(
      .LEVELS(LEVELS)
  ) u_upper (
      .req  (req_upper),
      .found(upper_found),
      .idx  (upper_idx)
  );

  mkh_find_first_tree #(
      .LEVELS(LEVELS)
  ) u_all (
      .req  (req_all),
      .found(all_found),
      .idx  (all_idx)
  );

  assign found = all_found;
  assign idx   = upper_found ? upper_idx[IDX_W-1:0] : all_idx[IDX_W-1:0];

endmodule
