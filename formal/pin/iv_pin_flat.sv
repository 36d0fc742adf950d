// -----------------------------------------------------------------------------
// iv_pin_flat.sv : iv_pin with its interface opened into flat ports
// -----------------------------------------------------------------------------

module iv_pin_flat
  import iv_pkg::*;
  import iv_pin_pkg::*;
#(
    parameter int BANK_INDEX  = 0,
    parameter int NUM_PORTS   = 16,
    parameter int NUM_WAYS    = 16,
    parameter int NUM_ENTRIES = PIN_ENTRIES,
    parameter int COUNT_W     = PIN_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] quota,

    // request
    input logic                   valid,
    input pin_op_e                op,
    input logic [     PORT_W-1:0] engine,
    input logic [LINE_ADDR_W-1:0] line,
    input logic                   pinned,
    input logic [PIN_INDEX_W-1:0] pin_index,
    input logic [WAY_COUNT_W-1:0] set_pinned,

    // answer
    output logic                   granted,
    output iv_result_e             result,
    output iv_pin_status_e         status,
    output pin_cause_e             cause,
    output logic                   state_write,
    output logic                   new_pinned,
    output logic [PIN_INDEX_W-1:0] new_pin_index,
    output logic                   err_valid,
    output iv_err_event_t          err
);

  iv_pin_if pin_if ();

  assign pin_if.valid      = valid;
  assign pin_if.op         = op;
  assign pin_if.engine     = engine;
  assign pin_if.line       = line;
  assign pin_if.pinned     = pinned;
  assign pin_if.pin_index  = pin_index;
  assign pin_if.set_pinned = set_pinned;

  assign granted           = pin_if.granted;
  assign result            = pin_if.result;
  assign status            = pin_if.status;
  assign cause             = pin_if.cause;
  assign state_write       = pin_if.state_write;
  assign new_pinned        = pin_if.new_pinned;
  assign new_pin_index     = pin_if.new_pin_index;
  assign err_valid         = pin_if.err_valid;
  assign err               = pin_if.err;

  iv_pin #(
      .BANK_INDEX (BANK_INDEX),
      .NUM_PORTS  (NUM_PORTS),
      .NUM_WAYS   (NUM_WAYS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .COUNT_W    (COUNT_W)
  ) u_pin (
      .clk  (clk),
      .rst_n(rst_n),
      .quota(quota),
      .pin  (pin_if)
  );

endmodule
