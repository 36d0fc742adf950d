// -----------------------------------------------------------------------------
// iv_io.sv : host DMA port, held idle in this release
// -----------------------------------------------------------------------------

module iv_io
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           block_ready,
          iv_cfg_if.user  cfg,
          iv_axi_if.slave axi,
          iv_port_xbar_if.port xbar,
          iv_err_if.src   err
);

  // The host port is not built yet. Its AXI ready signals stay low so that no
  // transfer is ever accepted, and it offers nothing to the banks.

  // ---------------------------------------------------------------------------
  // AXI slave
  // ---------------------------------------------------------------------------
  assign axi.awready = 1'b0;
  assign axi.wready  = 1'b0;
  assign axi.arready = 1'b0;
  assign axi.bvalid  = 1'b0;
  assign axi.bid     = '0;
  assign axi.bresp   = 2'b00;
  assign axi.rvalid  = 1'b0;
  assign axi.rid     = '0;
  assign axi.rdata   = '0;
  assign axi.rresp   = 2'b00;
  assign axi.rlast   = 1'b0;

  // ---------------------------------------------------------------------------
  // Crossbar side
  // ---------------------------------------------------------------------------
  assign xbar.req_valid    = '0;
  assign xbar.req_beat     = '0;
  assign xbar.req_enq      = 1'b0;
  assign xbar.req_enq_bank = '0;
  assign xbar.rsp_ready    = 1'b1;
  assign xbar.delivered    = '0;
  assign xbar.snp_ready    = 1'b1;
  assign xbar.snpr_valid   = 1'b0;
  assign xbar.snpr_beat    = '0;

  assign err.valid         = 1'b0;
  assign err.event_data    = '0;

  // verilator lint_off UNUSEDSIGNAL
  // inputs of the host port are read once the port is built
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, block_ready, cfg.desc, axi.awvalid, axi.awid, axi.awaddr,
                           axi.awlen, axi.awsize, axi.awburst, axi.awcache, axi.awprot, axi.wvalid,
                           axi.wdata, axi.wstrb, axi.wlast, axi.wuser, axi.bready, axi.arvalid,
                           axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arcache,
                           axi.arprot, axi.rready, xbar.req_ready, xbar.rsp_valid, xbar.rsp_beat,
                           xbar.snp_valid, xbar.snp, xbar.snpr_ready, NUM_BANKS[0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
