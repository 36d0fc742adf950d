// -----------------------------------------------------------------------------
// iv_bank_order_chk.sv : overflow allocation turns and ticket window
// -----------------------------------------------------------------------------

module iv_bank_order_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS = 16
) (
    input logic clk,
    input logic rst_n,

    // counting and answers
    input logic              start_valid,
    input logic [MSHR_W-1:0] alloc_start_ticket,
    input logic              finish_valid,
    input logic              resolve_valid,
    input logic [MSHR_W-1:0] resolve_ticket,

    // line requests to the bump pointers
    input logic              alloc_valid,
    input logic [MSHR_W-1:0] alloc_ticket,

    // walks parked for their turn
    input logic  alloc_turn_park,
    // only the flags of the walk are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_t b3_walk,
    /* verilator lint_on UNUSEDSIGNAL */

    // the unit's own window
    input logic [MSHR_W-1:0] span
);

  localparam int WINDOW = 1 << MSHR_W;
  localparam int COUNT_W = $clog2(NUM_MSHRS + 1) + 1;

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Reference window
  // ===========================================================================
  // Tickets are stamped here in counting order and kept live until resolved,
  // independently of the unit's oldest pointer and done bits.
  logic [ MSHR_W-1:0] next_ref;
  logic [ WINDOW-1:0] live;
  logic [COUNT_W-1:0] counted;
  logic [COUNT_W-1:0] live_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ref <= '0;
      live     <= '0;
      counted  <= '0;
    end else begin
      if (start_valid) begin
        next_ref                 <= next_ref + 1'b1;
        live[alloc_start_ticket] <= 1'b1;
      end
      if (resolve_valid) live[resolve_ticket] <= 1'b0;
      if (start_valid && !finish_valid) counted <= counted + 1'b1;
      else if (finish_valid && !start_valid) counted <= counted - 1'b1;
    end
  end

  always_comb begin
    live_count = '0;
    for (int t = 0; t < WINDOW; t++) live_count = live_count + COUNT_W'(live[t]);
  end

  // ===========================================================================
  // Tickets
  // ===========================================================================
  a_ticket_in_order :
  assert property (@(posedge clk) disable iff (!active)
      start_valid |-> alloc_start_ticket == next_ref && !live[alloc_start_ticket]);

  a_resolved_once :
  assert property (@(posedge clk) disable iff (!active)
      resolve_valid |-> live[resolve_ticket] &&
      !(start_valid && alloc_start_ticket == resolve_ticket));

  // every ticket is resolved by the time its operation is answered
  a_resolved_by_answer :
  assert property (@(posedge clk) disable iff (!active) counted == '0 |-> live == '0);

  a_live_in_window :
  assert property (@(posedge clk) disable iff (!active) 32'(live_count) <= 32'(span));

  // the full build's window is bounded by the ticket width alone
  if (NUM_MSHRS < WINDOW) begin : g_window
    a_window_bounded :
    assert property (@(posedge clk) disable iff (!active) 32'(span) <= NUM_MSHRS - 1);
  end

  a_counted_bounded :
  assert property (@(posedge clk) disable iff (!active) 32'(counted) <= NUM_MSHRS - 1);

  // ===========================================================================
  // Turns
  // ===========================================================================
  // A line is asked for only when no live ticket is older than the asker's.
  logic [MSHR_W-1:0] alloc_age;
  logic [WINDOW-1:0] older_live;

  assign alloc_age = next_ref - alloc_ticket;

  always_comb begin
    for (int t = 0; t < WINDOW; t++) begin
      older_live[t] = live[t] && ((next_ref - MSHR_W'(t)) > alloc_age);
    end
  end

  a_alloc_in_turn :
  assert property (@(posedge clk) disable iff (!active)
      alloc_valid |-> live[alloc_ticket] && older_live == '0);

  a_park_unresolved :
  assert property (@(posedge clk) disable iff (!active)
      alloc_turn_park |-> b3_walk.counted && !b3_walk.alloc_resolved && live[b3_walk.alloc_ticket]);

endmodule
