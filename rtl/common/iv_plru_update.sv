// -----------------------------------------------------------------------------
// iv_plru_update.sv : tree pseudo-LRU touch
// -----------------------------------------------------------------------------

module iv_plru_update #(
    parameter  int WAYS      = 16,
    localparam int TREE_BITS = (1 << $clog2(WAYS)) - 1
) (
    input  logic [   TREE_BITS-1:0] bits_in,
    input  logic [$clog2(WAYS)-1:0] touch_way,
    output logic [   TREE_BITS-1:0] bits_out
);

  localparam int LEVELS = $clog2(WAYS);

  // Every node on the touched way's path is pointed at the other half.
  always_comb begin
    bits_out = bits_in;
    for (int l = 0; l < LEVELS; l++) begin
      bits_out[(1<<l)-1+(touch_way>>(LEVELS-l))] = !touch_way[LEVELS-l-1];
    end
  end

endmodule
