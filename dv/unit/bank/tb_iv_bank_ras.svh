// -----------------------------------------------------------------------------
// tb_iv_bank_ras.svh : bank bench cases for scrubbing, injection, tag and state errors
// -----------------------------------------------------------------------------

  // RAS tests: error events by code, poison expected per word, reads per line
  bit ras_expected;
  int count_code[32];
  logic [2*WORDS_PER_BEAT-1:0] word_poison[NUM_LINES];
  int reads_of[NUM_LINES];
  int flip_pct;  // single-bit data flips per thousand cycles of random traffic
  int count_flips;
  int count_flip_corrected;

  // Written from the interface specification, sections 13.1 to 13.3 and 14.6:
  // which bit each injection flips, the code each error logs, and that a tag
  // error invalidates its way and an uncorrectable state recalls the line.
  localparam int TAG_BITS = LINE_ADDR_W - BANK_BITS - SET_BITS;
  localparam int TAG_ENTRY_W = TAG_BITS + 2;
  localparam int CODE_BITS = iv_pkg::WORD_CODE_W;
  localparam logic [1:0] TARGET_DATA = 2'd0;
  localparam logic [1:0] TARGET_TAG = 2'd1;
  localparam logic [1:0] TARGET_STATE = 2'd2;

  typedef logic [iv_bank_pkg::DCODE_W-1:0] beat_code_t;

  int         count_inject_done;
  int         count_scrub_go;
  int         count_scrub_dropped;
  int         inject_data_addr;
  beat_code_t inject_data_code;  // the beat as it was meant to be written
  int         inject_tag_set;
  int         inject_tag_way;

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_arm_q <= 1'b0;
    end else begin
      if (maint.inject_done) begin
        count_inject_done++;
        inject_arm_q <= 1'b0;
      end
      if (dut.array_write && dut.data_flip != '0) begin
        inject_data_addr = int'(dut.u_data.data_addr);
        inject_data_code = dut.u_data.u_data_ram.wdata ^ dut.data_flip;
      end
      if (dut.tag_we && dut.tag_flip != '0) begin
        inject_tag_set = int'(dut.tag_set);
        inject_tag_way = int'(dut.u_inject.tag_pick);
      end
      if (dut.scrub_go) count_scrub_go++;
      if (dut.scrub_dropped) count_scrub_dropped++;
    end
  end

  function automatic int set_of(int lidx);
    return int'(line_addr[lidx][BANK_BITS+:SET_BITS]);
  endfunction

  function automatic int way_of(int lidx);
    logic [NUM_WAYS*TAG_ENTRY_W-1:0] row;
    logic [TAG_ENTRY_W-1:0] entry;
    row = dut.u_arrays.u_tag_ram.g_array.mem[set_of(lidx)];
    for (int w = 0; w < NUM_WAYS; w++) begin
      entry = row[w*TAG_ENTRY_W+:TAG_ENTRY_W];
      if (entry[TAG_BITS] && entry[TAG_BITS-1:0] == line_addr[lidx][BANK_BITS+SET_BITS+:TAG_BITS])
        return w;
    end
    return -1;
  endfunction

  function automatic int data_index(int lidx, int beat);
    return (set_of(lidx) * NUM_WAYS + way_of(lidx)) * 2 + beat;
  endfunction

  function automatic beat_code_t stored_beat(int lidx, int beat);
    return dut.u_data.u_data_ram.g_array.mem[data_index(lidx, beat)];
  endfunction

  function automatic void clear_counts();
    for (int c = 0; c < 32; c++) count_code[c] = 0;
  endfunction

  task automatic wait_quiet();
    bit quiet;
    for (int t = 0; t < 4000; t++) begin
      @(posedge clk);
      quiet = (req_queue.size() == 0) && (answer_queue.size() == 0);
      for (int p = 0; p < NUM_PORTS; p++) quiet = quiet && (outstanding[p] == 0);
      if (quiet) break;
    end
    check(quiet, "bank did not go quiet");
    repeat (40) @(posedge clk);
  endtask

  // an empty cache, so each set fills its ways in a known order
  task automatic bench_reset();
    wait_quiet();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    pin_reset_model();
    for (int i = 0; i < NUM_LINES; i++) word_poison[i] = '0;
    @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (2) @(posedge clk);
  endtask

  task automatic request(int port, int lidx, iv_opcode_e op);
    send(port, lidx, op);
    wait_idle(port, lidx);
  endtask

  // An L1 owner writes the line and writes it back, so the bank writes both
  // beats from the request data.
  task automatic write_back(int port, int lidx);
    l1_data[port][lidx]    = random_line();
    ref_data[lidx]         = l1_data[port][lidx];
    wb_copy[port][lidx]    = l1_data[port][lidx];
    wb_pending[port][lidx] = 1'b1;
    l1_state[port][lidx]   = MESI_I;
    request(port, lidx, OP_WRITE_BACK);
  endtask

  task automatic arm(logic [1:0] target, bit double_flip);
    @(posedge clk);
    inject_target_q <= target;
    inject_double_q <= double_flip;
    inject_arm_q    <= 1'b1;
    @(posedge clk);
  endtask

  task automatic expect_one_done(int done_seen, string what);
    for (int t = 0; t < 400 && count_inject_done == done_seen; t++) @(posedge clk);
    repeat (20) @(posedge clk);
    check(count_inject_done == done_seen + 1, $sformatf("%s: %0d injections reported, expected 1",
                                                     what, count_inject_done - done_seen));
    check(!inject_arm_q, $sformatf("%s: still armed after done", what));
  endtask

  // The holders of a line whose tag was lost are no longer known to the
  // bank. Software learns of it from the uncorrectable event and drops them.
  function automatic void forget_copies(int lidx);
    for (int p = 0; p < NUM_PORTS; p++) l1_state[p][lidx] = MESI_I;
  endfunction

  // A tag error on a held or dirty line loses the line's coherent value, and
  // memory holds whatever was last written back. The line's reference is
  // taken from memory at its next fetch, and every other line keeps its check.
  function automatic void lose_line(int lidx);
    forget_copies(lidx);
    ref_lost[lidx] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Data array: a write-back's first beat is corrupted, then read
  // ---------------------------------------------------------------------------
  task automatic inject_data_test(bit double_flip);
    int         x;
    int         done_seen;
    int         scrubs;
    beat_code_t flip;
    beat_code_t beat1;
    bench_reset();
    x = 8;
    request(0, x, OP_READ_UNIQUE);
    done_seen = count_inject_done;
    arm(TARGET_DATA, double_flip);
    write_back(0, x);
    expect_one_done(done_seen, "data injection");

    // bit 0 of the first code word, and bit 1 for a double flip
    flip    = '0;
    flip[0] = 1'b1;
    flip[1] = double_flip;
    check(inject_data_addr == data_index(x, 0), "data injection missed the write-back's first beat");
    check(stored_beat(x, 0) == (inject_data_code ^ flip), "data array holds no injected flip");

    ras_expected = 1'b1;
    clear_counts();
    scrubs = count_scrub_go;
    if (!double_flip) begin
      // corrected on read, logged once, and rewritten in place by the scrub
      request(1, x, OP_READ_SHARED);
      repeat (60) @(posedge clk);
      check(count_code[ERR_DATA_CORRECTED] == 1, $sformatf(
            "corrected data logged %0d times", count_code[ERR_DATA_CORRECTED]));
      check(count_scrub_go == scrubs + 1, "corrected line not scrubbed once");
      check(stored_beat(x, 0) == inject_data_code, "scrub did not store the corrected code");
      request(2, x, OP_READ_SHARED);
      repeat (60) @(posedge clk);
      check(count_code[ERR_DATA_CORRECTED] == 1, "scrubbed line corrected again");
    end else begin
      // poisoned in its word only, logged, and not scrubbed
      word_poison[x] = 8'b0000_0001;
      request(1, x, OP_READ_SHARED);
      repeat (60) @(posedge clk);
      check(count_code[ERR_DATA_UNCORR] == 1, $sformatf(
            "uncorrectable data logged %0d times", count_code[ERR_DATA_UNCORR]));
      check(count_scrub_go == scrubs, "uncorrectable line alone was scrubbed");

      // A single-bit error in the other beat is logged for that beat and
      // scrubbed, and the poison stays.
      beat1 = stored_beat(x, 1);
      dut.u_data.u_data_ram.g_array.mem[data_index(x, 1)][CODE_BITS+5] ^= 1'b1;
      request(2, x, OP_READ_SHARED);
      repeat (60) @(posedge clk);
      check(count_code[ERR_DATA_UNCORR] == 2 && count_code[ERR_DATA_CORRECTED] == 1,
            "poisoned line with a corrected word not logged per beat");
      check(count_scrub_go == scrubs + 1, "corrected word next to poison not scrubbed");
      check(stored_beat(x, 1) == beat1, "scrub did not restore the corrected word");
      request(3, x, OP_READ_SHARED);
      repeat (60) @(posedge clk);
      check(count_code[ERR_DATA_UNCORR] == 3 && count_code[ERR_DATA_CORRECTED] == 1,
            "scrub changed the poisoned word or left the corrected one");
    end
    for (int c = 0; c < 32; c++) begin
      if (c != ERR_DATA_CORRECTED && c != ERR_DATA_UNCORR) begin
        check(count_code[c] == 0, $sformatf("data injection logged code %0d", c));
      end
    end
    ras_expected = 1'b0;
    $display("tb_iv_bank: data injection, double %0d, scrubs %0d", double_flip,
             count_scrub_go - scrubs);
  endtask

  // ---------------------------------------------------------------------------
  // Scrub queue: more corrected lines than the queue holds
  // ---------------------------------------------------------------------------
  // Scrub steps are held back while the reads run, so the queue fills in a
  // known way: four lines queued, four dropped, and a second read of a queued
  // line not queued again.
  task automatic scrub_full_test();
    localparam int LINES = 8;
    int         lidx    [LINES];
    beat_code_t good    [LINES];
    int         scrubs;
    int         dropped;
    int         restored;
    int         again;
    bench_reset();
    for (int k = 0; k < LINES; k++) begin
      lidx[k] = 1 + 4 * k;
      request(0, lidx[k], OP_READ_SHARED);
      l1_state[0][lidx[k]] = MESI_I;
      request(0, lidx[k], OP_EVICT);
    end
    wait_quiet();
    for (int k = 0; k < LINES; k++) begin
      good[k] = stored_beat(lidx[k], 1);
      dut.u_data.u_data_ram.g_array.mem[data_index(lidx[k], 1)][2*CODE_BITS+7] ^= 1'b1;
    end

    ras_expected = 1'b1;
    clear_counts();
    scrubs  = count_scrub_go;
    dropped = count_scrub_dropped;
    force dut.u_scrub.step_valid = 1'b0;
    for (int k = 0; k < LINES; k++) send(k % NUM_PORTS, lidx[k], OP_READ_SHARED);
    wait_quiet();
    check(count_code[ERR_DATA_CORRECTED] == LINES, "dropped scrub not logged");
    check($countones(dut.u_scrub.slot_valid) == 4, "scrub queue does not hold four lines");
    check(count_scrub_dropped - dropped == LINES - 4, "full scrub queue did not drop the rest");
    again = -1;
    for (int k = 0; k < LINES; k++) begin
      if (dut.u_scrub.slot_valid[0] && dut.u_scrub.slot_line[0] == line_addr[lidx[k]]) again = k;
    end
    check(again >= 0, "first queue slot holds no line under test");
    if (again >= 0) request(1, lidx[again], OP_READ_SHARED);
    repeat (10) @(posedge clk);
    check(count_scrub_dropped - dropped == LINES - 4, "queued line dropped when read again");
    check($countones(dut.u_scrub.slot_valid) == 4, "queued line queued twice");
    release dut.u_scrub.step_valid;

    repeat (200) @(posedge clk);
    restored = 0;
    for (int k = 0; k < LINES; k++) restored += (stored_beat(lidx[k], 1) == good[k]);
    $display("tb_iv_bank: scrub queue, %0d corrected, %0d scrubbed, %0d dropped",
             count_code[ERR_DATA_CORRECTED], count_scrub_go - scrubs,
             count_scrub_dropped - dropped);
    check(count_scrub_go - scrubs == 4, "queued lines not scrubbed");
    check(restored == 4, "scrubbed lines not restored");

    // the next corrected read queues a dropped line again
    for (int k = 0; k < LINES; k++) begin
      if (stored_beat(lidx[k], 1) != good[k]) begin
        request(k % NUM_PORTS, lidx[k], OP_READ_SHARED);
        repeat (40) @(posedge clk);
      end
    end
    for (int k = 0; k < LINES; k++) begin
      check(stored_beat(lidx[k], 1) == good[k], $sformatf("line %0d never scrubbed", lidx[k]));
    end
    check(count_code[ERR_DATA_CORRECTED] == 2 * LINES + 1 - 4, "re-read of a dropped line not logged");
    for (int c = 0; c < 32; c++) begin
      if (c != ERR_DATA_CORRECTED) check(count_code[c] == 0, $sformatf("scrub logged code %0d", c));
    end
    ras_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Tag errors on lines in each state (design review DR-7)
  // ---------------------------------------------------------------------------
  // After a reset the set holds line A alone. The fill of B rewrites the tag
  // row, and the flip lands in A, the only other valid way.
  localparam int HELD_NONE = 0;
  localparam int HELD_E = 1;
  localparam int HELD_M = 2;
  localparam int HELD_S = 3;
  localparam int HELD_DIRTY = 4;

  task automatic tag_case(int held, bit double_flip);
    int a;
    int b;
    int way_a;
    int done_seen;
    int reads_before;
    int expected;
    bench_reset();
    a = held % 4;
    b = a + 4;
    unique case (held)
      HELD_NONE: begin
        request(0, a, OP_READ_SHARED);
        l1_state[0][a] = MESI_I;
        request(0, a, OP_EVICT);
      end
      HELD_E: request(0, a, OP_READ_UNIQUE);
      HELD_M: begin
        request(0, a, OP_READ_UNIQUE);
        l1_state[0][a] = MESI_M;
        l1_data[0][a]  = random_line();
        ref_data[a]    = l1_data[0][a];
      end
      HELD_S: begin
        request(0, a, OP_READ_SHARED);
        request(1, a, OP_READ_SHARED);
      end
      default: begin
        request(0, a, OP_READ_UNIQUE);
        write_back(0, a);
      end
    endcase
    wait_quiet();
    way_a = way_of(a);

    ras_expected = 1'b1;
    clear_counts();
    done_seen = count_inject_done;
    arm(TARGET_TAG, double_flip);
    request(2, b, OP_READ_SHARED);
    expect_one_done(done_seen, "tag injection");
    repeat (40) @(posedge clk);
    check(inject_tag_set == set_of(a) && inject_tag_way == way_a,
          "tag injection did not flip the other valid way");

    expected = (held == HELD_NONE) ? ERR_TAG_PARITY : ERR_TAG_UNCORR;
    check(count_code[expected] >= 1, $sformatf("tag error on case %0d not logged as %0d", held,
                                               expected));
    check(count_code[ERR_TAG_PARITY] + count_code[ERR_TAG_UNCORR] == count_code[expected],
          $sformatf("tag error on case %0d logged with the other code", held));
    if (held == HELD_NONE) forget_copies(a);
    else lose_line(a);

    // the way was invalidated, so A is fetched again and the error is gone
    reads_before = reads_of[a];
    done_seen = count_code[expected];
    request(3, a, OP_READ_SHARED);
    repeat (40) @(posedge clk);
    check(reads_of[a] == reads_before + 1, "line with a tag error was not fetched again");
    check(count_code[expected] == done_seen, "tag error seen again after the fix");
    for (int c = 0; c < 32; c++) begin
      if (c != ERR_TAG_PARITY && c != ERR_TAG_UNCORR) begin
        check(count_code[c] == 0, $sformatf("tag injection logged code %0d", c));
      end
    end
    ras_expected = 1'b0;
    $display("tb_iv_bank: tag error, case %0d, code %0d logged %0d times", held, expected,
             count_code[expected]);
  endtask

  // ---------------------------------------------------------------------------
  // State errors by injection (design review DR-7)
  // ---------------------------------------------------------------------------
  // Port 0 holds A in E. Port 1's read rewrites A's state with the flip, and
  // port 2's request then meets it.
  task automatic state_case(bit double_flip);
    int a;
    int done_seen;
    bench_reset();
    a = 2;
    request(0, a, OP_READ_SHARED);
    ras_expected = 1'b1;
    clear_counts();
    done_seen = count_inject_done;
    arm(TARGET_STATE, double_flip);
    request(1, a, OP_READ_SHARED);
    expect_one_done(done_seen, "state injection");
    check(count_code[ERR_STATE_CORRECTED] == 0 && count_code[ERR_STATE_UNCORR] == 0,
          "state error seen before the next lookup");

    if (!double_flip) begin
      // corrected, the holders kept, and written back by the next grant
      request(2, a, OP_READ_SHARED);
      repeat (40) @(posedge clk);
      check(count_code[ERR_STATE_CORRECTED] == 1, $sformatf(
            "corrected state logged %0d times", count_code[ERR_STATE_CORRECTED]));
      check(l1_state[0][a] == MESI_S && l1_state[1][a] == MESI_S,
            "corrected state lost a holder");
      request(3, a, OP_READ_SHARED);
      repeat (40) @(posedge clk);
      check(count_code[ERR_STATE_CORRECTED] == 1, "corrected state not written back");
    end else begin
      // recalled from every port done_seen the request is served, and dirty
      request(2, a, OP_READ_UNIQUE);
      repeat (40) @(posedge clk);
      check(count_code[ERR_STATE_UNCORR] >= 1, "uncorrectable state not logged");
      check(l1_state[0][a] == MESI_I && l1_state[1][a] == MESI_I, "shared copies not recalled");
      check(l1_state[2][a] == MESI_E, "request after the recall not granted E");
    end
    for (int c = 0; c < 32; c++) begin
      if (c != ERR_STATE_CORRECTED && c != ERR_STATE_UNCORR) begin
        check(count_code[c] == 0, $sformatf("state injection logged code %0d", c));
      end
    end
    ras_expected = 1'b0;
  endtask

  // A flipped check bit of a held line's state is repaired by the first
  // lookup that finds it, which logs it once although the request that
  // finds it passes twice (a Downgrade comes between).
  task automatic state_check_bit_case();
    int a;
    bench_reset();
    a = 1;
    request(0, a, OP_READ_SHARED);
    wait_quiet();
    ras_expected = 1'b1;
    clear_counts();
    dut.u_arrays.u_state_ram.g_array.mem[set_of(a)][way_of(a)*STATE_CODE_W+STATE_W+1] ^= 1'b1;
    request(1, a, OP_READ_SHARED);
    repeat (40) @(posedge clk);
    check(count_code[ERR_STATE_CORRECTED] == 1, $sformatf(
          "state check bit error logged %0d times", count_code[ERR_STATE_CORRECTED]));
    request(2, a, OP_READ_SHARED);
    repeat (40) @(posedge clk);
    check(count_code[ERR_STATE_CORRECTED] == 1, "state check bit error not repaired");
    for (int c = 0; c < 32; c++) begin
      if (c != ERR_STATE_CORRECTED) check(count_code[c] == 0, $sformatf(
            "state check bit error logged code %0d", c));
    end
    ras_expected = 1'b0;
  endtask

  task automatic ras_tests();
    inject_data_test(1'b0);
    inject_data_test(1'b1);
    scrub_full_test();
    tag_case(HELD_NONE, 1'b0);
    tag_case(HELD_E, 1'b1);
    tag_case(HELD_M, 1'b0);
    tag_case(HELD_S, 1'b0);
    tag_case(HELD_DIRTY, 1'b0);
    state_case(1'b0);
    state_case(1'b1);
    state_check_bit_case();

    // an M holder's data survives an uncorrectable state
    bench_reset();
    request(0, 3, OP_READ_UNIQUE);
    l1_state[0][3] = MESI_M;
    l1_data[0][3]  = random_line();
    ref_data[3]    = l1_data[0][3];
    wait_quiet();
    count_state_uncorr = 0;
    state_error(0, 1, 3, way_of(3));
    bench_reset();
  endtask

  function automatic void ras_init();
    ras_expected         = 1'b0;
    inject_arm_q         = 1'b0;
    inject_target_q      = '0;
    inject_double_q      = 1'b0;
    count_inject_done    = 0;
    count_scrub_go       = 0;
    count_scrub_dropped  = 0;
    count_flips          = 0;
    count_flip_corrected = 0;
    if (!$value$plusargs("FLIP=%d", flip_pct)) flip_pct = 0;
    for (int i = 0; i < NUM_LINES; i++) begin
      word_poison[i] = '0;
      reads_of[i]    = 0;
    end
  endfunction

  function automatic void ras_report();
    if (flip_pct > 0) begin
      $display("tb_iv_bank: %0d bits flipped, %0d corrected reads, %0d scrubs, %0d dropped",
               count_flips, count_flip_corrected, count_scrub_go, count_scrub_dropped);
      check(count_flip_corrected != 0 && count_scrub_go != 0, "flipped bits never scrubbed");
    end
  endfunction

  // ===========================================================================
  // Single-bit flips under random traffic
  // ===========================================================================
  // Resident lines take single-bit data errors while requests run, so scrubs
  // meet writes and locks on their lines. The same bit always flips, so a
  // word never holds two errors, and poisoned lines are left alone.
  always @(negedge clk) begin
    if (rst_n && stim_on && flip_pct > 0 && ($urandom % 1000) < flip_pct) begin
      int lidx;
      lidx = $urandom % NUM_LINES;
      if (way_of(lidx) >= 0 && !poison_known(lidx)) begin
        dut.u_data.u_data_ram.g_array.mem[data_index(lidx, $urandom % 2)][0] ^= 1'b1;
        count_flips++;
      end
    end
  end
