// -----------------------------------------------------------------------------
// iv_xbar_req.sv : acceptance-ordered request select for one bank
// -----------------------------------------------------------------------------

module iv_xbar_req
  import iv_pkg::*;
#(
    parameter int NUM_SRCS    = 17,
    parameter int ORDER_DEPTH = 72
) (
    input logic clk,
    input logic rst_n,

    // requesters that enqueued a message for this bank this cycle
    input logic [NUM_SRCS-1:0] enq,

    input  logic         [NUM_SRCS-1:0] in_valid,
    input  iv_req_beat_t [NUM_SRCS-1:0] in_beat,
    output logic         [NUM_SRCS-1:0] in_ready,

    output logic         out_valid,
    output iv_req_beat_t out_beat,
    input  logic         out_ready,

    // an enqueue found the order FIFO full, which sizing rules out
    output logic order_refused
);

  localparam int REQ_W = $bits(iv_req_beat_t);
  localparam int COUNT_W = $clog2(ORDER_DEPTH + 1);

  logic                        order_valid;
  logic         [NUM_SRCS-1:0] order_head;
  logic                        order_pop;
  logic         [NUM_SRCS-1:0] served;
  logic         [NUM_SRCS-1:0] remaining;
  logic         [NUM_SRCS-1:0] select;
  logic                        load_en;
  logic                        fire;
  logic         [   REQ_W-1:0] select_beat;
  iv_req_beat_t                select_fields;

  logic                        order_push_ready;

  // occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ COUNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Order FIFO
  // ---------------------------------------------------------------------------
  // One entry per cycle in which any requester enqueued for this bank. It is
  // sized for every requester's full share, so a push is never refused.
  iv_fifo #(
      .WIDTH(NUM_SRCS),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(|enq),
      .push_ready(order_push_ready),
      .push_data (enq),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (order_count)
  );

  assign order_refused = (|enq) && !order_push_ready;

  // ---------------------------------------------------------------------------
  // Select within the oldest cycle
  // ---------------------------------------------------------------------------
  // Lowest requester index first. A two-beat message keeps its bit until its
  // last beat, so the second beat follows the first with nothing between.
  assign remaining     = order_valid ? (order_head & ~served) : '0;
  assign select        = remaining & (~remaining + NUM_SRCS'(1));
  assign load_en       = !out_valid || out_ready;
  assign in_ready      = select & {NUM_SRCS{load_en}};
  assign fire          = |(in_ready & in_valid);

  always_comb begin
    select_beat = '0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (select[s]) select_beat = select_beat | REQ_W'(in_beat[s]);
    end
  end

  assign select_fields = iv_req_beat_t'(select_beat);
  assign order_pop = fire && select_fields.last && ((remaining & ~select) == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) served <= '0;
    else if (order_pop) served <= '0;
    else if (fire && select_fields.last) served <= served | select;
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (load_en) out_valid <= fire;
  end

  always_ff @(posedge clk) begin
    if (fire) out_beat <= select_fields;
  end

endmodule
