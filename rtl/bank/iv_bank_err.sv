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

    iv_err_if.src err,

    // an event met a full queue and was not logged
    output logic dropped
);

  localparam int EVENT_W = $bits(iv_err_event_t);
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic          [      1:0] push_ready;
  logic          [      1:0] pop_valid;
  logic          [      1:0] pop_ready;
  iv_err_event_t [      1:0] pop_event;
  logic                      turn;

  // counts are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [CNT_W-1:0] count      [2];
  /* verilator lint_on UNUSEDSIGNAL */

  iv_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(DEPTH)
  ) u_lookup_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lookup_valid),
      .push_ready(push_ready[0]),
      .push_data (lookup_event),
      .pop_valid (pop_valid[0]),
      .pop_ready (pop_ready[0]),
      .pop_data  (pop_event[0]),
      .count     (count[0])
  );

  iv_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(DEPTH)
  ) u_data_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_valid),
      .push_ready(push_ready[1]),
      .push_data (data_event),
      .pop_valid (pop_valid[1]),
      .pop_ready (pop_ready[1]),
      .pop_data  (pop_event[1]),
      .count     (count[1])
  );

  // alternate between the two queues when both hold events
  assign pop_ready[0] = pop_valid[0] && (!pop_valid[1] || !turn);
  assign pop_ready[1] = pop_valid[1] && (!pop_valid[0] || turn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn           <= 1'b0;
      err.valid      <= 1'b0;
      err.event_data <= '0;
    end else begin
      if (pop_valid == 2'b11) turn <= !turn;
      err.valid      <= |pop_valid;
      err.event_data <= pop_ready[1] ? pop_event[1] : pop_event[0];
    end
  end

  assign dropped = (lookup_valid && !push_ready[0]) || (data_valid && !push_ready[1]);

endmodule
