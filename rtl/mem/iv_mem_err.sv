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

  localparam int EVENT_W = $bits(iv_err_event_t);

  // ---------------------------------------------------------------------------
  // Per-source queues
  // ---------------------------------------------------------------------------
  // Each source owns a short queue. An event that finds its queue full is
  // counted and dropped.
  logic          [SOURCES-1:0] push_ready;
  logic          [SOURCES-1:0] head_valid;
  logic          [SOURCES-1:0] grant;
  iv_err_event_t [SOURCES-1:0] head;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    logic [$clog2(DEPTH+1)-1:0] unused_count;

    iv_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(event_valid[s]),
        .push_ready(push_ready[s]),
        .push_data (event_in[s]),
        .pop_valid (head_valid[s]),
        .pop_ready (grant[s]),
        .pop_data  (head[s]),
        .count     (unused_count)
    );
  end

  always_ff @(posedge clk) begin
    logic [15:0] dropped;
    dropped = '0;
    for (int s = 0; s < SOURCES; s++) dropped = dropped + 16'(event_valid[s] && !push_ready[s]);
    if (!rst_n) drop_count <= '0;
    else if (drop_count <= 16'hFFFF - dropped) drop_count <= drop_count + dropped;
    else drop_count <= 16'hFFFF;
  end

  // ---------------------------------------------------------------------------
  // One event per cycle
  // ---------------------------------------------------------------------------
  iv_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (head_valid),
      .grant  (grant),
      .advance(1'b1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) err_valid <= 1'b0;
    else err_valid <= |head_valid;
  end

  always_ff @(posedge clk) begin
    iv_err_event_t selected;
    selected = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) selected = selected | head[s];
    end
    err_event <= selected;
  end

endmodule
