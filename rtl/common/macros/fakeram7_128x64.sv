// -----------------------------------------------------------------------------
// fakeram7_128x64.sv : simulation model of the 128 x 64 SRAM macro
// -----------------------------------------------------------------------------

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  // Output holds its value through writes and idle cycles.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
