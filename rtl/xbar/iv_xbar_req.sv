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
  // the head register holds one recorded cycle, the queue the others
  localparam int QUEUE_DEPTH = (ORDER_DEPTH > 2) ? ORDER_DEPTH - 1 : 2;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic         [NUM_SRCS-1:0] head;
  logic                        head_single;
  logic                        head_clear;
  logic                        queue_valid;
  logic         [NUM_SRCS-1:0] queue_head;
  logic                        queue_push;
  logic                        queue_push_ready;
  logic                        queue_pop;
  logic         [NUM_SRCS-1:0] select;
  logic                        load_en;
  logic                        fire;
  logic                        done;
  logic         [   REQ_W-1:0] select_beat;
  iv_req_beat_t                select_fields;

  // occupancy is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Select within the oldest cycle
  // ---------------------------------------------------------------------------
  // The head register holds the requesters of the oldest recorded cycle that
  // are still to be served, so the ready outputs come from a register through
  // one priority pick. Lowest requester index first. A two-beat message keeps
  // its bit until its last beat, so the second beat follows the first with
  // nothing between.
  assign select   = head & (~head + NUM_SRCS'(1));
  assign load_en  = !out_valid || out_ready;
  assign in_ready = select & {NUM_SRCS{load_en}};
  assign fire     = |(in_ready & in_valid);

  always_comb begin
    select_beat = '0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (select[s]) select_beat = select_beat | REQ_W'(in_beat[s]);
    end
  end

  assign select_fields = iv_req_beat_t'(select_beat);
  assign done          = fire && select_fields.last;

  // ---------------------------------------------------------------------------
  // Head register and order queue
  // ---------------------------------------------------------------------------
  // One entry per cycle in which any requester enqueued for this bank. The
  // head and queue together hold every requester's full share, so a push is
  // never refused. An enqueue goes straight to the head when the head empties
  // in that cycle and the queue is empty.
  assign head_single = (head & (head - NUM_SRCS'(1))) == '0;
  assign head_clear  = (head == '0) || (done && head_single);
  assign queue_pop   = head_clear && queue_valid;
  assign queue_push  = (|enq) && !(head_clear && !queue_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) head <= '0;
    else if (head_clear) head <= queue_valid ? queue_head : enq;
    else if (done) head <= head & ~select;
  end

  iv_fifo #(
      .WIDTH(NUM_SRCS),
      .DEPTH(QUEUE_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (enq),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  assign order_refused = queue_push && !queue_push_ready;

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
