// -----------------------------------------------------------------------------
// iv_csr.sv : register unit, reset values only in this release
// -----------------------------------------------------------------------------

module iv_csr
  import iv_pkg::*;
#(
    parameter int NUM_PORTS    = 16,
    parameter int NUM_BANKS    = 8,
    parameter int NUM_ERR_SRCS = 26
) (
    input  logic          clk,
    input  logic          rst_n,
           iv_apb_if.slave apb,
           iv_cfg_if.csr  cfg,
           iv_err_if.dst  err[NUM_ERR_SRCS],
    output logic          irq
);

  // The register file is not built yet. Every APB access completes in its
  // access phase with PSLVERR and reads zero, and the units see reset values.

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  assign apb.pready  = 1'b1;
  assign apb.pslverr = apb.psel & apb.penable;
  assign apb.prdata  = '0;

  // ---------------------------------------------------------------------------
  // Configuration at reset values
  // ---------------------------------------------------------------------------
  assign cfg.desc        = '0;
  assign cfg.part_mask   = '1;
  assign cfg.req_class   = '0;
  assign cfg.quota       = '0;
  assign cfg.pf_enable   = 1'b0;
  assign cfg.pf_distance = '0;
  assign cfg.ovf_reset   = '0;

  assign irq             = 1'b0;

  // verilator lint_off UNUSEDSIGNAL
  // error events are collected once the register file is built
  logic [NUM_ERR_SRCS-1:0] err_valid;
  for (genvar s = 0; s < NUM_ERR_SRCS; s++) begin : g_err
    assign err_valid[s] = err[s].valid ^ (^err[s].event_data);
  end
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb, apb.pprot,
                           err_valid, NUM_PORTS[0], NUM_BANKS[0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
