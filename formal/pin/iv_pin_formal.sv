// -----------------------------------------------------------------------------
// iv_pin_formal.sv : pin table count proofs at a small size
// -----------------------------------------------------------------------------

module iv_pin_formal
  import iv_pkg::*;
  import iv_pin_pkg::*;
#(
    parameter int NUM_PORTS   = 2,
    parameter int NUM_WAYS    = 4,
    parameter int NUM_ENTRIES = 4,
    parameter int COUNT_W     = 2,
    // lines of the modelled state rows, spread over NUM_SETS sets
    parameter int NUM_LINES   = 9,
    parameter int NUM_SETS    = 3,
    // largest quota the registers may hold during the proof
    parameter int QUOTA_MAX   = (1 << PIN_COUNT_W) - 1
) (
    input logic clk,
    input logic rst_n,

    // free choices of the environment
    input logic                                  valid,
    input pin_op_e                               op,
    input logic [     PORT_W-1:0]                engine,
    input logic [              3:0]              line_pick,
    input logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] quota
);

  localparam int ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int ENGINE_W = $clog2(NUM_PORTS);
  localparam int LINE_W = 4;
  localparam int SUM_W = PIN_COUNT_W + 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, then at any time
  // ---------------------------------------------------------------------------
  // The solver starts from this value; nothing in the design relies on it.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (32'(engine) < NUM_PORTS);
    assume (32'(line_pick) < NUM_LINES);
    for (int p = 0; p < NUM_PORTS; p++) assume (32'(quota[p]) <= QUOTA_MAX);
  end

  // ---------------------------------------------------------------------------
  // State rows of the modelled lines
  // ---------------------------------------------------------------------------
  // Each line's pinned bit and pin index, written back from the answer as the
  // decide stage writes its state row, so the next request sees them.
  logic [NUM_LINES-1:0]              line_pinned;
  logic [NUM_LINES-1:0][ENTRY_W-1:0] line_index;
  logic [WAY_COUNT_W-1:0]            set_pinned;

  always_comb begin
    set_pinned = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if ((l % NUM_SETS) == (32'(line_pick) % NUM_SETS) && line_pinned[l])
        set_pinned = set_pinned + 1'b1;
    end
  end

  logic                   granted;
  iv_result_e             result;
  iv_pin_status_e         status;
  pin_cause_e             cause;
  logic                   state_write;
  logic                   new_pinned;
  logic [PIN_INDEX_W-1:0] new_pin_index;
  logic                   err_valid;
  iv_err_event_t          err;

  iv_pin_flat #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_WAYS   (NUM_WAYS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .COUNT_W    (COUNT_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .quota        (quota),
      .valid        (valid),
      .op           (op),
      .engine       (engine),
      .line         (LINE_ADDR_W'(line_pick)),
      .pinned       (line_pinned[line_pick]),
      .pin_index    (PIN_INDEX_W'(line_index[line_pick])),
      .set_pinned   (set_pinned),
      .granted      (granted),
      .result       (result),
      .status       (status),
      .cause        (cause),
      .state_write  (state_write),
      .new_pinned   (new_pinned),
      .new_pin_index(new_pin_index),
      .err_valid    (err_valid),
      .err          (err)
  );

  // ---------------------------------------------------------------------------
  // Ghost state
  // ---------------------------------------------------------------------------
  // Words written since reset, and each line's pins minus unpins.
  logic [NUM_ENTRIES-1:0]                  written;
  logic [  NUM_LINES-1:0][PIN_COUNT_W-1:0] line_refs;
  logic                                    commit;

  assign commit = valid && granted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_pinned <= '0;
      line_index  <= '0;
      written     <= '0;
      line_refs   <= '0;
    end else begin
      if (valid && state_write) begin
        line_pinned[line_pick] <= new_pinned;
        line_index[line_pick]  <= new_pin_index[ENTRY_W-1:0];
      end
      if (u_dut.u_pin.update_valid) written[u_dut.u_pin.update_index] <= 1'b1;
      if (commit) begin
        line_refs[line_pick] <= (op == PIN_OP_PIN) ? line_refs[line_pick] + 1'b1 :
                                                     line_refs[line_pick] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit state, by its hierarchical names
  // ---------------------------------------------------------------------------
  logic [  NUM_PORTS-1:0][PIN_COUNT_W-1:0] engine_count;
  logic                                    update_valid;
  pin_update_e                             update_kind;
  logic [    ENTRY_W-1:0]                  update_index;
  logic [   ENGINE_W-1:0]                  update_engine;
  logic [    COUNT_W-1:0]                  old_count;
  logic                                    wrote_valid;
  logic [    ENTRY_W-1:0]                  wrote_index;
  logic [    COUNT_W-1:0]                  wrote_count;
  logic                                    held_valid;
  logic [    ENTRY_W-1:0]                  held_index;
  logic [NUM_ENTRIES-1:0]                  free;
  logic [NUM_ENTRIES-1:0]                  at_max;
  logic [NUM_ENTRIES-1:0]                  at_one;
  logic [NUM_ENTRIES-1:0][    COUNT_W-1:0] counts;
  logic [   ENGINE_W-1:0]                  engine_index;

  assign engine_count = u_dut.u_pin.engine_count;
  assign update_valid = u_dut.u_pin.update_valid;
  assign update_kind  = u_dut.u_pin.update_kind;
  assign update_index = u_dut.u_pin.update_index;
  assign update_engine = u_dut.u_pin.update_engine;
  assign old_count    = u_dut.u_pin.old_count;
  assign wrote_valid  = u_dut.u_pin.wrote_valid;
  assign wrote_index  = u_dut.u_pin.wrote_index;
  assign wrote_count  = u_dut.u_pin.wrote_count;
  assign held_valid   = u_dut.u_pin.held_valid;
  assign held_index   = u_dut.u_pin.held_index;
  assign free         = u_dut.u_pin.u_free.free;
  assign at_max       = u_dut.u_pin.at_max;
  assign at_one       = u_dut.u_pin.at_one;
  assign engine_index = engine[ENGINE_W-1:0];

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_count
    assign counts[i] = u_dut.u_pin.u_counts.g_array.mem[i];
  end

  // ---------------------------------------------------------------------------
  // Sum of counts
  // ---------------------------------------------------------------------------
  // Engine counts against the entry words written since reset. Both are
  // written together at B4.
  logic [SUM_W-1:0] engine_sum;
  logic [SUM_W-1:0] entry_sum;

  always_comb begin
    engine_sum = '0;
    entry_sum  = '0;
    for (int p = 0; p < NUM_PORTS; p++) engine_sum = engine_sum + SUM_W'(engine_count[p]);
    for (int i = 0; i < NUM_ENTRIES; i++) if (written[i]) entry_sum = entry_sum + SUM_W'(counts[i]);
  end

  // references each engine holds, with the update in flight
  logic [PIN_COUNT_W-1:0] engine_refs;

  always_comb begin
    engine_refs = engine_count[engine_index];
    if (update_valid && update_engine == engine_index) begin
      engine_refs = (update_kind == PIN_UPD_DEC) ? engine_refs - 1'b1 : engine_refs + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // An entry's word is nonzero exactly when the entry is allocated, and its
  // two flags match the word.
  logic [NUM_ENTRIES-1:0] allocated;
  logic [NUM_ENTRIES-1:0] entry_ok;
  logic [NUM_ENTRIES-1:0] flags_ok;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic here;
      allocated[i] = !free[i] && !(held_valid && 32'(held_index) == i);
      here         = update_valid && 32'(update_index) == i;
      if (here && update_kind == PIN_UPD_ALLOC)
        entry_ok[i] = allocated[i] && (!written[i] || counts[i] == '0);
      else if (here)
        entry_ok[i] = written[i] && counts[i] != '0 &&
            ((update_kind != PIN_UPD_DEC) || ((counts[i] == COUNT_W'(1)) == !allocated[i]));
      else if (written[i]) entry_ok[i] = (counts[i] != '0) == allocated[i];
      else entry_ok[i] = !allocated[i];
      flags_ok[i] = written[i] ?
          (at_max[i] == (counts[i] == COUNT_MAX)) && (at_one[i] == (counts[i] == COUNT_W'(1))) :
          !at_max[i] && !at_one[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Line counts
  // ---------------------------------------------------------------------------
  // A pinned line's entry is allocated and its count, after the update in
  // flight, equals the line's pins minus unpins. No two pinned lines share
  // an entry.
  logic [NUM_LINES-1:0] line_ok;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      logic [PIN_COUNT_W-1:0] count;
      logic                   here;
      here  = update_valid && update_index == line_index[l];
      count = PIN_COUNT_W'(counts[line_index[l]]);
      if (here) begin
        case (update_kind)
          PIN_UPD_ALLOC: count = PIN_COUNT_W'(1);
          PIN_UPD_INC:   count = count + 1'b1;
          default:       count = count - 1'b1;
        endcase
      end
      line_ok[l] = (line_pinned[l] == (line_refs[l] != '0)) &&
          (!line_pinned[l] || (allocated[line_index[l]] && (written[line_index[l]] || here) &&
                               count == line_refs[l]));
      for (int k = 0; k < NUM_LINES; k++) begin
        if (k != l && line_pinned[l] && line_pinned[k] && line_index[l] == line_index[k])
          line_ok[l] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The first two groups are the ones sought. The others state the table's
  // own invariants, so that each group is inductive.
  always_comb begin
    if (started) begin
      // no count underflow or overflow
      if (update_valid && update_kind == PIN_UPD_DEC) assert (old_count != '0);
      if (update_valid && update_kind == PIN_UPD_INC) assert (old_count != COUNT_MAX);
      if (update_valid && update_kind == PIN_UPD_DEC) assert (engine_count[update_engine] != '0);
      if (update_valid && update_kind != PIN_UPD_DEC) assert (engine_count[update_engine] != '1);
      if (commit && op == PIN_OP_UNPIN) assert (engine_refs != '0);
      if (commit && op == PIN_OP_PIN) assert (engine_refs < quota[engine_index]);

      // sum of engine counts equals sum of entry counts
      assert (engine_sum == entry_sum);

      // line counts, entries, free bitmap and forwarding
      assert (line_ok == '1);
      assert (entry_ok == '1);
      assert (flags_ok == '1);
      assert (held_valid || free == '0);
      assert (!held_valid || !free[held_index]);
      if (update_valid && update_kind != PIN_UPD_ALLOC) assert (old_count == counts[update_index]);
      if (wrote_valid) assert (counts[wrote_index] == wrote_count && written[wrote_index]);

      // every outcome is reachable, so no assumption hides one
      cover (valid && cause == PIN_CAUSE_SET_LIMIT);
      cover (valid && cause == PIN_CAUSE_QUOTA);
      cover (valid && cause == PIN_CAUSE_TABLE_FULL);
      cover (valid && cause == PIN_CAUSE_SATURATED);
      cover (valid && cause == PIN_CAUSE_UNPINNED);
      cover (valid && cause == PIN_CAUSE_UNDERFLOW);
      cover (commit && op == PIN_OP_UNPIN && state_write && update_valid);
    end
  end

endmodule
