// -----------------------------------------------------------------------------
// iv_pin_pkg.sv : pin table operations and outcomes
// -----------------------------------------------------------------------------

package iv_pin_pkg;
  import iv_pkg::*;

  // pinned ways of one set, 0 to MAX_WAYS
  localparam int WAY_COUNT_W = $clog2(MAX_WAYS + 1);

  typedef enum logic [0:0] {
    PIN_OP_PIN   = 1'b0,  // PIN, or the pin flag of a read or probe
    PIN_OP_UNPIN = 1'b1
  } pin_op_e;

  // why an operation changed nothing
  typedef enum logic [2:0] {
    PIN_CAUSE_NONE       = 3'd0,
    PIN_CAUSE_SET_LIMIT  = 3'd1,
    PIN_CAUSE_QUOTA      = 3'd2,
    PIN_CAUSE_TABLE_FULL = 3'd3,
    PIN_CAUSE_SATURATED  = 3'd4,
    PIN_CAUSE_UNPINNED   = 3'd5,
    PIN_CAUSE_UNDERFLOW  = 3'd6
  } pin_cause_e;

  // count update carried from the decide stage to the table write
  typedef enum logic [1:0] {
    PIN_UPD_ALLOC = 2'd0,  // new entry, count 1
    PIN_UPD_INC   = 2'd1,
    PIN_UPD_DEC   = 2'd2
  } pin_update_e;

endpackage
