// -----------------------------------------------------------------------------
// fakeram7_2048x39.sv : simulation model of the 2048 x 39 SRAM macro
// -----------------------------------------------------------------------------

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  // Output holds its value through writes and idle cycles.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
