// -----------------------------------------------------------------------------
// iv_pin.sv : per-bank pin table, reference counts and quotas
// -----------------------------------------------------------------------------

module iv_pin
  import iv_pkg::*;
  import iv_pin_pkg::*;
#(
    parameter int BANK_INDEX  = 0,
    parameter int NUM_PORTS   = 16,
    parameter int NUM_WAYS    = 16,
    parameter int NUM_ENTRIES = PIN_ENTRIES,
    parameter int COUNT_W     = PIN_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // references each engine may hold in this bank
    input logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] quota,

    iv_pin_if.pin pin
);

  localparam int ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int ENGINE_W = $clog2(NUM_PORTS);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [WAY_COUNT_W-1:0] SET_LIMIT = WAY_COUNT_W'(NUM_WAYS - 2);

  // ===========================================================================
  // Request fields
  // ===========================================================================
  // The index and engine fields are wider than a small build needs. The
  // checker requires their upper bits to be zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PIN_INDEX_W-1:0] index_field;
  logic [     PORT_W-1:0] engine_field;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    ENTRY_W-1:0] entry;
  logic [   ENGINE_W-1:0] engine;
  logic                   is_pin;

  assign index_field  = pin.pin_index;
  assign engine_field = pin.engine;
  assign entry        = index_field[ENTRY_W-1:0];
  assign engine       = engine_field[ENGINE_W-1:0];
  assign is_pin       = (pin.op == PIN_OP_PIN);

  // ===========================================================================
  // Update in flight
  // ===========================================================================
  // A taken operation is registered at the end of B3 and applied to both the
  // engine count and the entry count at B4, so the late valid reaches only
  // these registers.
  logic                update_valid;
  pin_update_e         update_kind;
  logic [ ENTRY_W-1:0] update_index;
  logic [ENGINE_W-1:0] update_engine;

  // ===========================================================================
  // Engine counts
  // ===========================================================================
  // The count of the engine in flight is one off at B3. Its three possible
  // comparisons run side by side and the in-flight update picks one.
  logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] engine_count;
  logic [PIN_COUNT_W-1:0] engine_now;
  logic [PIN_COUNT_W-1:0] engine_quota;
  logic                   same_engine;
  logic                   count_at_quota;
  logic                   count_over_quota;
  logic                   count_below_quota;
  logic                   over_quota;
  logic                   engine_empty;

  assign engine_now        = engine_count[engine];
  assign engine_quota      = quota[engine];
  assign same_engine       = update_valid && (update_engine == engine);
  assign count_at_quota    = (engine_now == engine_quota);
  assign count_over_quota  = (engine_now > engine_quota);
  assign count_below_quota = (engine_now + 1'b1 == engine_quota);

  always_comb begin
    over_quota   = count_at_quota || count_over_quota;
    engine_empty = (engine_now == '0);
    if (same_engine && update_kind == PIN_UPD_DEC) begin
      over_quota   = count_over_quota;
      engine_empty = (engine_now == PIN_COUNT_W'(1));
    end else if (same_engine) begin
      over_quota   = count_at_quota || count_over_quota || count_below_quota;
      engine_empty = 1'b0;
    end
  end

  // ===========================================================================
  // Entry state seen at B3
  // ===========================================================================
  // The count itself is read a cycle later. B3 decides from two flags per
  // entry, and the update still in flight from the previous cycle supplies
  // its own flags when it is for the same entry.
  logic [NUM_ENTRIES-1:0] at_max;
  logic [NUM_ENTRIES-1:0] at_one;
  logic                   update_max;
  logic                   update_one;
  logic                   same_entry;
  logic                   saturated;
  logic                   last_reference;

  assign same_entry     = update_valid && (update_index == entry);
  assign saturated      = same_entry ? update_max : at_max[entry];
  assign last_reference = same_entry ? update_one : at_one[entry];

  // ===========================================================================
  // Free entries
  // ===========================================================================
  logic               held_valid;
  logic [ENTRY_W-1:0] held_index;
  logic               take;
  logic               give;

  iv_pin_free #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (take),
      .give      (give),
      .give_index(entry),
      .held_valid(held_valid),
      .held_index(held_index),
      // the bitmap itself is read only by the checker
      /* verilator lint_off PINCONNECTEMPTY */
      .free      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Decision
  // ===========================================================================
  logic       set_full;
  pin_cause_e cause;
  logic       granted;

  assign set_full = (pin.set_pinned >= SET_LIMIT);

  always_comb begin
    cause = PIN_CAUSE_NONE;
    if (is_pin) begin
      if (pin.pinned) begin
        if (saturated) cause = PIN_CAUSE_SATURATED;
        else if (over_quota) cause = PIN_CAUSE_QUOTA;
      end else begin
        if (set_full) cause = PIN_CAUSE_SET_LIMIT;
        else if (!held_valid) cause = PIN_CAUSE_TABLE_FULL;
        else if (over_quota) cause = PIN_CAUSE_QUOTA;
      end
    end else begin
      if (!pin.pinned) cause = PIN_CAUSE_UNPINNED;
      else if (engine_empty) cause = PIN_CAUSE_UNDERFLOW;
    end
  end

  assign granted = (cause == PIN_CAUSE_NONE);

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  always_comb begin
    pin.granted       = granted;
    pin.cause         = cause;
    pin.state_write   = 1'b0;
    pin.new_pinned    = pin.pinned;
    pin.new_pin_index = pin.pin_index;
    if (is_pin) begin
      pin.result = granted ? RES_OK : RES_PIN_REFUSED;
      pin.status = granted ? PIN_STATUS_PINNED : PIN_STATUS_REFUSED;
      if (granted && !pin.pinned) begin
        pin.state_write   = 1'b1;
        pin.new_pinned    = 1'b1;
        pin.new_pin_index = PIN_INDEX_W'(held_index);
      end
    end else begin
      pin.result = granted ? RES_OK : RES_ERROR;
      pin.status = PIN_STATUS_NONE;
      if (granted && last_reference) begin
        pin.state_write   = 1'b1;
        pin.new_pinned    = 1'b0;
        pin.new_pin_index = '0;
      end
    end
  end

  always_comb begin
    pin.err_valid = !is_pin && !granted;
    pin.err       = '0;
    pin.err.unit  = ERR_UNIT_BANK + ERR_UNIT_W'(BANK_INDEX);
    pin.err.code  = (cause == PIN_CAUSE_UNDERFLOW) ? ERR_QUOTA_UNDERFLOW : ERR_UNPIN_UNPINNED;
    pin.err.addr  = {pin.line, LINE_OFF_W'(0)};
    pin.err.info  = ERR_INFO_W'(pin.engine);
  end

  // ===========================================================================
  // Commit at the end of B3
  // ===========================================================================
  logic commit;

  assign commit = pin.valid && granted;
  assign take   = commit && is_pin && !pin.pinned;
  assign give   = commit && !is_pin && last_reference;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= commit;
    end
  end

  always_ff @(posedge clk) begin
    update_kind   <= !is_pin ? PIN_UPD_DEC : (pin.pinned ? PIN_UPD_INC : PIN_UPD_ALLOC);
    update_index  <= (is_pin && !pin.pinned) ? held_index : entry;
    update_engine <= engine;
  end

  // ===========================================================================
  // Engine count write at B4
  // ===========================================================================
  logic [PIN_COUNT_W-1:0] engine_old;
  logic [PIN_COUNT_W-1:0] engine_new;

  assign engine_old = engine_count[update_engine];
  assign engine_new = (update_kind == PIN_UPD_DEC) ? engine_old - 1'b1 : engine_old + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_count <= '0;
    end else if (update_valid) begin
      engine_count[update_engine] <= engine_new;
    end
  end

  // ===========================================================================
  // Count table, read at B3 and written at B4
  // ===========================================================================
  // A free entry's word is never read. Allocation writes 1 without a read,
  // so the table needs no clearing after reset.
  logic [COUNT_W-1:0] read_count;
  logic [COUNT_W-1:0] old_count;
  logic [COUNT_W-1:0] new_count;
  logic               wrote_valid;
  logic [ENTRY_W-1:0] wrote_index;
  logic [COUNT_W-1:0] wrote_count;

  iv_ram_1r1w #(
      .WIDTH(COUNT_W),
      .DEPTH(NUM_ENTRIES)
  ) u_counts (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (commit),
      .raddr(entry),
      .rdata(read_count),
      .we   (update_valid),
      .waddr(update_index),
      .wdata(new_count)
  );

  // The array returns the old word when it is read in the cycle it is
  // written, so the write of the previous update is forwarded.
  assign old_count = (wrote_valid && wrote_index == update_index) ? wrote_count : read_count;

  always_comb begin
    case (update_kind)
      PIN_UPD_INC: new_count = old_count + 1'b1;
      PIN_UPD_DEC: new_count = old_count - 1'b1;
      default:     new_count = COUNT_W'(1);
    endcase
  end

  // flags of the new count, compared on the old one to stay off the adder
  assign update_max = (update_kind == PIN_UPD_INC) && (old_count == COUNT_MAX - 1'b1);
  assign update_one = (update_kind == PIN_UPD_ALLOC) ||
                      ((update_kind == PIN_UPD_DEC) && (old_count == COUNT_W'(2)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrote_valid <= 1'b0;
      at_max      <= '0;
      at_one      <= '0;
    end else begin
      wrote_valid <= update_valid;
      if (update_valid) begin
        at_max[update_index] <= update_max;
        at_one[update_index] <= update_one;
      end
    end
  end

  always_ff @(posedge clk) begin
    wrote_index <= update_index;
    wrote_count <= new_count;
  end

endmodule
