// -----------------------------------------------------------------------------
// iv_csr_maint_chk.sv : maintenance status register checks
// -----------------------------------------------------------------------------

module iv_csr_maint_chk #(
    parameter int NUM_BANKS = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctrl_write,
    input logic                 start_bit,
    input logic                 busy,
    input logic                 done,
    input logic                 sweep_start,
    input logic                 maint_done,
    input logic [NUM_BANKS-1:0] bank_done
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  a_start_while_busy_ignored :
  assert property (@(posedge clk) disable iff (!active || !rst_n)
      busy && ctrl_write && start_bit |=> ##1 !sweep_start);

  a_start_sets_busy :
  assert property (@(posedge clk) disable iff (!active || !rst_n)
      !busy && ctrl_write && start_bit |=> busy);

  a_banks_started_busy :
  assert property (@(posedge clk) disable iff (!active || !rst_n) sweep_start |-> busy);

  a_done_when_banks_done :
  assert property (@(posedge clk) disable iff (!active || !rst_n) $rose(
      done
  ) |-> $past(
      busy && (&bank_done)
  ));

  a_busy_ends_done :
  assert property (@(posedge clk) disable iff (!active || !rst_n) $fell(busy) |-> done);

  a_irq_with_done :
  assert property (@(posedge clk) disable iff (!active || !rst_n) maint_done |=> done && !busy);

endmodule
