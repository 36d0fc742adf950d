// -----------------------------------------------------------------------------
// iv_chk_reset.sv : checker enable after a first real reset
// -----------------------------------------------------------------------------

module iv_chk_reset (
    input  logic clk,
    input  logic rst_n,
    output logic active
);

  // Properties wait for a first reset of at least four cycles. A run from a
  // random initial state can show a short low pulse on reset while the
  // synchronizer flushes its random bits, and the state behind it is not reset.
  logic       reset_seen;
  logic [2:0] reset_cycles;

  initial begin
    reset_seen   = 1'b0;
    reset_cycles = '0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (reset_cycles != 3'd4) reset_cycles <= reset_cycles + 3'd1;
      if (reset_cycles == 3'd3) reset_seen <= 1'b1;
    end else begin
      reset_cycles <= '0;
    end
  end

  assign active = reset_seen && (rst_n === 1'b1);

endmodule
