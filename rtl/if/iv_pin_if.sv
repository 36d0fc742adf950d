// -----------------------------------------------------------------------------
// iv_pin_if.sv : decide stage to pin table
// -----------------------------------------------------------------------------

interface iv_pin_if;
  import iv_pkg::*;
  import iv_pin_pkg::*;

  // request at B3, fields from the bypassed state row
  logic                   valid;          // the operation takes effect
  pin_op_e                op;
  logic [     PORT_W-1:0] engine;
  logic [LINE_ADDR_W-1:0] line;
  logic                   pinned;         // line present and pinned
  logic [PIN_INDEX_W-1:0] pin_index;
  logic [WAY_COUNT_W-1:0] set_pinned;     // pinned ways of the set

  // answer in the same cycle, whether or not valid is set
  logic                   granted;        // counts change when valid
  iv_result_e             result;
  iv_pin_status_e         status;
  pin_cause_e             cause;
  logic                   state_write;    // pinned bit or pin index change
  logic                   new_pinned;
  logic [PIN_INDEX_W-1:0] new_pin_index;
  logic                   err_valid;      // logged when valid
  iv_err_event_t          err;

  modport bank(
      output valid,
      output op,
      output engine,
      output line,
      output pinned,
      output pin_index,
      output set_pinned,
      input granted,
      input result,
      input status,
      input cause,
      input state_write,
      input new_pinned,
      input new_pin_index,
      input err_valid,
      input err
  );

  modport pin(
      input valid,
      input op,
      input engine,
      input line,
      input pinned,
      input pin_index,
      input set_pinned,
      output granted,
      output result,
      output status,
      output cause,
      output state_write,
      output new_pinned,
      output new_pin_index,
      output err_valid,
      output err
  );

endinterface
