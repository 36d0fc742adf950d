// -----------------------------------------------------------------------------
// iv_apb_if.sv : APB4 register bus
// -----------------------------------------------------------------------------

interface iv_apb_if #(
    parameter int ADDR_W = 16
);

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [      31:0] pwdata;
  logic [       3:0] pstrb;
  logic [       2:0] pprot;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;

  modport master(
      output psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      input prdata, pready, pslverr
  );

  modport slave(
      input psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      output prdata, pready, pslverr
  );

endinterface
