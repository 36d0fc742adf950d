// -----------------------------------------------------------------------------
// tb_iv_xbar_full.sv : iv_xbar testbench at the default build size
// -----------------------------------------------------------------------------

module tb_iv_xbar_full;

  tb_iv_xbar #(
      .NUM_PORTS(16),
      .NUM_BANKS(8),
      .CYCLES   (10000)
  ) u_tb ();

endmodule
