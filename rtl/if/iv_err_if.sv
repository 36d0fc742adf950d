// -----------------------------------------------------------------------------
// iv_err_if.sv : error event reporting to the register unit
// -----------------------------------------------------------------------------

interface iv_err_if;
  import iv_pkg::*;

  logic          valid;
  iv_err_event_t event_data;

  modport src(output valid, output event_data);
  modport dst(input valid, input event_data);

endinterface
