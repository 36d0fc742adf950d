// -----------------------------------------------------------------------------
// iv_bank_pin_turn_chk.sv : pin request turns of one bank
// -----------------------------------------------------------------------------

module iv_bank_pin_turn_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int RB_SLOTS   = rb_slots(MAX_MSHRS),
    parameter int TURN_BOUND = 8192
) (
    input logic clk,
    input logic rst_n,

    // counters
    input logic [PIN_TICKET_W-1:0] next_ticket,
    input logic [PIN_TICKET_W-1:0] serve_ticket,
    input logic                    take,
    input logic                    advance,

    // stage B3
    input logic                    pin_turn_request,
    input logic                    pin_turn_wait,
    input logic                    pin_commit,
    input logic                    responds,
    input logic                    pass_launch,
    input logic                    token,
    input logic                    own_walk,
    // the checks read the list, allocation and lock fields of the command
    /* verilator lint_off UNUSEDSIGNAL */
    input b3_cmd_t                 cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // end of a flagged probe walk, with its ticket
    input logic                    walk_end,
    input logic [PIN_TICKET_W-1:0] walk_end_ticket
);

  localparam int WINDOW = RB_SLOTS + 1;
  localparam int BOUND_W = $clog2(TURN_BOUND + 1);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Tickets
  // ===========================================================================
  logic [PIN_TICKET_W-1:0] outstanding;

  assign outstanding = next_ticket - serve_ticket;

  // every waiter holds a replay slot, and the holder may be in flight
  a_ticket_window :
  assert property (@(posedge clk) disable iff (!active) outstanding <= PIN_TICKET_W'(WINDOW));

  // the serve counter never passes the ticket counter
  a_advance_outstanding :
  assert property (@(posedge clk) disable iff (!active) advance |-> outstanding != '0 || take);

  a_one_advance :
  assert property (@(posedge clk) disable iff (!active) !(pin_commit && walk_end));

  // a probe walk hands on exactly the ticket being served
  a_walk_end_holder :
  assert property (@(posedge clk) disable iff (!active)
      walk_end |-> walk_end_ticket == serve_ticket);

  // ===========================================================================
  // Holder and waiters
  // ===========================================================================
  a_commit_by_holder :
  assert property (@(posedge clk) disable iff (!active)
      pin_commit |-> pin_turn_request && !pin_turn_wait);

  // a waiter parks on the turn list and takes nothing else
  a_waiter_parks :
  assert property (@(posedge clk) disable iff (!active)
      pin_turn_wait |-> cmd.valid && (cmd.push || cmd.stay) && cmd.to_list.kind == LIST_PIN_TURN);

  a_waiter_holds_nothing :
  assert property (@(posedge clk) disable iff (!active)
      pin_turn_wait |-> !cmd.alloc && !cmd.pass_lock && !pass_launch && !responds && !token &&
      !own_walk);

  a_turn_list_waiters :
  assert property (@(posedge clk) disable iff (!active)
      (cmd.valid && cmd.push && cmd.to_list.kind == LIST_PIN_TURN) |-> pin_turn_wait);

  // ===========================================================================
  // The turn moves
  // ===========================================================================
  logic [BOUND_W-1:0] still;

  always_ff @(posedge clk) begin
    if (!rst_n) still <= '0;
    else if (advance || outstanding == '0) still <= '0;
    else still <= still + 1'b1;
  end

  a_turn_moves :
  assert property (@(posedge clk) disable iff (!active) still < BOUND_W'(TURN_BOUND));

endmodule
