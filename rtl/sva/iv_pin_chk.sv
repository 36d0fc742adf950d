// -----------------------------------------------------------------------------
// iv_pin_chk.sv : pin table count, quota and free-entry checks
// -----------------------------------------------------------------------------

module iv_pin_chk
  import iv_pkg::*;
  import iv_pin_pkg::*;
#(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_WAYS    = 16,
    parameter int NUM_ENTRIES = PIN_ENTRIES,
    parameter int COUNT_W     = PIN_COUNT_W,
    parameter int ENTRY_W     = $clog2(NUM_ENTRIES)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] quota,

    // request and answer
    input logic                   valid,
    input pin_op_e                op,
    input logic [     PORT_W-1:0] engine,
    input logic                   pinned,
    input logic [PIN_INDEX_W-1:0] pin_index,
    input logic [WAY_COUNT_W-1:0] set_pinned,
    input logic                   granted,
    input iv_result_e             result,
    input iv_pin_status_e         status,
    input pin_cause_e             cause,
    input logic                   state_write,
    input logic                   new_pinned,
    input logic [PIN_INDEX_W-1:0] new_pin_index,
    input logic                   err_valid,
    // the checks use err_valid only, and the event is compared by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_err_event_t          err,
    /* verilator lint_on UNUSEDSIGNAL */

    // table state
    input logic        [NUM_PORTS-1:0][PIN_COUNT_W-1:0] engine_count,
    input logic                                         held_valid,
    input logic        [    ENTRY_W-1:0]                held_index,
    input logic        [NUM_ENTRIES-1:0]                free,
    input logic                                         update_valid,
    input pin_update_e                                  update_kind,
    input logic        [    ENTRY_W-1:0]                update_index,
    input logic        [     PORT_W-1:0]                update_engine,
    input logic        [    COUNT_W-1:0]                old_count,
    input logic        [NUM_ENTRIES-1:0]                at_max,
    input logic        [NUM_ENTRIES-1:0]                at_one,
    input logic        [    COUNT_W-1:0]                counts      [NUM_ENTRIES]
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // ---------------------------------------------------------------------------
  // Derived state
  // ---------------------------------------------------------------------------
  // A word not written since reset is never read, so it is not counted.
  logic [NUM_ENTRIES-1:0]                written;
  logic [NUM_ENTRIES-1:0]                allocated;
  logic [NUM_ENTRIES-1:0]                entry_ok;
  logic [NUM_ENTRIES-1:0]                flags_ok;
  logic [     PORT_W-1:0]                engine_index;
  logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] engine_refs;
  logic [PIN_COUNT_W-1:0]                engine_now;
  logic [PIN_COUNT_W-1:0]                quota_now;
  longint                                engine_sum;
  longint                                entry_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (update_valid) written[update_index] <= 1'b1;
  end

  // Engine counts are written at B4 with the entry count, so the references
  // an engine holds include the update in flight.
  always_comb begin
    engine_refs = engine_count;
    if (update_valid && 32'(update_engine) < NUM_PORTS) begin
      engine_refs[update_engine] = (update_kind == PIN_UPD_DEC) ?
          engine_count[update_engine] - 1'b1 : engine_count[update_engine] + 1'b1;
    end
  end

  assign engine_index = (32'(engine) < NUM_PORTS) ? engine : '0;
  assign engine_now   = engine_refs[engine_index];
  assign quota_now    = quota[engine_index];

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic update_here;
      allocated[i] = !free[i] && !(held_valid && (32'(held_index) == i));
      update_here  = update_valid && (32'(update_index) == i);
      if (update_here && update_kind == PIN_UPD_ALLOC) begin
        entry_ok[i] = allocated[i] && (!written[i] || counts[i] == '0);
      end else if (update_here) begin
        entry_ok[i] = written[i] && (counts[i] != '0) && (old_count == counts[i]) &&
            ((update_kind != PIN_UPD_DEC) || ((counts[i] == COUNT_W'(1)) == !allocated[i]));
      end else if (written[i]) begin
        entry_ok[i] = ((counts[i] != '0) == allocated[i]);
      end else begin
        entry_ok[i] = !allocated[i];
      end
      flags_ok[i] = written[i] ?
          ((at_max[i] == (counts[i] == COUNT_MAX)) && (at_one[i] == (counts[i] == COUNT_W'(1)))) :
          (!at_max[i] && !at_one[i]);
    end
  end

  always_comb begin
    engine_sum = 0;
    entry_sum  = 0;
    for (int p = 0; p < NUM_PORTS; p++) engine_sum += longint'(engine_count[p]);
    for (int i = 0; i < NUM_ENTRIES; i++) if (written[i]) entry_sum += longint'(counts[i]);
  end

  // ---------------------------------------------------------------------------
  // Request contract
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active) valid |-> 32'(engine) < NUM_PORTS);

  assert property (@(posedge clk) disable iff (!active)
      valid && pinned |-> 32'(pin_index) < NUM_ENTRIES);

  assert property (@(posedge clk) disable iff (!active) valid |-> 32'(set_pinned) <= NUM_WAYS);

  // ---------------------------------------------------------------------------
  // Free entries
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active) !held_valid |-> free == '0);

  assert property (@(posedge clk) disable iff (!active) held_valid |-> !free[held_index]);

  // ---------------------------------------------------------------------------
  // Counts: no underflow or overflow, quota held at every pin
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active)
      valid && granted && (op == PIN_OP_UNPIN) |-> engine_now != '0);

  assert property (@(posedge clk) disable iff (!active)
      valid && granted && (op == PIN_OP_PIN) |-> engine_now < quota_now);

  assert property (@(posedge clk) disable iff (!active)
      update_valid && (update_kind == PIN_UPD_DEC) |-> old_count != '0);

  assert property (@(posedge clk) disable iff (!active)
      update_valid && (update_kind == PIN_UPD_INC) |-> old_count != COUNT_MAX);

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
    // count nonzero exactly when allocated, with the update in flight
    assert property (@(posedge clk) disable iff (!active) entry_ok[i]);
    assert property (@(posedge clk) disable iff (!active) flags_ok[i]);
  end

  // both sides are written together at B4
  assert property (@(posedge clk) disable iff (!active) engine_sum == entry_sum);

  // ---------------------------------------------------------------------------
  // A refusal or an operation not taken changes nothing
  // ---------------------------------------------------------------------------
  // The previous cycle is kept here rather than with $stable, so that a reset
  // between the two cycles clears the check along with the unit.
  logic                                  taken_last;
  logic                                  idle_last;
  logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] engine_refs_last;
  logic [NUM_ENTRIES-1:0]                free_last;
  logic                                  held_valid_last;
  logic [    ENTRY_W-1:0]                held_index_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_last <= 1'b0;
      idle_last  <= 1'b0;
    end else begin
      taken_last <= valid && granted;
      idle_last  <= !(valid && granted);
    end
    engine_refs_last <= engine_refs;
    free_last        <= free;
    held_valid_last  <= held_valid;
    held_index_last  <= held_index;
  end

  assert property (@(posedge clk) disable iff (!active)
      idle_last |-> !update_valid && (engine_refs == engine_refs_last) &&
      (free == free_last) && (held_valid == held_valid_last) &&
      (held_index == held_index_last));

  assert property (@(posedge clk) disable iff (!active) taken_last |-> update_valid);

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active) granted == (cause == PIN_CAUSE_NONE));

  assert property (@(posedge clk) disable iff (!active)
      err_valid == ((op == PIN_OP_UNPIN) && !granted));

  assert property (@(posedge clk) disable iff (!active)
      (op == PIN_OP_PIN) |->
      (result == (granted ? RES_OK : RES_PIN_REFUSED)) &&
      (status == (granted ? PIN_STATUS_PINNED : PIN_STATUS_REFUSED)));

  assert property (@(posedge clk) disable iff (!active)
      (op == PIN_OP_UNPIN) |->
      (result == (granted ? RES_OK : RES_ERROR)) && (status == PIN_STATUS_NONE));

  assert property (@(posedge clk) disable iff (!active)
      (op == PIN_OP_PIN) && granted && !pinned |->
      state_write && new_pinned && held_valid && (32'(new_pin_index) == 32'(held_index)));

  assert property (@(posedge clk) disable iff (!active)
      (op == PIN_OP_PIN) && pinned |-> !state_write);

  assert property (@(posedge clk) disable iff (!active)
      (op == PIN_OP_UNPIN) && state_write |-> granted && !new_pinned);

  assert property (@(posedge clk) disable iff (!active) !granted |-> !state_write);

  // Every refusal has its cause. The bank drives the engine field from the
  // flit in B3 whether or not it asks, and the table indexes its counts with
  // the low bits only, so the count checks hold for an engine in range.
  logic engine_known;

  assign engine_known = 32'(engine) < NUM_PORTS;

  assert property (@(posedge clk) disable iff (!active)
      (cause == PIN_CAUSE_SET_LIMIT) |->
      (op == PIN_OP_PIN) && !pinned && (32'(set_pinned) >= NUM_WAYS - 2));

  assert property (@(posedge clk) disable iff (!active)
      (cause == PIN_CAUSE_TABLE_FULL) |-> (op == PIN_OP_PIN) && !pinned && !held_valid);

  assert property (@(posedge clk) disable iff (!active)
      engine_known && (cause == PIN_CAUSE_QUOTA) |-> (op == PIN_OP_PIN) && (engine_now >= quota_now));

  assert property (@(posedge clk) disable iff (!active)
      (cause == PIN_CAUSE_SATURATED) |-> (op == PIN_OP_PIN) && pinned);

  assert property (@(posedge clk) disable iff (!active)
      (cause == PIN_CAUSE_UNPINNED) |-> (op == PIN_OP_UNPIN) && !pinned);

  assert property (@(posedge clk) disable iff (!active)
      engine_known && (cause == PIN_CAUSE_UNDERFLOW) |->
      (op == PIN_OP_UNPIN) && pinned && (engine_now == '0));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) disable iff (!active) valid && (cause == PIN_CAUSE_SET_LIMIT));
  cover property (@(posedge clk) disable iff (!active) valid && (cause == PIN_CAUSE_QUOTA));
  cover property (@(posedge clk) disable iff (!active) valid && (cause == PIN_CAUSE_TABLE_FULL));
  cover property (@(posedge clk) disable iff (!active) valid && (cause == PIN_CAUSE_SATURATED));
  cover property (@(posedge clk) disable iff (!active) valid && (cause == PIN_CAUSE_UNPINNED));
  cover property (@(posedge clk) disable iff (!active) valid && (cause == PIN_CAUSE_UNDERFLOW));
  cover property (@(posedge clk) disable iff (!active)
      update_valid && valid && pinned && (32'(pin_index) == 32'(update_index)));
  cover property (@(posedge clk) disable iff (!active) !held_valid ##1 held_valid);

endmodule
