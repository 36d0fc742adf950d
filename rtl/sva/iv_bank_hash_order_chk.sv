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
    // the flit's clear bit as its port shows it now
    input logic              port_clear,
    input logic              order_wait,
    input logic              guard_take,
    input logic              guard_wait,
    input logic              guard_follow,
    input logic              order_follow,
    input logic              guard_hit,
    input logic              guard_exempt,
    input logic              later_pass,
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
  // An operation that reads, takes an entry or a lock, or answers is clear,
  // or is a Probe that reads and guards its bucket
  a_effect_in_turn :
  assert property (@(posedge clk) disable iff (!active)
      order_check && (cmd.alloc || cmd.pass_lock || pass_launch || responds || settle_valid) |->
      port_clear || guard_take);

  // the turn is read a cycle early, and is never set once the port has
  // taken the clear bit back
  a_turn_still_clear :
  assert property (@(posedge clk) disable iff (!active) order_check && order_turn |-> port_clear);

  a_guard_reads_only :
  assert property (@(posedge clk) disable iff (!active)
      guard_take |-> (!order_turn || guard_hit) && !cmd.alloc && !cmd.pass_lock && !responds && pass_launch &&
      !cmd.push && !cmd.stay);

  // a request that meets a guard changes nothing until the guard ends, unless
  // it is a later pass of a walk under way
  a_guard_respected :
  assert property (@(posedge clk) disable iff (!active)
      guard_wait |-> guard_hit && !guard_exempt && !cmd.alloc && !cmd.pass_lock && !pass_launch && !responds &&
      !guard_take);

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
      (cmd.valid && cmd.push && cmd.to_list.kind == LIST_ORDER) |->
      (order_wait && !later_pass || guard_wait) && !pin_turn_wait || guard_follow || order_follow);

  a_guard_waiter_named :
  assert property (@(posedge clk) disable iff (!active)
      cmd.valid && cmd.guard_wait |-> (cmd.push || cmd.stay) && cmd.to_list.kind == LIST_ORDER &&
      (guard_wait || guard_follow));

  // a waiter is launched only once the turn names it
  a_launch_at_turn :
  assert property (@(posedge clk) disable iff (!active) order_launch |-> order_ready[order_pick]);

endmodule
