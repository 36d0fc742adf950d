// -----------------------------------------------------------------------------
// iv_csr_pkg.sv : register unit constants
// -----------------------------------------------------------------------------

package iv_csr_pkg;
  import iv_pkg::*;

  localparam int APB_DATA_W = 32;
  localparam int NUM_ERR_CODES = 19;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_PTR_W = 4;
  localparam int LOG_COUNT_W = 5;
  localparam int ERR_NUM_W = 6;  // count of one cycle's error events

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
  // Register fields, bit positions and widths
  // ---------------------------------------------------------------------------
  // BUILD0 and BUILD1
  localparam int BUILD_PORTS_LSB = 0;
  localparam int BUILD_PORTS_W = 5;
  localparam int BUILD_BANKS_LSB = 8;
  localparam int BUILD_BANKS_W = 4;
  localparam int BUILD_WAYS_LSB = 16;
  localparam int BUILD_WAYS_W = 5;
  localparam int BUILD_MSHRS_LSB = 24;
  localparam int BUILD_MSHRS_W = 5;
  localparam int BUILD_SETS_LSB = 0;
  localparam int BUILD_SETS_W = 9;
  localparam int BUILD_CREDITS_LSB = 16;
  localparam int BUILD_CREDITS_W = 4;
  localparam int BUILD_TABLES_LSB = 24;
  localparam int BUILD_TABLES_W = 5;

  // STATUS
  localparam int STATUS_READY_BIT = 0;

  // DESC_CTRL
  localparam int DESC_ENABLE_BIT = 0;
  localparam int DESC_KEY16_BIT = 1;
  localparam int DESC_CHAIN_LIMIT_LSB = 4;
  localparam int DESC_LOG2_BUCKETS_LSB = 8;

  // Address pairs: the LO register holds byte address bits 31:6 in place and
  // the HI register bits 39:32 from bit 0. Line counts are split at bit 32.
  localparam int ADDR_LO_LSB = LINE_OFF_W;
  localparam int ADDR_LO_LINE_W = APB_DATA_W - LINE_OFF_W;
  localparam int ADDR_HI_W = ADDR_W - APB_DATA_W;
  localparam int LINES_HI_W = LINE_ADDR_W - APB_DATA_W;

  // each register image takes one part of the line address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [APB_DATA_W-1:0] addr_lo(logic [LINE_ADDR_W-1:0] line);
    return {line[0+:ADDR_LO_LINE_W], {LINE_OFF_W{1'b0}}};
  endfunction

  function automatic logic [APB_DATA_W-1:0] addr_hi(logic [LINE_ADDR_W-1:0] line);
    return APB_DATA_W'(line[ADDR_LO_LINE_W+:ADDR_HI_W]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // REQ_CLASS0 and REQ_CLASS1
  localparam int CLASS_ENGINE_STRIDE = CLASS_W;
  localparam int CLASS_HOST_LSB = 0;
  localparam int CLASS_PREFETCH_LSB = 2;

  // PF_CTRL
  localparam int PF_ENABLE_BIT = 0;
  localparam int PF_DISTANCE_LSB = 4;
  localparam int PF_DISTANCE_W = 4;

  // MAINT_CTRL, MAINT_STATUS and MAINT_PINNED_ADDR_HI
  localparam int MAINT_START_BIT = 0;
  localparam int MAINT_OP_LSB = 4;
  localparam int MAINT_BY_TABLE_BIT = 8;
  localparam int MAINT_TABLE_LSB = 12;
  localparam int MAINT_BUSY_BIT = 0;
  localparam int MAINT_DONE_BIT = 1;
  localparam int MAINT_PINNED_VALID_BIT = 31;

  // RAS_INJECT
  localparam int RAS_ARM_BIT = 0;
  localparam int RAS_TARGET_LSB = 4;
  localparam int RAS_TARGET_W = 2;
  localparam int RAS_DOUBLE_BIT = 8;
  localparam int RAS_BANK_LSB = 12;
  localparam int RAS_BANK_W = 3;

  // ERR_LOG_CODE
  localparam int LOG_CODE_LSB = 0;
  localparam int LOG_UNIT_LSB = 8;
  localparam int LOG_VALID_BIT = 31;

  // ---------------------------------------------------------------------------
  // Identification
  // ---------------------------------------------------------------------------
  localparam logic [APB_DATA_W-1:0] CSR_ID = 32'h4956_4C32;
  localparam logic [APB_DATA_W-1:0] CSR_VERSION = 32'h0001_0000;

endpackage
