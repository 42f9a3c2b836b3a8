// Tree pseudo-LRU replacement state
//
// One bit per internal node of a binary tree over the entries. A touched entry
// turns every node on its path away from itself, and the victim is found by
// following the bits down from the root. A hit and a fill can touch in the same
// cycle, and where their paths share a node the fill is applied last.

module cpt_plru_tree #(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               hit_valid,
    input  logic [INDEX_W-1:0] hit_index,
    input  logic               fill_valid,
    input  logic [INDEX_W-1:0] fill_index,
    output logic [INDEX_W-1:0] victim_index
);

  localparam int unsigned NODES = ENTRIES - 1;

  // Node n has children 2n+1 (lower half) and 2n+2. A set bit sends the victim
  // to the upper half.
  logic [NODES-1:0] tree_q;
  logic [NODES-1:0] tree_d;

  // Victim walk
  always_comb begin
    int unsigned node;
    node = 0;
    victim_index = '0;
    for (int level = 0; level < INDEX_W; level++) begin
      victim_index[INDEX_W-1-level] = tree_q[node];
      node = 2 * node + 1 + int'(tree_q[node]);
    end
  end

  // Touches
  always_comb begin
    int unsigned node;
    node   = 0;
    tree_d = tree_q;
    if (hit_valid) begin
      node = 0;
      for (int level = 0; level < INDEX_W; level++) begin
        tree_d[node] = !hit_index[INDEX_W-1-level];
        node = 2 * node + 1 + int'(hit_index[INDEX_W-1-level]);
      end
    end
    if (fill_valid) begin
      node = 0;
      for (int level = 0; level < INDEX_W; level++) begin
        tree_d[node] = !fill_index[INDEX_W-1-level];
        node = 2 * node + 1 + int'(fill_index[INDEX_W-1-level]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_q <= '0;
    end else if (hit_valid || fill_valid) begin
      tree_q <= tree_d;
    end
  end

endmodule
