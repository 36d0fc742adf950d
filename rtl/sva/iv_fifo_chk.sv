// -----------------------------------------------------------------------------
// iv_fifo_chk.sv : FIFO occupancy and handshake assertions
// -----------------------------------------------------------------------------

module iv_fifo_chk #(
    parameter int WIDTH          = 8,
    parameter int DEPTH          = 2,
    parameter int PTR_W          = 1,
    parameter bit REGISTER_READY = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [          PTR_W-1:0] read_ptr,
    input logic [          PTR_W-1:0] write_ptr
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  // a one-entry count cannot pass its bound
  if (DEPTH > 1) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (!active) count <= CNT_W'(DEPTH));
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!active) (count == CNT_W'(DEPTH)) |-> !push_ready);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!active) (count == '0) |-> !pop_valid);

  // Reset is part of the antecedent, not a disable, so that an attempt that
  // spans the edge of reset is never judged against the cleared state.
  a_count_step :
  assert property (@(posedge clk) active && $past(
      rst_n
  ) |-> count == $past(
      count
  ) + CNT_W'($past(
      push
  )) - CNT_W'($past(
      pop
  )));

  // A registered ready counts every push as accepted, so a push without it
  // would leave the ready wrong for a cycle.
  if (REGISTER_READY) begin : g_registered_ready
    a_push_within_ready :
    assert property (@(posedge clk) disable iff (!active) push_valid |-> push_ready);
  end

  // ---------------------------------------------------------------------------
  // Pointer range
  // ---------------------------------------------------------------------------
  // The head entry is read in every cycle, so both pointers must stay inside a
  // depth that does not fill their range.
  if (DEPTH < (1 << PTR_W)) begin : g_ptr_range
    a_read_ptr_range :
    assert property (@(posedge clk) disable iff (!active) read_ptr < PTR_W'(DEPTH));

    a_write_ptr_range :
    assert property (@(posedge clk) disable iff (!active) write_ptr < PTR_W'(DEPTH));
  end else begin : g_ptr_full
    wire unused_ptr = ^{read_ptr, write_ptr};
  end

  // ---------------------------------------------------------------------------
  // Output held under backpressure
  // ---------------------------------------------------------------------------
  // The push side is not constrained, because some producers withdraw an
  // offer that was not taken.
  a_pop_stable :
  assert property (@(posedge clk)
      active && pop_valid && !pop_ready |=> !rst_n || (pop_valid && $stable(
      pop_data
  )));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) disable iff (!active) count == CNT_W'(DEPTH));
  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!active) count == CNT_W'(DEPTH) && pop && push_valid);

  wire unused_data = ^push_data;

endmodule
