// -----------------------------------------------------------------------------
// tb_pin.sv : pin table testbench with a reference model
// -----------------------------------------------------------------------------

module tb_pin;
  import iv_pkg::*;
  import iv_pin_pkg::*;

  parameter int BANK_INDEX = 5;
  parameter int NUM_PORTS = 16;
  parameter int NUM_WAYS = 16;
  parameter int RANDOM_OPS = 150000;
  parameter int SEED = 1;

  localparam int NUM_ENTRIES = PIN_ENTRIES;
  localparam int COUNT_MAX = (1 << PIN_COUNT_W) - 1;
  localparam int SET_LIMIT = NUM_WAYS - 2;
  // enough sets to fill the table twice over within the set limit
  localparam int SETS = 2 * ((NUM_ENTRIES + SET_LIMIT - 1) / SET_LIMIT);
  localparam int LINES_PER_SET = 20;
  localparam int LINES = SETS * LINES_PER_SET;
  localparam longint WATCHDOG = 600000;

  typedef struct {
    bit      valid;
    pin_op_e op;
    int      engine;
    int      line;
  } request_t;

  logic clk;
  logic rst_n;
  logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] quota;

  iv_pin_if pin_if ();

  iv_pin #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_WAYS  (NUM_WAYS)
  ) u_pin (
      .clk  (clk),
      .rst_n(rst_n),
      .quota(quota),
      .pin  (pin_if)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  longint cycles;

  initial cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("tb_pin: watchdog, no end after %0d cycles", cycles);
      $display("tb_pin: 0 passed, 1 failed");
      $fatal(1, "tb_pin watchdog");
    end
  end

  // ===========================================================================
  // State rows and reference model
  // ===========================================================================
  // The state rows play the bank: they hold what the unit asked to write and
  // feed it back on the next request. The model keeps the counts as the
  // specification defines them, and every answer is judged against it.
  bit     row_pinned   [LINES];
  int     row_index    [LINES];
  int     ref_count    [LINES];
  int     engine_refs  [NUM_PORTS];
  int     entry_owner  [NUM_ENTRIES];
  int     entries_used;
  int     errors;

  // tallies
  int     cause_seen   [8];
  int     granted_pins;
  int     granted_unpins;
  int     frees;
  int     not_taken;
  int     same_entry_runs;
  int     resets_in_traffic;
  int     first_cycle_ops;
  int     refill_after_full;
  int     saturation_bypass;
  request_t last_taken;
  bit       last_taken_valid;
  bit         want_valid;
  pin_cause_e want_cause;

  function automatic int set_of(int line);
    return line % SETS;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] line_addr(int line);
    return LINE_ADDR_W'(64'h0001_2340_0000 + 64'(line) * 64'd977);
  endfunction

  function automatic int pinned_in_set(int line);
    int count = 0;
    for (int l = set_of(line); l < LINES; l += SETS) count += row_pinned[l];
    return count;
  endfunction

  function automatic void model_reset();
    for (int l = 0; l < LINES; l++) begin
      row_pinned[l] = 0;
      row_index[l]  = 0;
      ref_count[l]  = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) engine_refs[p] = 0;
    for (int e = 0; e < NUM_ENTRIES; e++) entry_owner[e] = -1;
    entries_used     = 0;
    last_taken_valid = 0;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("tb_pin: MISMATCH at cycle %0d: %s", cycles, what);
    // a broken unit floods the log with checker reports, so stop early
    if (errors == 20) $fatal(1, "tb_pin: 0 passed, 1 failed (stopped after %0d mismatches)", errors);
  endfunction

  // Causes that apply to a request, one bit per pin_cause_e value.
  function automatic bit [7:0] causes(request_t r);
    bit [7:0] found = '0;
    bit pinned = ref_count[r.line] != 0;
    if (r.op == PIN_OP_PIN) begin
      if (!pinned && pinned_in_set(r.line) >= SET_LIMIT) found[PIN_CAUSE_SET_LIMIT] = 1;
      if (engine_refs[r.engine] >= int'(quota[r.engine])) found[PIN_CAUSE_QUOTA] = 1;
      if (!pinned && entries_used == NUM_ENTRIES) found[PIN_CAUSE_TABLE_FULL] = 1;
      if (pinned && ref_count[r.line] == COUNT_MAX) found[PIN_CAUSE_SATURATED] = 1;
    end else begin
      if (!pinned) found[PIN_CAUSE_UNPINNED] = 1;
      else if (engine_refs[r.engine] == 0) found[PIN_CAUSE_UNDERFLOW] = 1;
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Answer check and model update, at the edge that ends the request's cycle
  // ---------------------------------------------------------------------------
  function automatic void judge(request_t r);
    bit [7:0]           applicable;
    bit                 expect_grant;
    bit                 pinned;
    bit                 expect_write;
    iv_result_e         expect_result;
    iv_pin_status_e     expect_status;
    int                 index;

    pinned       = ref_count[r.line] != 0;
    applicable   = causes(r);
    expect_grant = (applicable == '0);

    if (want_valid && applicable != (8'd1 << want_cause))
      fail($sformatf("scenario: %s engine %0d line %0d is not refused only for %s (causes %b)",
                     r.op.name(), r.engine, r.line, want_cause.name(), applicable));

    if (row_pinned[r.line] != pinned)
      fail($sformatf("line %0d state row pinned %0d, model count %0d", r.line,
                     row_pinned[r.line], ref_count[r.line]));

    if (pin_if.granted !== expect_grant)
      fail($sformatf("%s engine %0d line %0d: granted %0b, expected %0b (causes %b)",
                     r.op.name(), r.engine, r.line, pin_if.granted, expect_grant, applicable));
    if (!expect_grant && !applicable[pin_if.cause])
      fail($sformatf("%s line %0d: cause %s does not apply (causes %b)", r.op.name(), r.line,
                     pin_if.cause.name(), applicable));
    if (expect_grant && pin_if.cause != PIN_CAUSE_NONE)
      fail($sformatf("granted %s with cause %s", r.op.name(), pin_if.cause.name()));

    if (r.op == PIN_OP_PIN) begin
      expect_result = expect_grant ? RES_OK : RES_PIN_REFUSED;
      expect_status = expect_grant ? PIN_STATUS_PINNED : PIN_STATUS_REFUSED;
      expect_write  = expect_grant && !pinned;
    end else begin
      expect_result = expect_grant ? RES_OK : RES_ERROR;
      expect_status = PIN_STATUS_NONE;
      expect_write  = expect_grant && ref_count[r.line] == 1;
    end
    if (pin_if.result !== expect_result || pin_if.status !== expect_status)
      fail($sformatf("%s line %0d: result %s status %s, expected %s %s", r.op.name(), r.line,
                     pin_if.result.name(), pin_if.status.name(), expect_result.name(),
                     expect_status.name()));
    if (pin_if.state_write !== expect_write)
      fail($sformatf("%s line %0d count %0d: state write %0b, expected %0b", r.op.name(), r.line,
                     ref_count[r.line], pin_if.state_write, expect_write));
    if (expect_write && pin_if.new_pinned !== (r.op == PIN_OP_PIN))
      fail($sformatf("%s line %0d: new pinned bit %0b", r.op.name(), r.line, pin_if.new_pinned));

    // error event of a refused UNPIN
    if (pin_if.err_valid !== (r.op == PIN_OP_UNPIN && !expect_grant))
      fail($sformatf("%s line %0d: error event %0b", r.op.name(), r.line, pin_if.err_valid));
    if (r.op == PIN_OP_UNPIN && !expect_grant) begin
      iv_err_code_e code = applicable[PIN_CAUSE_UNPINNED] ? ERR_UNPIN_UNPINNED :
          ERR_QUOTA_UNDERFLOW;
      if (pin_if.err.code != code || pin_if.err.unit != ERR_UNIT_BANK + 5'(BANK_INDEX) ||
          pin_if.err.addr != {line_addr(r.line), 6'd0} || pin_if.err.info != 16'(r.engine))
        fail($sformatf("UNPIN line %0d: error event code %s unit %0d addr %h info %h",
                       r.line, pin_if.err.code.name(), pin_if.err.unit, pin_if.err.addr,
                       pin_if.err.info));
    end

    if (!r.valid) begin
      not_taken++;
      return;
    end

    // tallies
    if (!expect_grant) cause_seen[pin_if.cause]++;
    if (last_taken_valid && last_taken.line == r.line && pinned) same_entry_runs++;
    last_taken       = r;
    last_taken_valid = 1;

    if (!expect_grant) return;

    // a granted operation
    if (r.op == PIN_OP_PIN) begin
      granted_pins++;
      engine_refs[r.engine]++;
      if (!pinned) begin
        index = int'(pin_if.new_pin_index);
        if (index >= NUM_ENTRIES || entry_owner[index] != -1) begin
          fail($sformatf("PIN line %0d given entry %0d, owned by line %0d", r.line, index,
                         (index < NUM_ENTRIES) ? entry_owner[index] : -2));
        end else begin
          entry_owner[index] = r.line;
        end
        entries_used++;
        row_pinned[r.line] = 1;
        row_index[r.line]  = index;
      end
      ref_count[r.line]++;
    end else begin
      granted_unpins++;
      engine_refs[r.engine]--;
      ref_count[r.line]--;
      if (ref_count[r.line] == 0) begin
        frees++;
        entries_used--;
        entry_owner[row_index[r.line]] = -1;
        row_pinned[r.line] = 0;
        row_index[r.line]  = 0;
      end
    end
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================
  // Each call presents one request for one cycle; calls run back to back.
  task automatic present(request_t r);
    pin_if.valid      <= r.valid;
    pin_if.op         <= r.op;
    pin_if.engine     <= PORT_W'(r.engine);
    pin_if.line       <= line_addr(r.line);
    pin_if.pinned     <= row_pinned[r.line];
    pin_if.pin_index  <= PIN_INDEX_W'(row_index[r.line]);
    pin_if.set_pinned <= WAY_COUNT_W'(pinned_in_set(r.line));
    @(posedge clk);
    if (rst_n === 1'b1) judge(r);
    else model_reset();
  endtask

  task automatic op(pin_op_e kind, int engine, int line);
    request_t r;
    r.valid  = 1;
    r.op     = kind;
    r.engine = engine;
    r.line   = line;
    present(r);
  endtask

  task automatic idle(int count);
    request_t r;
    repeat (count) begin
      r.valid  = 0;
      r.op     = pin_op_e'($urandom_range(0, 1));
      r.engine = $urandom_range(0, NUM_PORTS - 1);
      r.line   = $urandom_range(0, LINES - 1);
      present(r);
    end
  endtask

  // The request must be refused for exactly this cause. The scenario is
  // judged with the quotas in force during its cycle.
  task automatic expect_only(pin_op_e kind, int engine, int line, pin_cause_e cause);
    want_cause = cause;
    want_valid = 1;
    op(kind, engine, line);
    want_valid = 0;
  endtask

  task automatic do_reset(int length);
    rst_n <= 1'b0;
    idle(length);
    rst_n <= 1'b1;
  endtask

  task automatic set_quotas(int value);
    for (int p = 0; p < NUM_PORTS; p++) quota[p] <= PIN_COUNT_W'(value);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  task automatic basics();
    // a quota of zero refuses every pin
    set_quotas(0);
    expect_only(PIN_OP_PIN, 1, 10, PIN_CAUSE_QUOTA);
    set_quotas(100);

    // pin, pin again, unpin twice, then errors
    op(PIN_OP_PIN, 1, 10);
    op(PIN_OP_PIN, 1, 10);
    op(PIN_OP_UNPIN, 1, 10);
    op(PIN_OP_UNPIN, 1, 10);
    expect_only(PIN_OP_UNPIN, 1, 10, PIN_CAUSE_UNPINNED);

    // every PIN and UNPIN is charged to its sender
    op(PIN_OP_PIN, 1, 11);
    expect_only(PIN_OP_UNPIN, 2, 11, PIN_CAUSE_UNDERFLOW);
    op(PIN_OP_PIN, 2, 12);
    op(PIN_OP_UNPIN, 2, 11);
    expect_only(PIN_OP_UNPIN, 2, 12, PIN_CAUSE_UNDERFLOW);
    op(PIN_OP_UNPIN, 1, 12);
    expect_only(PIN_OP_UNPIN, 1, 12, PIN_CAUSE_UNPINNED);

    // quota reached, then freed by an unpin in the next cycle
    quota[3] <= 2;
    op(PIN_OP_PIN, 3, 20);
    op(PIN_OP_PIN, 3, 21);
    expect_only(PIN_OP_PIN, 3, 22, PIN_CAUSE_QUOTA);
    op(PIN_OP_UNPIN, 3, 20);
    op(PIN_OP_PIN, 3, 22);
    expect_only(PIN_OP_PIN, 3, 21, PIN_CAUSE_QUOTA);
    // a quota lowered below the count refuses every pin
    quota[3] <= 1;
    expect_only(PIN_OP_PIN, 3, 21, PIN_CAUSE_QUOTA);
    op(PIN_OP_UNPIN, 3, 21);
    op(PIN_OP_UNPIN, 3, 22);
    quota[3] <= 100;
    idle(3);
  endtask

  task automatic set_limit();
    int base = 7;
    // fill one set to its limit, back to back
    for (int k = 0; k < SET_LIMIT; k++) op(PIN_OP_PIN, k % NUM_PORTS, base + k * SETS);
    expect_only(PIN_OP_PIN, 1, base + SET_LIMIT * SETS, PIN_CAUSE_SET_LIMIT);
    // a line already pinned in the full set gains references
    op(PIN_OP_PIN, 1, base);
    op(PIN_OP_UNPIN, 1, base);
    // an unpin to zero opens the set for the very next pin
    op(PIN_OP_UNPIN, 2, base + 2 * SETS);
    op(PIN_OP_PIN, 1, base + SET_LIMIT * SETS);
    expect_only(PIN_OP_PIN, 1, base + (SET_LIMIT + 1) * SETS, PIN_CAUSE_SET_LIMIT);
    // release the set
    op(PIN_OP_UNPIN, 1, base + SET_LIMIT * SETS);
    for (int k = 0; k < SET_LIMIT; k++) begin
      if (k != 2) op(PIN_OP_UNPIN, k % NUM_PORTS, base + k * SETS);
    end
    idle(2);
  endtask

  task automatic table_full();
    int pinned_lines[$];
    int line;
    set_quotas(COUNT_MAX);
    // 256 lines, at most SET_LIMIT in a set
    line = 0;
    while (entries_used < NUM_ENTRIES) begin
      if (ref_count[line] == 0 && pinned_in_set(line) < SET_LIMIT) begin
        op(PIN_OP_PIN, line % NUM_PORTS, line);
        pinned_lines.push_back(line);
      end
      line++;
    end
    // find an unpinned line whose set has room
    line = 0;
    while (ref_count[line] != 0 || pinned_in_set(line) >= SET_LIMIT) line++;
    expect_only(PIN_OP_PIN, 0, line, PIN_CAUSE_TABLE_FULL);
    // a second reference on a pinned line still works
    op(PIN_OP_PIN, NUM_PORTS - 1, pinned_lines[0]);
    op(PIN_OP_UNPIN, NUM_PORTS - 1, pinned_lines[0]);
    // free one entry and take it in the next cycle, several times
    for (int k = 0; k < 24; k++) begin
      int victim = pinned_lines[$urandom_range(0, pinned_lines.size() - 1)];
      int owner = victim % NUM_PORTS;
      if (ref_count[victim] != 1) continue;
      if (engine_refs[owner] == 0) continue;
      op(PIN_OP_UNPIN, owner, victim);
      op(PIN_OP_PIN, owner, line);
      refill_after_full++;
      expect_only(PIN_OP_PIN, owner, victim, PIN_CAUSE_TABLE_FULL);
      for (int i = 0; i < pinned_lines.size(); i++) if (pinned_lines[i] == victim) pinned_lines[i] = line;
      line = victim;
    end
    // unpin everything, two at a time from the front
    foreach (pinned_lines[i]) begin
      int owner;
      for (owner = 0; owner < NUM_PORTS && engine_refs[owner] == 0; owner++) ;
      if (ref_count[pinned_lines[i]] != 0) op(PIN_OP_UNPIN, owner, pinned_lines[i]);
    end
    if (entries_used != 0) fail("table not empty after the table-full case");
    idle(2);
  endtask

  task automatic saturation();
    int line = 33;
    set_quotas(COUNT_MAX);
    // two engines share the 65535 references, back to back
    for (int k = 0; k < COUNT_MAX; k++) op(PIN_OP_PIN, (k < 40000) ? 0 : 1, line);
    if (ref_count[line] != COUNT_MAX) fail("saturation case did not reach the limit");
    expect_only(PIN_OP_PIN, 2, line, PIN_CAUSE_SATURATED);
    // unpin and pin again in consecutive cycles across the limit
    repeat (4) begin
      op(PIN_OP_UNPIN, 1, line);
      op(PIN_OP_PIN, 2, line);
      expect_only(PIN_OP_PIN, 3, line, PIN_CAUSE_SATURATED);
      saturation_bypass++;
      op(PIN_OP_UNPIN, 2, line);
      op(PIN_OP_PIN, 1, line);
    end
    // a reset drops every reference
    do_reset(3);
    if (ref_count[line] != 0) fail("reset did not clear the model");
    op(PIN_OP_PIN, 0, line);
    first_cycle_ops++;
    op(PIN_OP_UNPIN, 0, line);
    idle(2);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  // Most requests hit a small group of hot lines in three sets, so counts
  // and sets fill, and consecutive requests often meet on one entry.
  // mostly roomy quotas, some tight and some zero
  function automatic int random_quota();
    int pick = $urandom_range(0, 9);
    if (pick == 0) return 0;
    if (pick < 4) return $urandom_range(1, 4);
    return $urandom_range(5, 60);
  endfunction

  task automatic random_traffic(int count);
    request_t r;
    int hot[$];
    for (int k = 0; k < 3 * LINES_PER_SET; k++) hot.push_back((k % 3) + SETS * (k / 3));
    for (int p = 0; p < NUM_PORTS; p++) quota[p] <= PIN_COUNT_W'(random_quota());

    for (int n = 0; n < count; n++) begin
      // quota changes and mid-traffic resets now and then
      if ($urandom_range(0, 999) == 0)
        quota[$urandom_range(0, NUM_PORTS - 1)] <= PIN_COUNT_W'(random_quota());
      if ($urandom_range(0, 4999) == 0) begin
        do_reset($urandom_range(1, 6));
        resets_in_traffic++;
        first_cycle_ops++;
      end

      r.valid  = ($urandom_range(0, 99) < 90);
      r.op     = ($urandom_range(0, 99) < 55) ? PIN_OP_PIN : PIN_OP_UNPIN;
      r.engine = $urandom_range(0, NUM_PORTS - 1);
      if ($urandom_range(0, 9) < 8) r.line = hot[$urandom_range(0, hot.size() - 1)];
      else r.line = $urandom_range(0, LINES - 1);
      // unpins mostly name a pinned line, from an engine holding references
      if (r.op == PIN_OP_UNPIN && $urandom_range(0, 9) < 8) begin
        int start = $urandom_range(0, hot.size() - 1);
        for (int t = 0; t < hot.size(); t++) begin
          int l = hot[(start + t) % hot.size()];
          if (ref_count[l] != 0) begin
            r.line = l;
            break;
          end
        end
        for (int t = 0; t < NUM_PORTS; t++) begin
          int p = (r.engine + t) % NUM_PORTS;
          if (engine_refs[p] != 0) begin
            r.engine = p;
            break;
          end
        end
      end
      // repeat the previous line to run operations back to back on one entry
      if (last_taken_valid && $urandom_range(0, 9) < 3) r.line = last_taken.line;
      present(r);
      if ($urandom_range(0, 19) == 0) idle($urandom_range(1, 3));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    void'($urandom(SEED));
    errors = 0;
    for (int c = 0; c < 8; c++) cause_seen[c] = 0;
    granted_pins = 0;
    granted_unpins = 0;
    frees = 0;
    not_taken = 0;
    same_entry_runs = 0;
    resets_in_traffic = 0;
    first_cycle_ops = 0;
    refill_after_full = 0;
    saturation_bypass = 0;
    want_valid = 0;
    model_reset();
    quota = '0;

    rst_n             = 1'b0;
    pin_if.valid      = 1'b0;
    pin_if.op         = PIN_OP_PIN;
    pin_if.engine     = '0;
    pin_if.line       = '0;
    pin_if.pinned     = 1'b0;
    pin_if.pin_index  = '0;
    pin_if.set_pinned = '0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;

    basics();
    set_limit();
    table_full();
    saturation();
    random_traffic(RANDOM_OPS);

    $display("tb_pin: %0d cycles, %0d pins and %0d unpins granted, %0d entries freed",
             cycles, granted_pins, granted_unpins, frees);
    $display("tb_pin: refused set limit %0d, quota %0d, table full %0d, saturated %0d",
             cause_seen[PIN_CAUSE_SET_LIMIT], cause_seen[PIN_CAUSE_QUOTA],
             cause_seen[PIN_CAUSE_TABLE_FULL], cause_seen[PIN_CAUSE_SATURATED]);
    $display("tb_pin: unpin unpinned %0d, quota underflow %0d, not taken %0d",
             cause_seen[PIN_CAUSE_UNPINNED], cause_seen[PIN_CAUSE_UNDERFLOW], not_taken);
    $display("tb_pin: same-entry runs %0d, resets %0d, refills after full %0d",
             same_entry_runs, resets_in_traffic, refill_after_full);

    for (int c = 1; c <= 6; c++)
      if (cause_seen[c] == 0) fail($sformatf("no refusal for %s", pin_cause_e'(c)));
    if (same_entry_runs < 1000) fail("too few back-to-back operations on one entry");
    if (resets_in_traffic == 0) fail("no reset in mid-traffic");
    if (refill_after_full == 0) fail("no entry taken right after a free in a full table");
    if (saturation_bypass == 0) fail("saturation was not crossed back to back");
    if (frees < 1000 || not_taken < 1000) fail("random traffic too thin");

    if (errors != 0) begin
      $display("tb_pin: 0 passed, 1 failed (%0d mismatches)", errors);
      $fatal(1, "tb_pin mismatches");
    end
    $display("tb_pin: 1 passed, 0 failed");
    $finish;
  end

endmodule
