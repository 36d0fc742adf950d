// -----------------------------------------------------------------------------
// tb_iv_bank_pin.svh : pin model and directed pin tests of the bank bench
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Pins
  // ===========================================================================
  // Pin requests answer from the decide stage through the line response queue,
  // so their answers arrive in the order the table saw them and the model is
  // applied at each answer. The rules are those of the interface
  // specification, section 10.1.
  localparam int PIN_TABLE = 256;
  localparam int COUNT_MAX = 65535;

  int  pin_events_expected[2];
  int  pin_events_seen [2];
  int  cov_pin_ok;
  int  cov_pin_refused;
  int  cov_unpin_ok;
  int  cov_unpin_error;
  int  cov_flag_shared;

  function automatic int line_set(int lidx);
    return int'(line_addr[lidx][BANK_BITS+:SET_BITS]);
  endfunction

  function automatic int set_pinned(int lidx);
    int n;
    n = 0;
    for (int l = 0; l < NUM_LINES; l++) if (line_set(l) == line_set(lidx) && pin_count[l] > 0) n++;
    return n;
  endfunction

  function automatic int entries_used();
    int n;
    n = entries_lost;
    for (int l = 0; l < NUM_LINES; l++) if (pin_count[l] > 0) n++;
    return n;
  endfunction

  // one reference added, or the reason it is refused
  function automatic bit model_pin(int port, int lidx);
    bit granted;
    if (pin_count[lidx] > 0) begin
      granted = (pin_count[lidx] < COUNT_MAX) && (engine_pins[port] < int'(quota[port]));
    end else begin
      granted = (set_pinned(lidx) < NUM_WAYS - 2) && (entries_used() < PIN_TABLE) &&
          (engine_pins[port] < int'(quota[port]));
    end
    if (granted) begin
      pin_count[lidx]++;
      engine_pins[port]++;
      cov_pin_ok++;
    end else begin
      cov_pin_refused++;
    end
    return granted;
  endfunction

  task automatic pin_reset_model();
    for (int l = 0; l < NUM_LINES; l++) begin
      pin_count[l]  = 0;
      unpin_open[l] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) engine_pins[p] = 0;
    entries_lost = 0;
  endtask

  task automatic check_pin_answer(int port, int lidx, iv_opcode_e op, int beats,
                                  iv_rsp_beat_t last);
    iv_result_e result;
    check(beats == 1 && last.data == '0 && last.state == MESI_I, $sformatf(
          "port %0d line %0d: pin answer with data or a state", port, lidx));
    if (op == OP_PIN) begin
      result = model_pin(port, lidx) ? RES_OK : RES_PIN_REFUSED;
      check(last.result == result && last.pin_status == ((result == RES_OK) ?
            PIN_STATUS_PINNED : PIN_STATUS_REFUSED), $sformatf(
            "port %0d PIN of line %0d: result %0d status %0d, expected %0d", port, lidx,
            last.result, last.pin_status, result));
    end else begin
      unpin_open[lidx]--;
      result = RES_ERROR;
      if (pin_count[lidx] == 0) begin
        pin_events_expected[0]++;
      end else if (engine_pins[port] == 0) begin
        pin_events_expected[1]++;
      end else begin
        result = RES_OK;
        pin_count[lidx]--;
        engine_pins[port]--;
      end
      if (result == RES_OK) cov_unpin_ok++;
      else cov_unpin_error++;
      check(last.result == result && last.pin_status == PIN_STATUS_NONE, $sformatf(
            "port %0d UNPIN of line %0d: result %0d status %0d, expected %0d", port, lidx,
            last.result, last.pin_status, result));
    end
  endtask

  // A flagged read adds a reference like a PIN and keeps its own result,
  // except that a ReadShared that pins, or reads a pinned line, is granted S.
  task automatic check_read_pin(int port, int id, int lidx, iv_opcode_e op, iv_rsp_beat_t last);
    iv_pin_status_e status;
    status = PIN_STATUS_NONE;
    if (id_flag[port][id]) status = model_pin(port, lidx) ? PIN_STATUS_PINNED : PIN_STATUS_REFUSED;
    check(last.pin_status == status, $sformatf(
          "port %0d read of line %0d: pin status %0d, expected %0d", port, lidx, last.pin_status,
          status));
    if (op == OP_READ_SHARED && pin_count[lidx] > 0) begin
      check(last.state == MESI_S, $sformatf("pinned line %0d granted %0d to a ReadShared", lidx,
                                            last.state));
      if (id_flag[port][id]) cov_flag_shared++;
    end
  endtask

  task automatic pin_event_check(iv_err_event_t event_data);
    int lidx;
    lidx = line_index(event_data.addr[ADDR_W-1:LINE_OFF_W]);
    check(lidx >= 0 && event_data.unit == ERR_UNIT_BANK + 5'(BANK_INDEX), $sformatf(
          "pin error event at %h from unit %0d", event_data.addr, event_data.unit));
    pin_events_seen[(event_data.code == ERR_QUOTA_UNDERFLOW) ? 1 : 0]++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed pin tests
  // ---------------------------------------------------------------------------
  // lines of one set, and lines never fetched so far
  int set_lines[$];

  function automatic int unfetched_line(int set);
    for (int l = 0; l < NUM_LINES; l++) begin
      if (line_set(l) == set && fetched[l] == 0 && atomic_pending[l] == 0) return l;
    end
    return -1;
  endfunction

  task automatic pin_wait(int port, int lidx);
    wait_idle(port, lidx);
  endtask

  // Line requests issue at most every second cycle, so the closest meeting
  // has the victim's set read at B1 in the cycle the UNPIN writes the row at
  // B3 (gap 2), or the UNPIN's read in the victim choice's cycle (gap -2).
  // The bench records the decide cycle of each.
  int unpin_cycle;
  int victim_cycle;
  logic [LINE_ADDR_W-1:0] victim_for;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.pin_if.valid && dut.pin_if.op == iv_pin_pkg::PIN_OP_UNPIN) unpin_cycle = now;
      if (dut.u_decide.cmd.valid && dut.u_decide.cmd.arm_later &&
          dut.u_decide.b3_flit.line == victim_for) begin
        victim_cycle = now;
      end
    end
  end

  task automatic unpin_race(int order, int pinned, int miss, int reader, output int gap);
    unpin_cycle  = -100;
    victim_cycle = -200;
    victim_for   = line_addr[miss];
    // both requests enter the queue together, one cycle apart at the bank
    @(negedge clk);
    if (order == 0) begin
      send(0, pinned, OP_UNPIN);
      send(reader, miss, OP_READ_SHARED);
    end else begin
      send(reader, miss, OP_READ_SHARED);
      send(0, pinned, OP_UNPIN);
    end
    wait_all();
    gap = victim_cycle - unpin_cycle;
  endtask

  task automatic unpin_all();
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (pin_count[l] > 0 && engine_pins[p] > 0) begin
          send(p, l, OP_UNPIN);
          pin_wait(p, l);
        end
      end
    end
  endtask

  int last_probe_line;
  int cov_probe_pinned;
  int cov_probe_refused;

  task automatic flag_probe(int port, int head, logic [127:0] key);
    iv_req_beat_t   beat;
    iv_result_e     result;
    logic [95:0]    payload;
    bit             corrupt;
    int             id;
    ref_hit_line = -1;
    ref_probe(head, key, 1'b0, 4, result, payload, corrupt);
    last_probe_line = (result == RES_HIT) ? ref_hit_line : -1;
    beat                = '0;
    beat.opcode         = OP_PROBE;
    beat.line           = line_addr[head];
    beat.table_id       = TABLE_W'(TABLE_ID);
    beat.chain_limit_m1 = 2'd3;
    beat.pin            = 1'b1;
    beat.data[127:0]    = key;
    id = free_id(port);
    send_expect(port, head, beat, result, payload);
    id_pin_line[port][id] = last_probe_line;
  endtask

  // A flagged probe's pin is judged at its answer, in the order the table saw it
  task automatic check_probe_pin(int port, int id, iv_opcode_e op, iv_rsp_beat_t last);
    iv_pin_status_e status;
    status = PIN_STATUS_NONE;
    if (id_pin_line[port][id] >= 0) begin
      if (model_pin(port, id_pin_line[port][id])) begin
        status = PIN_STATUS_PINNED;
        cov_probe_pinned++;
      end else begin
        status = PIN_STATUS_REFUSED;
        cov_probe_refused++;
      end
    end
    check(last.pin_status == status, $sformatf("port %0d id %0d op %0d: pin status %0d, expected %0d",
                                               port, id, op, last.pin_status, status));
  endtask

  task automatic pin_tests();
    int pinned[$];
    int others[$];
    int spare[$];
    int lidx;
    int gap;
    bit seen_after;
    bit seen_before;
    int events_before[2];

    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(1000);
    events_before = pin_events_seen;

    // PIN of a missing line fetches it, a second PIN hits
    lidx = unfetched_line(1 % hot_sets);
    check(lidx >= 0, "no unfetched line in set 1");
    send(0, lidx, OP_PIN);
    pin_wait(0, lidx);
    check(fetched[lidx] == 1 && pin_count[lidx] == 1, "PIN of a missing line not fetched and pinned");
    send(1, lidx, OP_PIN);
    pin_wait(1, lidx);
    check(fetched[lidx] == 1 && pin_count[lidx] == 2, "PIN hit not pinned without a fetch");

    // UNPIN errors: count zero, unpinned line, missing line
    send(2, lidx, OP_UNPIN);
    pin_wait(2, lidx);
    send(0, lidx, OP_UNPIN);
    pin_wait(0, lidx);
    send(0, lidx, OP_UNPIN);
    pin_wait(0, lidx);
    check(pin_count[lidx] == 1, "UNPIN error changed the count");
    send(1, lidx, OP_UNPIN);
    pin_wait(1, lidx);
    send(1, lidx, OP_UNPIN);
    pin_wait(1, lidx);
    lidx = unfetched_line(1 % hot_sets);
    check(lidx >= 0, "no second unfetched line in set 1");
    send(3, lidx, OP_UNPIN);
    pin_wait(3, lidx);
    check(fetched[lidx] == 0, "UNPIN of a missing line fetched it");
    repeat (20) @(posedge clk);
    check(pin_events_seen[0] - events_before[0] == 2 && pin_events_seen[1] - events_before[1] == 2,
          $sformatf("UNPIN errors logged %0d and %0d times, expected 2 and 2",
                    pin_events_seen[0] - events_before[0], pin_events_seen[1] - events_before[1]));

    // quota: port 2 may hold one reference
    quota[2] = PIN_COUNT_W'(1);
    send(2, lidx, OP_PIN);
    pin_wait(2, lidx);
    send(2, lidx, OP_PIN);
    pin_wait(2, lidx);
    check(pin_count[lidx] == 1, "quota not enforced");
    send(2, lidx, OP_UNPIN);
    pin_wait(2, lidx);
    quota[2] = '0;
    send(2, lidx, OP_PIN);
    pin_wait(2, lidx);
    check(pin_count[lidx] == 0, "quota of zero pinned a line");
    quota[2] = PIN_COUNT_W'(1000);

    // pin flags: a ReadShared that pins is granted S, a refused one keeps E
    lidx = unfetched_line(2 % hot_sets);
    check(lidx >= 0, "no unfetched line in set 2");
    send(1, lidx, OP_READ_SHARED, 1'b1);
    pin_wait(1, lidx);
    check(l1_state[1][lidx] == MESI_S && pin_count[lidx] == 1, "flagged ReadShared not pinned S");
    l1_state[1][lidx] = MESI_I;
    send(1, lidx, OP_EVICT);
    pin_wait(1, lidx);
    quota[3] = '0;
    lidx = unfetched_line(2 % hot_sets);
    send(3, lidx, OP_READ_SHARED, 1'b1);
    pin_wait(3, lidx);
    check(l1_state[3][lidx] == MESI_E && pin_count[lidx] == 0, "refused pin flag changed the grant");
    l1_state[3][lidx] = MESI_I;
    send(3, lidx, OP_EVICT);
    pin_wait(3, lidx);
    quota[3] = PIN_COUNT_W'(1000);
    send(2, lidx, OP_READ_UNIQUE, 1'b1);
    pin_wait(2, lidx);
    check(l1_state[2][lidx] == MESI_E && pin_count[lidx] == 1, "flagged ReadUnique not pinned E");
    l1_state[2][lidx] = MESI_I;
    send(2, lidx, OP_EVICT);
    pin_wait(2, lidx);

    // Probes with the pin flag pin the bucket that holds the key on HIT
    begin
      logic [127:0] keys[7] = '{128'h11, 128'h12, 128'h13, 128'h21, 128'h22, 128'h31, 128'h33};
      bit head_seen;
      bit later_seen;
      logic [127:0] hit_key;
      head_seen  = 1'b0;
      later_seen = 1'b0;
      foreach (keys[k]) begin
        flag_probe(2, HEAD, keys[k]);
        wait_all();
        if (last_probe_line >= 0) hit_key = keys[k];
        if (last_probe_line == HEAD) head_seen = 1'b1;
        if (last_probe_line > HEAD) later_seen = 1'b1;
      end
      check(head_seen && later_seen, "flagged probes hit no head or no later bucket");
      flag_probe(2, HEAD, 128'h7777);
      wait_all();
      quota[2] = PIN_COUNT_W'(engine_pins[2]);
      flag_probe(2, HEAD, hit_key);
      wait_all();
      quota[2] = PIN_COUNT_W'(1000);
      check(cov_probe_pinned >= 2 && cov_probe_refused >= 1, "flagged probes not pinned and refused");
    end

    // Set 0 with all but two ways pinned. A PIN of a further line is
    // refused, and a PIN of a pinned line is not.
    unpin_all();
    for (int l = 0; l < NUM_LINES; l++) begin
      if (line_set(l) == 0 && atomic_pending[l] == 0 && pin_count[l] == 0) begin
        if (pinned.size() < NUM_WAYS - 2) pinned.push_back(l);
        else if (others.size() < 2) others.push_back(l);
        else spare.push_back(l);
      end
    end
    if (pinned.size() < NUM_WAYS - 2 || others.size() < 2 || spare.size() < 3) begin
      $display("tb_iv_bank: set 0 holds too few lines for the unpin race at %0d ways", NUM_WAYS);
      check(NUM_WAYS > 8, "unpin race not run");
    end else begin
      foreach (pinned[i]) begin
        send(0, pinned[i], OP_PIN);
        pin_wait(0, pinned[i]);
      end
      foreach (others[i]) begin
        send(1, others[i], OP_READ_SHARED);
        pin_wait(1, others[i]);
      end
      send(2, spare[0], OP_PIN);
      pin_wait(2, spare[0]);
      check(pin_count[spare[0]] == 0, "set limit not enforced");
      send(2, pinned[0], OP_PIN);
      pin_wait(2, pinned[0]);
      send(2, pinned[0], OP_UNPIN);
      pin_wait(2, pinned[0]);

      // each round unpins one line while a miss chooses its victim in the set,
      // then pins the line again
      seen_after  = 1'b0;
      seen_before = 1'b0;
      for (int round = 0; round < 8; round++) begin
        int pick;
        int miss;
        pick = pinned[round % pinned.size()];
        miss = spare[(round + 1) % spare.size()];
        if (l1_state[3][miss] != MESI_I) begin
          l1_state[3][miss] = MESI_I;
          send(3, miss, OP_EVICT);
          pin_wait(3, miss);
        end
        unpin_race(round % 2, pick, miss, 3, gap);
        if (victim_cycle >= 0 && gap == 2) seen_after = 1'b1;
        if (victim_cycle >= 0 && gap == -2) seen_before = 1'b1;
        send(0, pick, OP_PIN);
        pin_wait(0, pick);
        check(pin_count[pick] == 1, "line not pinned again after the race");
      end
      check(seen_after && seen_before,
            $sformatf("unpin and victim choice not aligned (after %0d, before %0d)", seen_after,
                      seen_before));

      // every pinned line is still cached
      foreach (pinned[i]) begin
        int reads;
        reads = fetched[pinned[i]];
        send(1, pinned[i], OP_READ_SHARED);
        pin_wait(1, pinned[i]);
        check(fetched[pinned[i]] == reads, "pinned line missed after the race");
        l1_state[1][pinned[i]] = MESI_I;
        send(1, pinned[i], OP_EVICT);
        pin_wait(1, pinned[i]);
      end
      foreach (pinned[i]) begin
        send(0, pinned[i], OP_UNPIN);
        pin_wait(0, pinned[i]);
      end
    end

    // An uncorrectable state entry loses the pin. The line is recalled and
    // the table entry and the engine's reference stay charged until reset.
    // The line may be cached already, so its way is found as the only pinned
    // way of the set.
    unpin_all();
    lidx = unfetched_line(3 % hot_sets);
    check(lidx >= 0, "no unfetched line in set 3");
    send(1, lidx, OP_PIN);
    pin_wait(1, lidx);
    check(pin_count[lidx] == 1, "line for the state error not pinned");
    begin
      int base;
      int uncorr_before;
      int found;
      base  = 0;
      found = 0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (dut.u_arrays.u_state_ram.g_array.mem[line_set(lidx)][w*STATE_CODE_W+PIN_INDEX_W]) begin
          base = w * STATE_CODE_W;
          found++;
        end
      end
      check(found == 1, $sformatf("%0d pinned ways in the set of the state error", found));
      uncorr_before = count_state_uncorr;
      dut.u_arrays.u_state_ram.g_array.mem[line_set(lidx)][base+2] ^= 1'b1;
      dut.u_arrays.u_state_ram.g_array.mem[line_set(lidx)][base+9] ^= 1'b1;
      pin_count[lidx] = 0;
      entries_lost++;
      state_err_expected = 1'b1;
      send(2, lidx, OP_READ_SHARED);
      pin_wait(2, lidx);
      repeat (20) @(posedge clk);
      state_err_expected = 1'b0;
      check(count_state_uncorr == uncorr_before + 1, "uncorrectable state of a pinned line not logged");
      l1_state[2][lidx] = MESI_I;
      send(2, lidx, OP_EVICT);
      pin_wait(2, lidx);
      send(1, lidx, OP_UNPIN);
      pin_wait(1, lidx);
      // the lost reference still counts against the engine's quota
      quota[1] = PIN_COUNT_W'(engine_pins[1]);
      send(1, lidx, OP_PIN);
      pin_wait(1, lidx);
      check(pin_count[lidx] == 0, "lost reference not charged to its engine");
      quota[1] = PIN_COUNT_W'(1000);
    end

    // the random traffic starts with no pins
    unpin_all();
    repeat (20) @(posedge clk);
    check(pin_events_seen == pin_events_expected, "UNPIN error events differ from the answers");
    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(3);
    $display("tb_iv_bank: pin tests done, %0d granted, %0d refused, %0d unpin errors", cov_pin_ok,
             cov_pin_refused, cov_unpin_error);
  endtask
