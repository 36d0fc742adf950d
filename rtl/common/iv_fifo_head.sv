// -----------------------------------------------------------------------------
// iv_fifo_head.sv : FIFO with a register at its head
// -----------------------------------------------------------------------------

module iv_fifo_head #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    // empties the head and drops one entry behind it per cycle
    input  logic                       flush,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int BEHIND_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int BEHIND_CNT_W = $clog2(BEHIND_DEPTH + 1);

  logic                    push;
  logic                    load;
  logic                    behind_valid;
  logic [       WIDTH-1:0] behind_data;
  logic [BEHIND_CNT_W-1:0] behind_count;
  // the total count bounds the FIFO behind the head
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    behind_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign count      = CNT_W'(pop_valid) + CNT_W'(behind_count);
  assign push_ready = (count != CNT_W'(DEPTH));
  assign push       = push_valid && push_ready;
  assign load       = !pop_valid || pop_ready || flush;

  // ---------------------------------------------------------------------------
  // Entries behind the head
  // ---------------------------------------------------------------------------
  // A push that finds the FIFO empty while the head loads goes straight to
  // the head, so it leaves in the next cycle and the consumer sees a register.
  iv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(BEHIND_DEPTH)
  ) u_behind (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push && !(load && !behind_valid)),
      .push_ready(behind_ready),
      .push_data (push_data),
      .pop_valid (behind_valid),
      .pop_ready (load && behind_valid),
      .pop_data  (behind_data),
      .count     (behind_count)
  );

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------
  // A flush leaves the head empty for a cycle even when entries still wait
  // behind it. A push in a flush cycle is kept only when it lands behind one.
  always_ff @(posedge clk) begin
    if (!rst_n) pop_valid <= 1'b0;
    else if (load) pop_valid <= (behind_valid || push) && !flush;
  end

  always_ff @(posedge clk) begin
    if (load) pop_data <= behind_valid ? behind_data : push_data;
  end

endmodule
