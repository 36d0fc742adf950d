// -----------------------------------------------------------------------------
// iv_bank_err.sv : bank error event merge
// -----------------------------------------------------------------------------

module iv_bank_err
  import iv_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int DEPTH      = 2
) (
    input logic clk,
    input logic rst_n,

    input logic          lookup_valid,
    input iv_err_event_t lookup_event,
    input logic          count_valid,
    input iv_err_event_t count_event,
    input logic          data_valid,
    input iv_err_event_t data_event,
    input logic          hash_valid,
    input iv_err_event_t hash_event,
    input logic          pin_valid,
    input iv_err_event_t pin_event,

    iv_err_if.src err,

    // an event met a full queue and was counted but not logged
    output logic dropped
);

  localparam int SOURCES = 5;

  logic          [SOURCES-1:0] push_valid;
  iv_err_event_t [SOURCES-1:0] push_event;
  logic          [SOURCES-1:0] push_dropped;

  assign push_valid = {pin_valid, hash_valid, data_valid, count_valid, lookup_valid};
  assign push_event = {pin_event, hash_event, data_event, count_event, lookup_event};

  iv_err_queue #(
      .SOURCES(SOURCES),
      .DEPTH  (DEPTH),
      .UNIT   (ERR_UNIT_BANK + ERR_UNIT_W'(BANK_INDEX))
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(push_valid),
      .event_in   (push_event),
      .err_valid  (err.valid),
      .err_event  (err.event_data),
      .dropped    (push_dropped)
  );

  assign dropped = |push_dropped;

endmodule
