// -----------------------------------------------------------------------------
// iv_err_queue.sv : error event queues with pending counts
// -----------------------------------------------------------------------------

module iv_err_queue
  import iv_pkg::*;
#(
    parameter int                    SOURCES   = 4,
    parameter int                    DEPTH     = 2,
    parameter int                    PENDING_W = 8,
    parameter logic [ERR_UNIT_W-1:0] UNIT      = '0
) (
    input logic clk,
    input logic rst_n,

    input logic          [SOURCES-1:0] event_valid,
    input iv_err_event_t [SOURCES-1:0] event_in,

    output logic          err_valid,
    output iv_err_event_t err_event,

    // events that found their queue full and left only a pending count
    output logic [SOURCES-1:0] dropped
);

  localparam int EVENT_W = $bits(iv_err_event_t);
  localparam int CODES = int'(ERR_PINNED_IN_SWEEP);
  localparam int REQS = SOURCES + 1;
  localparam int PENDING = SOURCES;

  // ===========================================================================
  // Per-source queues
  // ===========================================================================
  iv_err_event_t [SOURCES-1:0] push_event;
  logic          [SOURCES-1:0] push_ready;
  logic          [SOURCES-1:0] head_valid;
  iv_err_event_t [SOURCES-1:0] head;
  logic          [   REQS-1:0] request;
  logic          [   REQS-1:0] grant;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      push_event[s]            = event_in[s];
      push_event[s].count_only = 1'b0;
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_queue
    logic [$clog2(DEPTH+1)-1:0] unused_count;

    iv_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(event_valid[s]),
        .push_ready(push_ready[s]),
        .push_data (push_event[s]),
        .pop_valid (head_valid[s]),
        .pop_ready (grant[s]),
        .pop_data  (head[s]),
        .count     (unused_count)
    );
  end

  assign dropped = event_valid & ~push_ready;

  // ===========================================================================
  // Pending counts
  // ===========================================================================
  // An event that finds its queue full keeps only its code. The drop is
  // registered before it reaches the counts, to keep the late event valid
  // off the count adders.
  logic [SOURCES-1:0]                 drop_valid;
  logic [SOURCES-1:0][ERR_CODE_W-1:0] drop_code;
  logic [  CODES:1  ][ PENDING_W-1:0] pending;
  logic [  CODES:1  ]                 pending_nonzero;
  logic [  CODES:1  ]                 drain;
  logic [ERR_CODE_W-1:0]              drain_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= '0;
    end else begin
      drop_valid <= dropped;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (dropped[s]) drop_code[s] <= event_in[s].code;
    end
  end

  always_comb begin
    for (int n = 1; n <= CODES; n++) pending_nonzero[n] = pending[n] != '0;
  end

  // lowest code first
  always_comb begin
    drain_code = '0;
    for (int n = CODES; n >= 1; n--) begin
      if (pending_nonzero[n]) drain_code = ERR_CODE_W'(n);
    end
  end

  always_comb begin
    for (int n = 1; n <= CODES; n++) drain[n] = grant[PENDING] && drain_code == ERR_CODE_W'(n);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int n = 1; n <= CODES; n++) begin
        logic [PENDING_W:0] sum;
        sum = {1'b0, pending[n]} - (PENDING_W + 1)'(drain[n]);
        for (int s = 0; s < SOURCES; s++) begin
          sum = sum + (PENDING_W + 1)'(drop_valid[s] && drop_code[s] == ERR_CODE_W'(n));
        end
        pending[n] <= sum[PENDING_W] ? '1 : sum[PENDING_W-1:0];
      end
    end
  end

  // ===========================================================================
  // One event per cycle
  // ===========================================================================
  assign request = {|pending_nonzero, head_valid};

  iv_rr_arb #(
      .N(REQS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .grant  (grant),
      .advance(1'b1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) err_valid <= 1'b0;
    else err_valid <= |request;
  end

  // A pending count leaves as a count-only event, which the register unit
  // counts and, for a logged code, adds to the log overflow.
  always_ff @(posedge clk) begin
    iv_err_event_t selected;
    selected = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) selected = selected | head[s];
    end
    if (grant[PENDING]) begin
      selected.unit       = UNIT;
      selected.code       = iv_err_code_e'(drain_code);
      selected.count_only = 1'b1;
    end
    err_event <= selected;
  end

endmodule
