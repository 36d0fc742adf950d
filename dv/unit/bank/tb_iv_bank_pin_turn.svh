// -----------------------------------------------------------------------------
// tb_iv_bank_pin_turn.svh : pin requests of one engine in acceptance order
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Pin turns
  // ===========================================================================
  // Port 0 holds no reference and may take one. It sends an older pin request
  // that misses and a younger one that hits, one cycle apart. By the interface
  // specification, section 7.2, the older request is decided first whatever
  // it waits for, and the expected outcome follows from that order alone.
  typedef enum int {
    TURN_PIN_PIN,    // PIN miss, then PIN hit: the hit is refused
    TURN_PIN_UNPIN,  // PIN miss, then UNPIN hit: the UNPIN finds the new reference
    TURN_FLAG_PIN    // flagged ReadShared miss, then PIN hit: the hit is refused
  } turn_case_e;

  int cov_turn_cases;

  // One attempt on a line never fetched so far. Some such lines were cached
  // without a fetch by earlier tests, so the attempt reports whether the
  // older request really missed.
  task automatic pin_turn_try(turn_case_e kind, int miss, int hit, output bit missed);
    int before_fetch;
    int before_miss;
    int before_hit;

    unpin_all();
    send(1, hit, OP_PIN);
    pin_wait(1, hit);
    check(pin_count[hit] == 1 && engine_pins[0] == 0, $sformatf(
          "pin turn case %0d: set-up pinned %0d, port 0 holds %0d", kind, pin_count[hit],
          engine_pins[0]));
    quota[0]     = PIN_COUNT_W'(1);
    before_fetch = fetched[miss];
    before_miss  = pin_count[miss];
    before_hit   = pin_count[hit];

    @(negedge clk);
    if (kind == TURN_FLAG_PIN) send(0, miss, OP_READ_SHARED, 1'b1);
    else send(0, miss, OP_PIN);
    send(0, hit, (kind == TURN_PIN_UNPIN) ? OP_UNPIN : OP_PIN);
    wait_all();
    missed = (fetched[miss] != before_fetch);

    check(pin_count[miss] == before_miss + 1, $sformatf(
          "pin turn case %0d: older request to line %0d pinned %0d times, expected 1", kind, miss,
          pin_count[miss] - before_miss));
    if (kind == TURN_PIN_UNPIN) begin
      check(pin_count[hit] == before_hit - 1 && engine_pins[0] == 0, $sformatf(
            "pin turn case %0d: UNPIN left count %0d and engine count %0d, expected %0d and 0",
            kind, pin_count[hit], engine_pins[0], before_hit - 1));
    end else begin
      check(pin_count[hit] == before_hit && engine_pins[0] == 1, $sformatf(
            "pin turn case %0d: younger PIN left count %0d and engine count %0d, expected %0d and 1",
            kind, pin_count[hit], engine_pins[0], before_hit));
    end
    if (kind == TURN_FLAG_PIN && l1_state[0][miss] != MESI_I) begin
      l1_state[0][miss] = MESI_I;
      send(0, miss, OP_EVICT);
      pin_wait(0, miss);
    end
  endtask

  task automatic pin_turn_case(turn_case_e kind, int set);
    int hit;
    bit missed;

    hit    = -1;
    missed = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (hit < 0 && line_set(l) == set && fetched[l] != 0 && atomic_pending[l] == 0 &&
          !hash_line(l)) begin
        hit = l;
      end
    end
    for (int l = 0; l < NUM_LINES && !missed && hit >= 0; l++) begin
      if (l != hit && line_set(l) == set && fetched[l] == 0 && atomic_pending[l] == 0 &&
          !hash_line(l)) begin
        pin_turn_try(kind, l, hit, missed);
      end
    end
    check(missed, $sformatf("pin turn case %0d: no line of set %0d missed", kind, set));
    if (missed) cov_turn_cases++;
  endtask

  task automatic pin_turn_tests();
    cov_turn_cases = 0;
    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(1000);
    pin_turn_case(TURN_PIN_PIN, 1 % hot_sets);
    pin_turn_case(TURN_PIN_UNPIN, 2 % hot_sets);
    pin_turn_case(TURN_FLAG_PIN, 3 % hot_sets);
    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(1000);
    unpin_all();
    repeat (20) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(3);
    $display("tb_iv_bank: pin turn cases done, %0d of 3 met a miss", cov_turn_cases);
  endtask
