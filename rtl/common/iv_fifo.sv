// -----------------------------------------------------------------------------
// iv_fifo.sv : flop-based valid/ready FIFO
// -----------------------------------------------------------------------------

module iv_fifo #(
    parameter int WIDTH          = 8,
    parameter int DEPTH          = 2,
    parameter bit REGISTER_READY = 1'b0,
    parameter bit READY_AT_RESET = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(DEPTH);

  logic [WIDTH-1:0] storage   [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             push;
  logic             pop;

  assign pop_valid = (count != '0);
  assign pop_data  = storage[read_ptr];
  assign push      = push_valid && (count != FULL);
  assign pop       = pop_valid && pop_ready;

  // ---------------------------------------------------------------------------
  // Push ready
  // ---------------------------------------------------------------------------
  // The registered ready is loaded from the next count, so the producer's
  // logic behind it starts at a flop. The producer must push only while the
  // ready is asserted, because the next count takes every push as accepted.
  if (REGISTER_READY) begin : g_ready_reg
    logic [CNT_W-1:0] count_next;
    logic             ready_q;

    assign count_next = count + CNT_W'(push_valid) - CNT_W'(pop);

    always_ff @(posedge clk) begin
      if (!rst_n) ready_q <= READY_AT_RESET;
      else ready_q <= (count_next != FULL);
    end

    assign push_ready = ready_q;
  end else begin : g_ready_comb
    assign push_ready = (count != FULL);
  end

  // ---------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (push) storage[write_ptr] <= push_data;
  end

endmodule
