// -----------------------------------------------------------------------------
// iv_bank_queues.sv : bank input queue and response queue
// -----------------------------------------------------------------------------

module iv_bank_queues
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int IN_DEPTH  = 4,
    parameter int RSP_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    // init_done as it will be in the next cycle
    input logic init_next,

    iv_bank_xbar_if.pipe xbar,

    // input queue head
    output logic                                  in_valid,
    output iv_req_beat_t                          in_head,
    output logic         [$clog2(IN_DEPTH+1)-1:0] in_count,
    input  logic                                  in_pop,

    // response credits: reserved at issue, unused ones returned at decide
    output logic [$clog2(RSP_DEPTH+1)-1:0] rsp_credits,
    input  logic [                    1:0] rsp_reserve,
    input  logic [                    1:0] rsp_return,

    input logic         rsp_push,
    input iv_rsp_beat_t rsp_beat
);

  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 1);

  // the credit counter keeps pushes within the queue, the checker asserts it
  logic                 rsp_push_ready;
  logic                 rsp_pop;
  // occupancy is tracked by the credit counter instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RSP_CNT_W-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Input queue
  // ---------------------------------------------------------------------------
  // Nothing is taken before the init sweep has finished. The queue's ready is
  // registered, and init_next is registered beside it, so the crossbar's
  // logic behind the ready starts at the bank port.
  logic in_ready;
  logic init_q;

  always_ff @(posedge clk) begin
    if (!rst_n) init_q <= 1'b0;
    else init_q <= init_next;
  end

  assign xbar.req_ready = in_ready && init_q;

  iv_fifo #(
      .WIDTH         (REQ_W),
      .DEPTH         (IN_DEPTH),
      .REGISTER_READY(1'b1),
      .READY_AT_RESET(1'b0)
  ) u_in_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(xbar.req_valid && xbar.req_ready),
      .push_ready(in_ready),
      .push_data (xbar.req_beat),
      .pop_valid (in_valid),
      .pop_ready (in_pop),
      .pop_data  (in_head),
      .count     (in_count)
  );

  // ---------------------------------------------------------------------------
  // Response queue and output register
  // ---------------------------------------------------------------------------
  // The beat at the bank port sits in its own register. A beat pushed while
  // the queue behind that register is empty goes straight into it, so it
  // leaves in the next cycle as it did from the queue alone.
  logic         rsp_out_valid;
  iv_rsp_beat_t rsp_out_beat;
  logic         rsp_load;
  logic         rsp_bypass;
  logic         rsp_queue_valid;
  logic         rsp_queue_pop;
  iv_rsp_beat_t rsp_queue_beat;

  assign rsp_load      = !rsp_out_valid || xbar.rsp_ready;
  assign rsp_bypass    = rsp_load && !rsp_queue_valid;
  assign rsp_queue_pop = rsp_load && rsp_queue_valid;

  iv_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rsp_push && !rsp_bypass),
      .push_ready(rsp_push_ready),
      .push_data (rsp_beat),
      .pop_valid (rsp_queue_valid),
      .pop_ready (rsp_queue_pop),
      .pop_data  (rsp_queue_beat),
      .count     (rsp_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_out_valid <= 1'b0;
    else if (rsp_load) rsp_out_valid <= rsp_queue_valid || rsp_push;
  end

  always_ff @(posedge clk) begin
    if (rsp_load) rsp_out_beat <= rsp_queue_valid ? rsp_queue_beat : rsp_beat;
  end

  assign xbar.rsp_valid = rsp_out_valid;
  assign xbar.rsp_beat  = rsp_out_beat;
  assign rsp_pop        = rsp_out_valid && xbar.rsp_ready;

  // ---------------------------------------------------------------------------
  // Response credits
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_credits <= RSP_CNT_W'(RSP_DEPTH);
    end else begin
      rsp_credits <= rsp_credits - RSP_CNT_W'(rsp_reserve) + RSP_CNT_W'(rsp_return) +
          RSP_CNT_W'(rsp_pop);
    end
  end

endmodule
