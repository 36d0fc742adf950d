// -----------------------------------------------------------------------------
// iv_bank_hold_chk.sv : hold list, unfinished count and replay bounds
// -----------------------------------------------------------------------------

module iv_bank_hold_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS    = 16,
    parameter int RB_SLOTS     = rb_slots(NUM_MSHRS),
    parameter int REPLAY_BOUND = 2048,
    parameter int NUM_LISTS    = 2 * NUM_MSHRS + 4,
    parameter int SLOT_BITS    = $clog2(RB_SLOTS),
    parameter int COUNT_W      = $clog2(MAX_MSHRS + 1)
) (
    input logic clk,
    input logic rst_n,

    // decide stage
    // the checks read the list fields of the command and the walk flags
    /* verilator lint_off UNUSEDSIGNAL */
    input b3_cmd_t      cmd,
    input iv_req_beat_t b3_req,
    input walk_t        b3_walk,
    input iv_req_beat_t park_req,
    input walk_t        park_walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               start_valid,
    input logic               finish_valid,
    input logic [TABLE_W-1:0] finish_table,

    // counts of held and unfinished inserts and upserts
    input logic [                MSHR_W+RB_W:0] held_count,
    input logic [NUM_TABLES-1:0][  COUNT_W-1:0] counted_now,
    input logic [NUM_TABLES-1:0][  COUNT_W-1:0] unfinished,
    input logic [NUM_TABLES-1:0]                few_free,
    input logic                                 order_hold,
    // the hold list's head is clear to take effect for its port
    input logic                                 head_clear,

    // replay lists
    input logic [NUM_LISTS-1:0] eligible,
    input logic [NUM_LISTS-1:0] grant,
    input logic                 launch,
    input logic [NUM_LISTS-1:0] filled,
    input logic [NUM_LISTS-1:0] inflight,
    input logic [SLOT_BITS-1:0] hold_head,
    input logic                 rb_store,
    input logic [SLOT_BITS-1:0] push_slot
);

  localparam int HOLD_LIST = 2 * NUM_MSHRS + 1;
  localparam int BOUND_W = $clog2(REPLAY_BOUND + 1);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Hold list members
  // ===========================================================================
  logic to_hold;
  logic from_hold;
  logic stays_on_hold;

  assign to_hold       = cmd.valid && cmd.push && cmd.to_list.kind == LIST_HOLD;
  assign from_hold     = cmd.valid && cmd.pop && cmd.from_list.kind == LIST_HOLD;
  assign stays_on_hold = cmd.valid && cmd.stay && cmd.from_list.kind == LIST_HOLD;

  // only held operations, not yet counted, wait on the hold list
  a_hold_only_held :
  assert property (@(posedge clk) disable iff (!active)
      (to_hold || stays_on_hold) |-> park_walk.waited && !park_walk.counted);

  // Members, counted from the list moves, against the decide stage's count
  // that holds later arrivals of every table.
  logic [MSHR_W+RB_W:0] members;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      members <= '0;
    end else if (to_hold && !from_hold) begin
      members <= members + 1'b1;
    end else if (from_hold && !to_hold) begin
      members <= members - 1'b1;
    end
  end

  a_held_count :
  assert property (@(posedge clk) disable iff (!active) held_count == members);

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    a_unfinished_copies :
    assert property (@(posedge clk) disable iff (!active) counted_now[t] == unfinished[t]);

    a_unfinished_room :
    assert property (@(posedge clk) disable iff (!active) unfinished[t] < COUNT_W'(MAX_MSHRS));
  end

  a_counted_once :
  assert property (@(posedge clk) disable iff (!active) start_valid |-> !b3_walk.counted);

  // only the hold list's head is counted while any operation is held
  a_counted_in_order :
  assert property (@(posedge clk) disable iff (!active)
      start_valid |-> held_count == '0 || b3_walk.waited);

  a_finish_counted :
  assert property (@(posedge clk) disable iff (!active)
      finish_valid |-> unfinished[finish_table] != '0);

  // ===========================================================================
  // Bounded replay wait
  // ===========================================================================
  // A list whose head may replay launches it within the bound.
  logic [NUM_LISTS-1:0][BOUND_W-1:0] waited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int l = 0; l < NUM_LISTS; l++) begin
        if (eligible[l] && !(launch && grant[l])) waited[l] <= waited[l] + 1'b1;
        else waited[l] <= '0;
      end
    end
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    a_replay_bound :
    assert property (@(posedge clk) disable iff (!active) waited[l] < BOUND_W'(REPLAY_BOUND));
  end

  // A held head replays within the bound once its table is no longer held,
  // because the end of the walk that frees it must have woken the list.
  logic [TABLE_W-1:0] slot_table [1 << SLOT_BITS];
  logic [TABLE_W-1:0] head_table;
  logic               head_free;
  logic [BOUND_W-1:0] hold_waited;

  always_ff @(posedge clk) begin
    if (rb_store) slot_table[push_slot] <= park_req.table_id;
  end

  assign head_table = slot_table[hold_head];
  assign head_free  = !few_free[head_table] && counted_now[head_table] < COUNT_W'(MAX_MSHRS - 1) &&
      !order_hold && head_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_waited <= '0;
    end else if (filled[HOLD_LIST] && !inflight[HOLD_LIST] && head_free &&
                 !(launch && grant[HOLD_LIST])) begin
      hold_waited <= hold_waited + 1'b1;
    end else begin
      hold_waited <= '0;
    end
  end

  a_hold_wake :
  assert property (@(posedge clk) disable iff (!active) hold_waited < BOUND_W'(REPLAY_BOUND));

endmodule
