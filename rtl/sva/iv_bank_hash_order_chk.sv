// -----------------------------------------------------------------------------
// iv_bank_hash_order_chk.sv : hash operations wait for their port's turn
// -----------------------------------------------------------------------------

module iv_bank_hash_order_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int RB_SLOTS = rb_slots(MAX_MSHRS)
) (
    input logic clk,
    input logic rst_n,

    // stage B3
    input logic              order_check,
    input logic              order_turn,
    input logic              order_wait,
    input logic              pin_turn_wait,
    input logic              responds,
    input logic              pass_launch,
    input logic              settle_valid,
    input logic              token,
    input logic              own_walk,
    // the checks read the list, allocation and lock fields of the command
    /* verilator lint_off UNUSEDSIGNAL */
    input b3_cmd_t           cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // order list launches
    input logic                        order_launch,
    input logic [        RB_SLOTS-1:0] order_ready,
    input logic [$clog2(RB_SLOTS)-1:0] order_pick
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Effects in turn
  // ===========================================================================
  // An operation that reads, takes an entry or a lock, or answers is clear
  a_effect_in_turn :
  assert property (@(posedge clk) disable iff (!active)
      order_check && (cmd.alloc || cmd.pass_lock || pass_launch || responds || settle_valid) |->
      order_turn);

  // ===========================================================================
  // Waiters
  // ===========================================================================
  a_waiter_holds_nothing :
  assert property (@(posedge clk) disable iff (!active)
      order_wait |-> !cmd.alloc && !cmd.pass_lock && !pass_launch && !responds &&
      !settle_valid && !token && !own_walk);

  a_waiter_parks :
  assert property (@(posedge clk) disable iff (!active)
      order_wait && !pin_turn_wait |-> cmd.valid && (cmd.push || cmd.stay));

  a_order_list_waiters :
  assert property (@(posedge clk) disable iff (!active)
      (cmd.valid && cmd.push && cmd.to_list.kind == LIST_ORDER) |-> order_wait && !pin_turn_wait);

  // a waiter is launched only once the turn names it
  a_launch_at_turn :
  assert property (@(posedge clk) disable iff (!active) order_launch |-> order_ready[order_pick]);

endmodule
