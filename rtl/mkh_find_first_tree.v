// Find-first-set as a binary tree, one mux level per index bit.
module mkh_find_first_tree #(
    parameter LEVELS = 4
) (
    input  wire [(1<<LEVELS)-1:0] req,
    output wire                   found,
    output wire [     LEVELS-1:0] idx
);

  // LEVEL 1 FROM PAIRS OF REQUESTS
  // Level l has 2^(LEVELS-l) nodes, each with a found bit and an l-bit index.
  genvar l;
  genvar n;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam NODES = 1 << (LEVELS - l);
      wire [  NODES-1:0] node_found;
      wire [NODES*l-1:0] node_idx;

      for (n = 0; n < NODES; n = n + 1) begin : g_node
        if (l == 1) begin : g_leaf
          assign node_found[n] = req[2*n] || req[2*n+1];
          assign node_idx[n]   = !req[2*n];
        end else begin : g_inner
          wire left_found = g_level[l-1].node_found[2*n];
          wire right_found = g_level[l-1].node_found[2*n+1];
          wire [l-2:0] left_idx = g_level[l-1].node_idx[(2*n)*(l-1)+:(l-1)];
          wire [l-2:0] right_idx = g_level[l-1].node_idx[(2*n+1)*(l-1)+:(l-1)];

          assign node_found[n] = left_found || right_found;
          assign node_idx[n*l+:l] = left_found ? {1'b0, left_idx} : {1'b1, right_idx};
        end
      end
    end
  endgenerate

  assign found = g_level[LEVELS].node_found[0];
  assign idx   = g_level[LEVELS].node_idx[LEVELS-1:0];

endmodule
