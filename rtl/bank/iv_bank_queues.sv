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
    input  logic [         BEAT_COUNT_W-1:0] rsp_reserve,
    input  logic [         BEAT_COUNT_W-1:0] rsp_return,

    input logic         rsp_push,
    input iv_rsp_beat_t rsp_beat
);

  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 1);

  // the credits keep every push within the queue, as the checker asserts
  logic rsp_push_ready;
  logic rsp_pop;
  // occupancy is tracked by the credit counter instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RSP_DEPTH+2)-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Input queue
  // ---------------------------------------------------------------------------
  // The queue is held in reset until the init sweep has finished, so its
  // registered ready stays low until then and still comes from one flop.
  logic in_rst_n;

  assign in_rst_n = rst_n && init_next;

  iv_fifo #(
      .WIDTH         (REQ_W),
      .DEPTH         (IN_DEPTH),
      .REGISTER_READY(1'b1),
      .READY_AT_RESET(1'b0)
  ) u_in_fifo (
      .clk       (clk),
      .rst_n     (in_rst_n),
      .push_valid(xbar.req_valid && xbar.req_ready),
      .push_ready(xbar.req_ready),
      .push_data (xbar.req_beat),
      .pop_valid (in_valid),
      .pop_ready (in_pop),
      .pop_data  (in_head),
      .count     (in_count)
  );

  // ---------------------------------------------------------------------------
  // Response queue
  // ---------------------------------------------------------------------------
  // The beat at the bank port sits in the queue's head register. The queue
  // holds one entry more than the credits allow.
  iv_fifo_head #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH + 1)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rsp_push),
      .push_ready(rsp_push_ready),
      .push_data (rsp_beat),
      .flush     (1'b0),
      .pop_valid (xbar.rsp_valid),
      .pop_ready (xbar.rsp_ready),
      .pop_data  (xbar.rsp_beat),
      .count     (rsp_count)
  );

  assign rsp_pop = xbar.rsp_valid && xbar.rsp_ready;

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
