// -----------------------------------------------------------------------------
// iv_plru_pick.sv : tree pseudo-LRU victim among candidates
// -----------------------------------------------------------------------------

module iv_plru_pick #(
    parameter  int WAYS      = 16,
    localparam int LEAVES    = 1 << $clog2(WAYS),
    localparam int TREE_BITS = LEAVES - 1
) (
    input  logic [TREE_BITS-1:0] bits_in,
    input  logic [     WAYS-1:0] candidates,
    output logic [     WAYS-1:0] victim,
    output logic                 any
);

  // Node n of the heap-ordered tree has children 2n+1 and 2n+2, and level l
  // starts at node 2**l - 1. A set bit points the victim to the right half.
  // A way count that is not a power of two uses the next larger tree, whose
  // missing leaves are never candidates.
  localparam int LEVELS = $clog2(WAYS);

  logic [TREE_BITS-1:0] go_right;
  logic [   LEAVES-1:0] leaf_candidates;

  assign leaf_candidates = LEAVES'(candidates);

  // ---------------------------------------------------------------------------
  // Per-node direction
  // ---------------------------------------------------------------------------
  // Each node follows its bit when that half holds a candidate, otherwise the
  // other half, so a candidate is always reached.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int SPAN = LEAVES >> l;
    for (genvar k = 0; k < (1 << l); k++) begin : g_node
      localparam int NODE = (1 << l) - 1 + k;
      logic has_left;
      logic has_right;
      assign has_left       = |leaf_candidates[k*SPAN+:SPAN/2];
      assign has_right      = |leaf_candidates[k*SPAN+SPAN/2+:SPAN/2];
      assign go_right[NODE] = has_right && (bits_in[NODE] || !has_left);
    end
  end

  // ---------------------------------------------------------------------------
  // Leaf on the chosen path
  // ---------------------------------------------------------------------------
  assign any = |candidates;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic on_path;
      on_path = any;
      for (int l = 0; l < LEVELS; l++) begin
        on_path = on_path &&
            (go_right[(1 << l) - 1 + (w >> (LEVELS - l))] == 1'((w >> (LEVELS - l - 1)) & 1));
      end
      victim[w] = on_path;
    end
  end

endmodule
