// -----------------------------------------------------------------------------
// iv_mem_err.sv : memory error event queue
// -----------------------------------------------------------------------------

module iv_mem_err
  import iv_pkg::*;
#(
    parameter int SOURCES = 4,
    parameter int DEPTH   = 2
) (
    input logic clk,
    input logic rst_n,

    input iv_err_event_t [SOURCES-1:0] event_in,
    input logic          [SOURCES-1:0] event_valid,

    output logic          err_valid,
    output iv_err_event_t err_event,

    output logic [15:0] drop_count
);

  logic [SOURCES-1:0] dropped;

  iv_err_queue #(
      .SOURCES(SOURCES),
      .DEPTH  (DEPTH),
      .UNIT   (ERR_UNIT_MEM)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(event_valid),
      .event_in   (event_in),
      .err_valid  (err_valid),
      .err_event  (err_event),
      .dropped    (dropped)
  );

  // events counted but not logged
  always_ff @(posedge clk) begin
    logic [15:0] step;
    step = 16'($countones(dropped));
    if (!rst_n) drop_count <= '0;
    else if (drop_count <= 16'hFFFF - step) drop_count <= drop_count + step;
    else drop_count <= 16'hFFFF;
  end

endmodule
