// -----------------------------------------------------------------------------
// tb_iv_bank_pin_probe.svh : Probe past a pin request waiting for its turn
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Probe behind a pin waiter
  // ===========================================================================
  // Port 2 sends a PIN that misses while memory reads are held, so it keeps
  // the bank's pin turn. Port 1 then pins the chain's second bucket and waits
  // for its turn. Port 0 probes a key of that bucket and adds to it one cycle
  // later. By the interface specification, sections 7.2 and 10.1, the Probe
  // takes effect before the update, whatever the PIN waits for. A ReadShared
  // of the bucket between them changes nothing, and an atomic on the bucket's
  // version word between them must be seen by the Probe.
  typedef enum int {
    PROBE_TURN_DIRECT,  // PIN, Probe, UpsertAdd
    PROBE_TURN_READ,    // PIN, ReadShared, Probe, UpsertAdd
    PROBE_TURN_ATOMIC,  // PIN, Atomic, Probe, UpsertAdd
    PROBE_TURN_FLAG,    // flagged ReadShared, Atomic, Probe
    PROBE_TURN_GAP      // flagged ReadShared, Atomic, Probe, UpsertAdd
  } probe_turn_case_e;

  localparam int PROBE_TURN_WAIT = 150;

  int probe_turn_miss;
  bit probe_turn_read_seen;

  always @(posedge clk) begin
    if (rst_n && mem.rd_valid && probe_turn_miss >= 0 &&
        mem.rd_req.line == line_addr[probe_turn_miss]) begin
      probe_turn_read_seen = 1'b1;
    end
  end

  // a key that the reference finds in the given bucket of the chain
  task automatic probe_turn_key(int head, int bucket, output logic [127:0] key, output bit found);
    line_data_t  b;
    iv_result_e  result;
    logic [95:0] payload;
    bit          corrupt;
    found = 1'b0;
    key   = '0;
    b     = line_view(bucket);
    for (int i = 0; i < 3 && !found; i++) begin
      if (b[96+i]) begin
        ref_hit_line = -1;
        ref_probe(head, 128'(b[(16+16*i)*8+:64]), 1'b0, 4, result, payload, corrupt);
        if (result == RES_HIT && ref_hit_line == bucket) begin
          key   = 128'(b[(16+16*i)*8+:64]);
          found = 1'b1;
        end
      end
    end
  endtask

  // A PIN from port 2 that is still waiting for its read after 40 cycles.
  task automatic probe_turn_hold(int head, int bucket, output bit held);
    held = 1'b0;
    for (int l = 0; l < NUM_LINES && !held; l++) begin
      bit idle;
      idle = (l != head) && (l != bucket) && !hash_line(l) && pin_count[l] == 0 &&
          atomic_pending[l] == 0;
      for (int p = 0; p < NUM_PORTS; p++) idle = idle && (l1_state[p][l] == MESI_I);
      if (!idle) continue;
      probe_turn_miss      = l;
      probe_turn_read_seen = 1'b0;
      send(2, l, OP_PIN);
      for (int t = 0; t < 40; t++) @(posedge clk);
      held = probe_turn_read_seen && l1_busy[2][l];
      if (!held) begin
        pin_wait(2, l);
        if (pin_count[l] > 0) begin
          send(2, l, OP_UNPIN);
          pin_wait(2, l);
        end
      end
    end
  endtask

  task automatic pin_probe_case(probe_turn_case_e kind, int bucket, logic [127:0] key);
    bit         held;
    int         word;
    line_data_t image;

    // The gap case adds to the payload of another slot, which neither the
    // Probe nor the update reads, so only their own order shows.
    word  = 1;
    image = line_view(bucket);
    if (kind == PROBE_TURN_GAP) word = (image[2*64+:64] == key[63:0]) ? 5 : 3;

    rd_hold = 1'b1;
    probe_turn_hold(HEAD, bucket, held);
    check(held, $sformatf("pin probe case %0d: no PIN kept the turn with a fill", kind));
    if (held) begin
      @(negedge clk);
      if (kind == PROBE_TURN_FLAG || kind == PROBE_TURN_GAP) send(1, bucket, OP_READ_SHARED, 1'b1);
      else send(1, bucket, OP_PIN);
      if (kind == PROBE_TURN_READ) send(3, bucket, OP_READ_SHARED);
      if (kind == PROBE_TURN_ATOMIC || kind == PROBE_TURN_FLAG || kind == PROBE_TURN_GAP) begin
        atomic(3, bucket, word, AOP_ADD, 64'd1, '0);
      end
      probe(0, HEAD, key, 1'b0, 4);
      // In the gap case the Probe waits on the bucket behind the atomic, which
      // waits for the flagged read, and the update follows the Probe from the
      // same port. Every answer is checked against acceptance order.
      if (kind != PROBE_TURN_FLAG) hash_update(0, OP_UPSERT_ADD, HEAD, key, 1'b0, 4, 64'd1);
      for (int t = 0; t < PROBE_TURN_WAIT; t++) @(posedge clk);
      check(l1_busy[1][bucket], $sformatf(
            "pin probe case %0d: the PIN of the second bucket did not wait its turn", kind));
      check(l1_busy[2][probe_turn_miss], $sformatf(
            "pin probe case %0d: the PIN that misses was answered early", kind));
    end
    rd_hold = 1'b0;
    wait_all();
    for (int p = 1; p < NUM_PORTS; p += 2) begin
      if (l1_state[p][bucket] != MESI_I) begin
        l1_state[p][bucket] = MESI_I;
        send(p, bucket, OP_EVICT);
        pin_wait(p, bucket);
      end
    end
    probe_turn_miss = -1;
  endtask

  // Hand-back with no waiter: every entry but one holds a fill whose read is
  // held, and port 3 owns the second bucket. The update takes the last entry
  // at the head, so the Probe parks at the second bucket for an entry to
  // recall it, and the walk must recall the bucket and let the Probe read it
  // first (interface specification, section 8.7).
  //
  // Resident lines hit and take no entry, and the hot sets have too few ways
  // for the fills of a large table, so the case borrows the lines above the
  // chain. They are cleaned and invalidated, moved to tags above every line
  // under test in the other sets, and moved back after a second sweep. Memory
  // and the models are indexed by line number, so only the addresses change.
  // The last borrowed line takes no fill and bounds the second sweep.
  task automatic pin_probe_hand_back(int bucket, logic [127:0] key);
    logic [LINE_ADDR_W-1:0] home[NUM_LINES];
    int                     held[$];
    int                     first;
    int                     last;

    send(3, bucket, OP_READ_UNIQUE);
    pin_wait(3, bucket);
    check(l1_state[3][bucket] == MESI_E || l1_state[3][bucket] == MESI_M,
          "hand-back case: the second bucket is not owned by port 3");

    // borrowed lines
    wait_all();
    first = (HEAD > bucket ? HEAD : bucket) + 1;
    for (int l = first; l < NUM_LINES; l++) if (pin_count[l] != 0) first = l + 1;
    last = NUM_LINES - 2;
    check(last - first >= NUM_MSHRS - 1, $sformatf(
          "hand-back case: %0d lines to borrow for %0d fills", last - first, NUM_MSHRS - 1));
    run_sweep(3, first, NUM_LINES - 1, -1, -1);
    for (int l = first; l <= last; l++) begin
      int set;
      set          = hot_sets + l % (NUM_SETS - hot_sets);
      home[l]      = line_addr[l];
      line_addr[l] = LINE_ADDR_W'({NUM_LINES + 1 + l, SET_BITS'(set), BANK_BITS'(BANK_INDEX)});
    end

    // fills held in all entries but one
    rd_hold = 1'b1;
    for (int l = first; l < last && held.size() < NUM_MSHRS - 1; l++) begin
      bit idle;
      idle = !hash_line(l) && pin_count[l] == 0 && atomic_pending[l] == 0;
      for (int p = 0; p < NUM_PORTS; p++) idle = idle && (l1_state[p][l] == MESI_I);
      if (!idle) continue;
      probe_turn_miss      = l;
      probe_turn_read_seen = 1'b0;
      send(2, l, OP_READ_SHARED);
      for (int t = 0; t < 60 && l1_busy[2][l]; t++) @(posedge clk);
      if (l1_busy[2][l]) held.push_back(l);
    end
    probe_turn_miss = -1;
    check(held.size() == NUM_MSHRS - 1 && $countones(dut.u_mshr.valid) == NUM_MSHRS - 1,
          $sformatf("hand-back case: %0d fills held in %0d entries, expected %0d", held.size(),
                    $countones(dut.u_mshr.valid), NUM_MSHRS - 1));
    $display("tb_iv_bank: hand-back case, %0d of %0d entries hold fills", held.size(), NUM_MSHRS);

    // update and Probe
    if (held.size() == NUM_MSHRS - 1) begin
      @(negedge clk);
      probe(0, HEAD, key, 1'b0, 4);
      hash_update(0, OP_UPSERT_ADD, HEAD, key, 1'b0, 4, 64'd1);
      for (int t = 0; t < PROBE_TURN_WAIT; t++) @(posedge clk);
      check(l1_busy[2][held[0]], "hand-back case: a held fill was answered early");
    end
    rd_hold = 1'b0;
    wait_all();

    for (int p = 2; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (l1_state[p][l] != MESI_I && (l == bucket || p == 2)) begin
          l1_state[p][l] = MESI_I;
          send(p, l, OP_EVICT);
          pin_wait(p, l);
        end
      end
    end

    // borrowed lines back home
    wait_all();
    run_sweep(3, first, last, -1, -1);
    for (int l = first; l <= last; l++) line_addr[l] = home[l];
  endtask

  task automatic pin_probe_tests();
    logic [127:0] key;
    bit           found;
    int           bucket;

    probe_turn_miss = -1;
    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(1000);
    unpin_all();
    bucket = line_index(bucket_next(line_view(HEAD))[39:6]);
    check(bucket >= 0, "pin probe case: the chain has no second bucket under test");
    if (bucket < 0) return;
    probe_turn_key(HEAD, bucket, key, found);
    check(found, $sformatf("pin probe case: no key of the chain found in line %0d", bucket));
    if (!found) return;

    // both buckets resident and kept there by port 3
    send(3, HEAD, OP_PIN);
    pin_wait(3, HEAD);
    send(3, bucket, OP_PIN);
    pin_wait(3, bucket);
    check(pin_count[HEAD] == 1 && pin_count[bucket] == 1, "pin probe case: chain not pinned");

    pin_probe_case(PROBE_TURN_DIRECT, bucket, key);
    pin_probe_case(PROBE_TURN_READ, bucket, key);
    pin_probe_case(PROBE_TURN_ATOMIC, bucket, key);
    pin_probe_case(PROBE_TURN_FLAG, bucket, key);
    if ($test$plusargs("PIN_GAP")) pin_probe_case(PROBE_TURN_GAP, bucket, key);
    pin_probe_hand_back(bucket, key);
    unpin_all();
    repeat (20) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(3);
    $display("tb_iv_bank: pin probe cases done, key %0h in line %0d", key[63:0], bucket);
  endtask
