// -----------------------------------------------------------------------------
// iv_port_turn_min.sv : smallest of a set of keys, as a tree
// -----------------------------------------------------------------------------

module iv_port_turn_min #(
    parameter int WIDTH = 7,
    parameter int COUNT = 32
) (
    input  logic [WIDTH-1:0] keys   [COUNT],
    output logic [WIDTH-1:0] minimum
);

  localparam int LEVELS = $clog2(COUNT);
  localparam int LEAVES = 1 << LEVELS;

  // Unused leaves hold the largest key.
  logic [WIDTH-1:0] node[2*LEAVES-1];

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i < COUNT) begin : g_used
      assign node[LEAVES-1+i] = keys[i];
    end else begin : g_unused
      assign node[LEAVES-1+i] = '1;
    end
  end

  for (genvar n = 0; n < LEAVES - 1; n++) begin : g_node
    assign node[n] = (node[2*n+1] <= node[2*n+2]) ? node[2*n+1] : node[2*n+2];
  end

  assign minimum = node[0];

endmodule
