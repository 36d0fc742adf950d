// -----------------------------------------------------------------------------
// iv_maint_if.sv : sweeps and error injection, register unit to one bank
// -----------------------------------------------------------------------------

interface iv_maint_if;
  import iv_pkg::*;

  // ---------------------------------------------------------------------------
  // Sweep, register unit to bank
  // ---------------------------------------------------------------------------
  // The register unit resolves a sweep's scope into at most two line ranges when
  // it starts the sweep: the address range, or a table's head buckets and its
  // overflow region. Each range is [lo, hi) modulo 2**34: lo == hi is empty,
  // and hi below lo runs through the top of the line space and on from line 0.
  // An overflow region that passes the top arrives with hi at 0. The scope and
  // the operation stay stable from the start pulse until every bank has
  // reported done.
  logic                   sweep_start;     // one cycle: a sweep begins
  logic [ MAINT_OP_W-1:0] sweep_op;
  logic [LINE_ADDR_W-1:0] range0_lo;       // first range [lo, hi) in lines
  logic [LINE_ADDR_W-1:0] range0_hi;
  logic [LINE_ADDR_W-1:0] range1_lo;       // second range, empty for an address range
  logic [LINE_ADDR_W-1:0] range1_hi;

  // ---------------------------------------------------------------------------
  // Sweep, bank to register unit
  // ---------------------------------------------------------------------------
  logic                   sweep_done;      // this bank's part is complete,
                                           // held until the next sweep_start
  logic                   pinned_valid;    // one pinned line met, one cycle each
  logic [LINE_ADDR_W-1:0] pinned_line;

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------
  logic                       inject_arm;     // RAS_INJECT.ARM for this bank
  logic [INJECT_TARGET_W-1:0] inject_target;  // INJECT_DATA, INJECT_TAG or INJECT_STATE
  logic                       inject_double;  // flip two bits instead of one
  logic                       inject_done;    // one cycle: the corrupted write took place

  modport csr(
      output sweep_start,
      output sweep_op,
      output range0_lo,
      output range0_hi,
      output range1_lo,
      output range1_hi,
      input sweep_done,
      input pinned_valid,
      input pinned_line,
      output inject_arm,
      output inject_target,
      output inject_double,
      input inject_done
  );

  modport bank(
      input sweep_start,
      input sweep_op,
      input range0_lo,
      input range0_hi,
      input range1_lo,
      input range1_hi,
      output sweep_done,
      output pinned_valid,
      output pinned_line,
      input inject_arm,
      input inject_target,
      input inject_double,
      output inject_done
  );

endinterface
