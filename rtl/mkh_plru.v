// Tree pseudo-LRU victim choice and update for one set.
module mkh_plru #(
    parameter NUM_WAYS = 16
) (
    bits,
    avail,
    touch_way,
    victim_way,
    victim_valid,
    touch_bits
);
  localparam WAY_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1;
  localparam NODES = NUM_WAYS - 1;

  input wire [NODES-1:0] bits;  // node n points to its LRU side, 1 for right
  input wire [NUM_WAYS-1:0] avail;
  input wire [WAY_W-1:0] touch_way;
  output reg [WAY_W-1:0] victim_way;
  output wire victim_valid;
  output wire [NODES-1:0] touch_bits;

  // SUBTREE AVAILABILITY, heap order with leaves last
  wire [2*NUM_WAYS-2:0] node_avail;
  genvar node;
  generate
    for (node = 0; node < NUM_WAYS; node = node + 1) begin : gen_leaf
      assign node_avail[NODES+node] = avail[node];
    end
    for (node = 0; node < NODES; node = node + 1) begin : gen_inner
      assign node_avail[node] = node_avail[2*node+1] | node_avail[2*node+2];
    end
  endgenerate

  assign victim_valid = node_avail[0];

  // VICTIM WALK
  // Follow the LRU pointer unless that side has nothing available.
  integer depth;
  integer index;
  reg go_right;
  always @* begin
    index = 0;
    victim_way = {WAY_W{1'b0}};
    for (depth = 0; depth < WAY_W; depth = depth + 1) begin
      go_right = bits[index] ? node_avail[2*index+2] : ~node_avail[2*index+1];
      victim_way[WAY_W-1-depth] = go_right;
      index = go_right ? 2 * index + 2 : 2 * index + 1;
    end
  end

  // UPDATE
  // Every node on the touched path points away from the touched way.
  genvar level;
  genvar offset;
  generate
    for (level = 0; level < WAY_W; level = level + 1) begin : gen_level
      for (offset = 0; offset < (1 << level); offset = offset + 1) begin : gen_node
        localparam integer NODE = (1 << level) - 1 + offset;
        wire on_path;
        if (level == 0) begin : gen_root
          assign on_path = 1'b1;
        end else begin : gen_lower
          localparam [WAY_W-1:0] PREFIX = offset;
          assign on_path = (touch_way[WAY_W-1-:level] == PREFIX[level-1:0]);
        end
        assign touch_bits[NODE] = on_path ? ~touch_way[WAY_W-1-level] : bits[NODE];
      end
    end
  endgenerate

endmodule
