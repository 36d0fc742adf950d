// -----------------------------------------------------------------------------
// iv_fifo_head_chk.sv : head register and occupancy assertions
// -----------------------------------------------------------------------------

module iv_fifo_head_chk #(
    parameter int WIDTH        = 8,
    parameter int DEPTH        = 2,
    parameter int BEHIND_CNT_W = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       flush,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [   BEHIND_CNT_W-1:0] behind_count
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------
  // An entry never waits behind an empty head, or it would leave a cycle
  // late. A flush leaves the head empty for one cycle.
  // verilog_format: off
  a_head_filled :
  assert property (@(posedge clk) disable iff (!active)
      behind_count != '0 && !$past(flush) |-> pop_valid);
  // verilog_format: on

  a_count_bound :
  assert property (@(posedge clk) disable iff (!active) count <= CNT_W'(DEPTH));

  a_flush_clears :
  assert property (@(posedge clk) active && flush |=> !rst_n || !pop_valid);

  a_pop_stable :
  assert property (@(posedge clk)
      active && pop_valid && !pop_ready && !flush |=> !rst_n || (pop_valid && $stable(
      pop_data
  )));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) disable iff (!active) count == CNT_W'(DEPTH));
  c_bypass :
  cover property (@(posedge clk) disable iff (!active) !pop_valid && push_valid && !flush);
  c_push_full :
  cover property (@(posedge clk) disable iff (!active) push_valid && !push_ready);

endmodule
