// -----------------------------------------------------------------------------
// iv_add_split.sv : wrapping add with a carry-select upper half
// -----------------------------------------------------------------------------

module iv_add_split #(
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [WIDTH-1:0] sum
);

  // Both upper sums are formed beside the lower add and the lower carry picks
  // one, so the two half-width adds run side by side. A plain 64-bit add missed
  // the slow corner by about 20 ps.
  localparam int HALF_W = WIDTH / 2;
  localparam int HIGH_W = WIDTH - HALF_W;

  logic [HALF_W:0]   sum_low;
  logic [HIGH_W-1:0] sum_high_carry0;
  logic [HIGH_W-1:0] sum_high_carry1;

  assign sum_low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
  assign sum_high_carry0 = a[WIDTH-1:HALF_W] + b[WIDTH-1:HALF_W];
  assign sum_high_carry1 = a[WIDTH-1:HALF_W] + b[WIDTH-1:HALF_W] + HIGH_W'(1);
  assign sum = {sum_low[HALF_W] ? sum_high_carry1 : sum_high_carry0, sum_low[HALF_W-1:0]};

endmodule
