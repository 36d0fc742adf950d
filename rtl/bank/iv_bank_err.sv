// -----------------------------------------------------------------------------
// iv_bank_err.sv : bank error event merge
// -----------------------------------------------------------------------------

module iv_bank_err
  import iv_pkg::*;
#(
    parameter int DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic          lookup_valid,
    input iv_err_event_t lookup_event,
    input logic          data_valid,
    input iv_err_event_t data_event,
    input logic          hash_valid,
    input iv_err_event_t hash_event,
    input logic          pin_valid,
    input iv_err_event_t pin_event,

    iv_err_if.src err,

    // an event met a full queue and was not logged
    output logic dropped
);

  localparam int SOURCES = 4;
  localparam int EVENT_W = $bits(iv_err_event_t);
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic          [SOURCES-1:0] push_valid;
  iv_err_event_t [SOURCES-1:0] push_event;
  logic          [SOURCES-1:0] push_ready;
  logic          [SOURCES-1:0] pop_valid;
  logic          [SOURCES-1:0] pop_ready;
  iv_err_event_t [SOURCES-1:0] pop_event;
  logic          [SOURCES-1:0] grant;

  // counts are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [  CNT_W-1:0] count      [SOURCES];
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_valid = {pin_valid, hash_valid, data_valid, lookup_valid};
  assign push_event = {pin_event, hash_event, data_event, lookup_event};

  for (genvar i = 0; i < SOURCES; i++) begin : g_queue
    iv_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid[i]),
        .push_ready(push_ready[i]),
        .push_data (push_event[i]),
        .pop_valid (pop_valid[i]),
        .pop_ready (pop_ready[i]),
        .pop_data  (pop_event[i]),
        .count     (count[i])
    );
  end

  // round robin among the queues that hold events
  iv_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pop_valid),
      .grant  (grant),
      .advance(|pop_valid)
  );

  assign pop_ready = grant & pop_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid      <= 1'b0;
      err.event_data <= '0;
    end else begin
      err.valid      <= |pop_valid;
      err.event_data <= '0;
      for (int i = 0; i < SOURCES; i++) begin
        if (grant[i]) err.event_data <= pop_event[i];
      end
    end
  end

  assign dropped = |(push_valid & ~push_ready);

endmodule
