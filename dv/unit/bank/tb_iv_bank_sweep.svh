// -----------------------------------------------------------------------------
// tb_iv_bank_sweep.svh : bank bench cases for clean and invalidate sweeps
// -----------------------------------------------------------------------------

  // Expected outcomes are those of the interface specification, sections 13.4
  // and 13.5, on the coherent line values and memory of the models.
  localparam int SWEEP_TIMEOUT = 20000;

  int         count_pinned_reports;
  int         count_pinned_events;
  bit         pinned_events_expected;
  iv_mesi_e   l1_before    [NUM_PORTS][NUM_LINES];
  line_data_t backing_before[NUM_LINES];

  always @(posedge clk) if (rst_n && maint.pinned_valid) count_pinned_reports++;

  // A range is [lo, hi) modulo 2**34, and a hi below lo runs through the top
  // of the line space and on from line 0.
  function automatic bit in_range(logic [LINE_ADDR_W-1:0] line, logic [LINE_ADDR_W-1:0] lo,
                                  logic [LINE_ADDR_W-1:0] hi);
    return (hi < lo) ? (line >= lo || line < hi) : (line >= lo && line < hi);
  endfunction

  function automatic bit in_sweep(int lidx);
    return in_range(line_addr[lidx], sweep_range_q[0], sweep_range_q[1]) ||
        in_range(line_addr[lidx], sweep_range_q[2], sweep_range_q[3]);
  endfunction

  task automatic run_sweep(int op, int lo0, int hi0, int lo1, int hi1);
    run_sweep_lines(op, line_addr[lo0], line_addr[hi0], (lo1 < 0) ? '0 : line_addr[lo1],
                    (lo1 < 0) ? '0 : line_addr[hi1]);
  endtask

  task automatic run_sweep_lines(int op, logic [LINE_ADDR_W-1:0] lo0, logic [LINE_ADDR_W-1:0] hi0,
                                 logic [LINE_ADDR_W-1:0] lo1, logic [LINE_ADDR_W-1:0] hi1);
    int waited;
    for (int l = 0; l < NUM_LINES; l++) begin
      backing_before[l] = backing[l];
      for (int p = 0; p < NUM_PORTS; p++) l1_before[p][l] = l1_state[p][l];
    end
    @(negedge clk);
    sweep_start_q    = 1'b1;
    sweep_op_q       = 2'(op);
    sweep_range_q[0] = lo0;
    sweep_range_q[1] = hi0;
    sweep_range_q[2] = lo1;
    sweep_range_q[3] = hi1;
    @(negedge clk);
    sweep_start_q = 1'b0;
    repeat (2) @(posedge clk);
    waited = 0;
    while (!maint.sweep_done && waited < SWEEP_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(maint.sweep_done, $sformatf("sweep %0d not done after %0d cycles", op, waited));
    if (!maint.sweep_done) dump_state();
    $display("tb_iv_bank: sweep %0d done after %0d cycles", op, waited);
  endtask

  // every line's outcome against the models, then every line read back
  task automatic check_sweep(int op);
    bit l1_kept;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (ref_poison[l] || backing_poison[l]) continue;
      if (!in_sweep(l)) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          check(l1_state[p][l] == l1_before[p][l], $sformatf(
                "sweep %0d changed port %0d copy of line %0d out of scope", op, p, l));
        end
        check(backing[l] == backing_before[l], $sformatf(
              "sweep %0d wrote line %0d out of scope", op, l));
        continue;
      end
      l1_kept = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (op == 1) l1_kept |= (l1_state[p][l] == MESI_E || l1_state[p][l] == MESI_M);
        else l1_kept |= (l1_state[p][l] != MESI_I);
      end
      check(!l1_kept, $sformatf("sweep %0d left an L1 copy of line %0d", op, l));
      if (op == 2) begin
        check(backing[l] == backing_before[l], $sformatf("invalidate wrote line %0d", l));
        ref_data[l] = backing[l];
      end else begin
        check(backing[l] == ref_data[l], $sformatf("sweep %0d left line %0d unwritten", op, l));
      end
    end
    read_back();
  endtask

  task automatic read_back();
    for (int l = 0; l < NUM_LINES; l++) begin
      if (l1_state[l % NUM_PORTS][l] == MESI_I) send(l % NUM_PORTS, l, OP_READ_SHARED);
      if (l % 8 == 7) wait_all();
    end
    wait_all();
    // every L1 copy is given back, so the next setup starts from no holder
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (l1_state[p][l] == MESI_M) begin
          wb_copy[p][l]    = l1_data[p][l];
          wb_pending[p][l] = 1'b1;
          l1_state[p][l]   = MESI_I;
          send(p, l, OP_WRITE_BACK);
        end else if (l1_state[p][l] != MESI_I) begin
          l1_state[p][l] = MESI_I;
          send(p, l, OP_EVICT);
        end
      end
      if (l % 8 == 7) wait_all();
    end
    wait_all();
  endtask

  // Lines of the scope held Modified, shared, dirty in the bank only and
  // clean, and the same kinds outside it.
  task automatic sweep_setup(int base);
    // Modified in port 0
    send(0, base, OP_READ_UNIQUE);
    wait_all();
    l1_state[0][base] = MESI_M;
    l1_data[0][base]  = random_line();
    ref_data[base]    = l1_data[0][base];
    // shared by ports 1 and 2
    send(1, base + 1, OP_READ_SHARED);
    send(2, base + 1, OP_READ_SHARED);
    // dirty in the bank, no copy
    send(3, base + 2, OP_READ_UNIQUE);
    wait_all();
    l1_data[3][base+2]     = random_line();
    ref_data[base+2]       = l1_data[3][base+2];
    wb_copy[3][base+2]     = l1_data[3][base+2];
    wb_pending[3][base+2]  = 1'b1;
    l1_state[3][base+2]    = MESI_I;
    send(3, base + 2, OP_WRITE_BACK);
    // clean, no copy
    send(1, base + 3, OP_READ_SHARED);
    wait_all();
    l1_state[1][base+3] = MESI_I;
    send(1, base + 3, OP_EVICT);
    // exclusive, unmodified, in port 2
    send(2, base + 4, OP_READ_UNIQUE);
    wait_all();
  endtask

  task automatic sweep_tests();
    int writes_before;
    // each operation on an address range: lines 0 to 4 in scope, 12 to 16
    // outside it
    for (int op = 1; op <= 3; op++) begin
      sweep_setup(0);
      sweep_setup(12);
      run_sweep(op, 0, 5, -1, -1);
      check_sweep(op);
    end

    // both ranges, as for a table, the second one holding lines 20 to 24
    sweep_setup(0);
    sweep_setup(20);
    run_sweep(3, 0, 3, 20, 25);
    check_sweep(3);

    // ranges through the top of the line space: the first from line 20 on to
    // line 3, as for head buckets past the top, then the second from line 12
    // with its end at 0, as for an overflow region that stops at the top
    sweep_setup(0);
    sweep_setup(12);
    sweep_setup(20);
    run_sweep_lines(3, line_addr[20], line_addr[3], '0, '0);
    check_sweep(3);
    sweep_setup(0);
    sweep_setup(12);
    run_sweep_lines(1, '0, '0, line_addr[12], '0);
    check_sweep(1);

    // A clean whose write response is held: the sweep must not finish, and
    // the cleaned line, written again and pushed out of its set, must not
    // reach memory a second time before that response.
    sweep_setup(0);
    wb_hold = 1'b1;
    writes_before = count_writes;
    fork
      run_sweep(1, 0, 5, -1, -1);
      begin
        repeat (400) @(posedge clk);
        check(!maint.sweep_done, "clean finished with its write response held");
        check(count_writes > writes_before, "clean sent no write");
        send(3, 2, OP_READ_UNIQUE);
        wait_all();
        l1_state[3][2] = MESI_M;
        l1_data[3][2]  = random_line();
        ref_data[2]    = l1_data[3][2];
        wb_copy[3][2]     = l1_data[3][2];
        wb_pending[3][2]  = 1'b1;
        l1_state[3][2]    = MESI_I;
        send(3, 2, OP_WRITE_BACK);
        wait_all();
        for (int l = 6; l < NUM_LINES; l += hot_sets) send(l % NUM_PORTS, l, OP_READ_SHARED);
        repeat (300) @(posedge clk);
        check(!maint.sweep_done, "clean finished with its write response held");
        wb_hold = 1'b0;
      end
    join
    wait_all();
    // lines 0, 1, 3 and 4 were not written after the start
    for (int l = 0; l < 5; l++) begin
      if (l != 2) check(backing[l] == ref_data[l], $sformatf("clean left line %0d unwritten", l));
    end
    // the line written again goes out once the first write has completed
    read_back();
    for (int l = 2; l < NUM_LINES; l += hot_sets) send(l % NUM_PORTS, l, OP_READ_SHARED);
    wait_all();
    read_back();
    check(count_pinned_reports == 0, "pinned line reported with no pin in the bank");
    pinned_sweep_tests();
    $display("tb_iv_bank: sweeps done, %0d pinned lines reported, %0d events", count_pinned_reports,
             count_pinned_events);
  endtask

  // Clean sweeps over random ranges while the engines run. A clean changes no
  // value that a port can see, so the models stay exact, and every sweep must
  // finish while traffic goes on.
  int count_traffic_sweeps;
  int count_traffic_pinned;
  bit traffic_sweep_on;

  // A line with a PIN or a flagged read open may already be pinned in the
  // bank, because the pin model is applied at the answer.
  function automatic bit pin_open(int lidx);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (id_used[p][i] && id_line[p][i] == lidx && (id_op[p][i] == OP_PIN || id_flag[p][i]))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Random pins meet the cleans under traffic. Each pinned line met is
  // logged, and it must be in scope and pinned in the model or about to be.
  function automatic bit traffic_pinned_event(iv_err_event_t event_data);
    int lidx;
    if (!traffic_sweep_on) return 1'b0;
    lidx = line_index(event_data.addr[ADDR_W-1:LINE_OFF_W]);
    check(lidx >= 0 && in_sweep(lidx) && (pin_count[lidx] > 0 || pin_open(lidx)), $sformatf(
          "clean under traffic reported line %h as pinned", event_data.addr));
    count_traffic_pinned++;
    return 1'b1;
  endfunction

  task automatic traffic_sweeps(int stop_at);
    int lo;
    int hi;
    int waited;
    traffic_sweep_on = 1'b1;
    while (now + 600 < stop_at) begin
      lo = $urandom % NUM_LINES;
      hi = lo + 1 + $urandom % (NUM_LINES - lo);
      @(negedge clk);
      sweep_start_q    = 1'b1;
      sweep_op_q       = 2'd1;
      sweep_range_q[0] = line_addr[lo];
      sweep_range_q[1] = (hi < NUM_LINES) ? line_addr[hi] : '1;
      sweep_range_q[2] = '0;
      sweep_range_q[3] = '0;
      @(negedge clk);
      sweep_start_q = 1'b0;
      repeat (2) @(posedge clk);
      waited = 0;
      while (!maint.sweep_done && waited < SWEEP_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      check(maint.sweep_done, $sformatf("clean under traffic not done after %0d cycles", waited));
      count_traffic_sweeps++;
      repeat ($urandom % 200) @(posedge clk);
    end
    traffic_sweep_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Pinned lines
  // ---------------------------------------------------------------------------
  // Pins are set in the state array directly, with their check bits, because
  // the pin table is not attached to the bank.
  iv_line_state_t             poke_state;
  logic [STATE_ECC_W-1:0]     poke_check;

  iv_secded_enc #(
      .DATA_W(STATE_W)
  ) u_poke_enc (
      .data (poke_state),
      .check(poke_check)
  );

  task automatic poke_pinned(int lidx, bit pin);
    int                      set;
    int                      way;
    logic [STATE_CODE_W-1:0] code;
    set = int'(line_addr[lidx][BANK_BITS+:SET_BITS]);
    way = way_of(lidx);
    check(way >= 0, $sformatf("line %0d to pin is not cached", lidx));
    if (way < 0) return;
    code = dut.u_arrays.u_state_ram.g_array.mem[set][way*STATE_CODE_W+:STATE_CODE_W];
    poke_state        = iv_line_state_t'(code[STATE_W-1:0]);
    poke_state.pinned = pin;
    #1;
    dut.u_arrays.u_state_ram.g_array.mem[set][way*STATE_CODE_W+:STATE_CODE_W] =
        {poke_check, poke_state};
  endtask

  // Lines 0 (Modified in port 0), 2 (dirty, no copy) and 3 (clean) are
  // pinned. Every operation keeps them cached, invalidates their copies where
  // it invalidates, cleans them where it cleans, and reports each once.
  task automatic pinned_sweep_tests();
    int reports_before;
    int events_before;
    pinned_events_expected = 1'b1;
    for (int op = 1; op <= 3; op++) begin
      sweep_setup(0);
      repeat (20) @(posedge clk);
      poke_pinned(0, 1'b1);
      poke_pinned(2, 1'b1);
      poke_pinned(3, 1'b1);
      reports_before = count_pinned_reports;
      events_before  = count_pinned_events;
      run_sweep(op, 0, 5, -1, -1);
      repeat (20) @(posedge clk);
      check(count_pinned_reports - reports_before == 3, $sformatf(
            "sweep %0d reported %0d pinned lines, expected 3", op,
            count_pinned_reports - reports_before));
      check(count_pinned_events - events_before == 3, $sformatf(
            "sweep %0d logged %0d pinned events, expected 3", op,
            count_pinned_events - events_before));
      for (int l = 0; l < 5; l++) begin
        if (l == 0 || l == 2 || l == 3) begin
          check(way_of(l) >= 0, $sformatf("sweep %0d dropped pinned line %0d", op, l));
        end else if (op != 1) begin
          check(way_of(l) < 0, $sformatf("sweep %0d kept line %0d", op, l));
        end
      end
      for (int l = 0; l < NUM_LINES; l++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (in_sweep(l)) begin
            if (op == 1) check(l1_state[p][l] != MESI_E && l1_state[p][l] != MESI_M,
                               $sformatf("clean left port %0d owning line %0d", p, l));
            else check(l1_state[p][l] == MESI_I, $sformatf(
                       "sweep %0d left port %0d a copy of line %0d", op, p, l));
          end
        end
        if (!in_sweep(l) || ref_poison[l] || backing_poison[l]) continue;
        if (op == 2) begin
          check(backing[l] == backing_before[l], $sformatf("invalidate wrote line %0d", l));
          // a pinned line keeps its data, the others fall back to memory
          if (!(l == 0 || l == 2 || l == 3)) ref_data[l] = backing[l];
        end else begin
          check(backing[l] == ref_data[l], $sformatf("sweep %0d left line %0d unwritten", op, l));
        end
      end
      poke_pinned(0, 1'b0);
      poke_pinned(2, 1'b0);
      poke_pinned(3, 1'b0);
      read_back();
    end
    pinned_events_expected = 1'b0;
  endtask
