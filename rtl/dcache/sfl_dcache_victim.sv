// Data cache victim select
module sfl_dcache_victim
  import sfl_pkg::*;
#(
  parameter  int unsigned NUM_WAYS = 8,
  localparam int unsigned TreeWays = 1 << $clog2(NUM_WAYS),
  localparam int unsigned LruBits  = TreeWays - 1
) (
  input  logic [NUM_WAYS-1:0] eligible_i,
  input  logic [NUM_WAYS-1:0] invalid_i,
  input  logic [ LruBits-1:0] lru_i,
  output way_t                way_o,
  output logic                found_o
);

  localparam int unsigned Levels = $clog2(TreeWays);
  localparam int unsigned Nodes = 2 * TreeWays;
  localparam int unsigned NodeW = $clog2(Nodes);

  logic [NUM_WAYS-1:0] free_ways;
  logic [   Nodes-1:0] node_eligible;
  logic [   NodeW-1:0] node;
  way_t                tree_way;
  logic                go_right;
  way_t                free_way;

  assign free_ways = eligible_i & invalid_i;

  // Take the lowest eligible invalid way
  always_comb begin
    free_way = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (free_ways[way]) begin
        free_way = way_t'(way);
      end
    end
  end

  // Mark every subtree that still holds an eligible way
  always_comb begin
    node_eligible = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      node_eligible[TreeWays+way] = eligible_i[way];
    end
    for (int index = TreeWays - 1; index >= 1; index--) begin
      node_eligible[index] = node_eligible[2*index] || node_eligible[2*index+1];
    end
  end

  // Follow the tree bits, turning away from subtrees with no eligible way
  always_comb begin
    node     = NodeW'(1);
    go_right = 1'b0;
    for (int level = 0; level < Levels; level++) begin
      go_right = node_eligible[2*node+1] && (lru_i[node-1] || !node_eligible[2*node]);
      node     = NodeW'(2 * node + NodeW'(go_right));
    end
    tree_way = way_t'(node - NodeW'(TreeWays));
  end

  assign found_o = |eligible_i;
  assign way_o   = (free_ways != '0) ? free_way : tree_way;

endmodule
