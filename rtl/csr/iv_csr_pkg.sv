// -----------------------------------------------------------------------------
// iv_csr_pkg.sv : register unit constants
// -----------------------------------------------------------------------------

package iv_csr_pkg;

  localparam int NUM_ERR_CODES = 19;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_PTR_W = 4;
  localparam int LOG_COUNT_W = 5;

  // ---------------------------------------------------------------------------
  // Interrupt status bits
  // ---------------------------------------------------------------------------
  localparam int IRQ_BITS = 8;
  localparam int IRQ_UNCORRECTED = 0;
  localparam int IRQ_CORRECTED = 1;
  localparam int IRQ_PROTOCOL = 2;
  localparam int IRQ_MEMORY = 3;
  localparam int IRQ_TABLE = 4;
  localparam int IRQ_HOST = 5;
  localparam int IRQ_LOG_OVERFLOW = 6;
  localparam int IRQ_MAINT_DONE = 7;

  // ---------------------------------------------------------------------------
  // Identification
  // ---------------------------------------------------------------------------
  localparam logic [31:0] CSR_ID = 32'h4956_4C32;
  localparam logic [31:0] CSR_VERSION = 32'h0001_0000;

endpackage
