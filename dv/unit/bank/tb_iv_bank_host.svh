// -----------------------------------------------------------------------------
// tb_iv_bank_host.svh : host line operations in the bank bench
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Host poison reference
  // ===========================================================================
  // Words still poisoned while ref_poison is set, narrowed only by host writes.
  logic [7:0] host_poison[NUM_LINES];
  // The L2 copy came from a failed fill. It stays poisoned after an L1 owner
  // rewrites the line, until the owner's data replaces it, so its eviction
  // read can still log the error.
  bit         l2_poison  [NUM_LINES];

  // host paths taken inside the bank
  int cov_host_merge;
  int cov_host_alloc;
  int cov_host_snoop;
  int cov_host_fill;
  int cov_host_merge_wait;

  task automatic host_fill(int lidx);
    host_poison[lidx] = 8'hFF;
    l2_poison[lidx]   = ref_poison[lidx];
  endtask

  function automatic bit host_poison_known(int lidx);
    return l2_poison[lidx];
  endfunction

  // a line that host writes left poisoned in part
  function automatic bit host_mixed(int lidx);
    return ref_poison[lidx] && host_poison[lidx] != 8'hFF;
  endfunction

  task automatic check_mixed_read(int port, int lidx, iv_rsp_beat_t first, iv_rsp_beat_t last);
    line_data_t data;
    data = {last.data, first.data};
    check({last.poison, first.poison} == host_poison[lidx], $sformatf(
          "line %0d read with poison %b, expected %b", lidx, {last.poison, first.poison},
          host_poison[lidx]));
    for (int w = 0; w < 8; w++) begin
      if (!host_poison[lidx][w]) begin
        check(data[w*64+:64] == ref_data[lidx][w*64+:64], $sformatf(
              "port %0d line %0d word %0d read stale data", port, lidx, w));
      end
    end
  endtask

  // Host port model
  // ===========================================================================
  // Host line operations carry requester SRC_IO and answer grant I. A write
  // takes effect in the reference at its acknowledge, when no L1 may hold the
  // line, and a read is checked against the reference at its answer.
  bit                           io_used      [NUM_IDS];
  int                           io_line      [NUM_IDS];
  iv_opcode_e                   io_op        [NUM_IDS];
  line_data_t                   io_wdata     [NUM_IDS];
  logic       [LINE_BYTES-1:0]  io_wstrobe   [NUM_IDS];
  int                           io_outstanding;
  int                           count_host_reads;
  int                           count_host_writes;

  function automatic line_data_t merge_line(line_data_t old, line_data_t data,
                                            logic [LINE_BYTES-1:0] strobe);
    line_data_t merged;
    for (int i = 0; i < LINE_BYTES; i++) merged[i*8+:8] = strobe[i] ? data[i*8+:8] : old[i*8+:8];
    return merged;
  endfunction

  function automatic logic [7:0] whole_words(logic [LINE_BYTES-1:0] strobe);
    logic [7:0] words;
    for (int w = 0; w < 8; w++) words[w] = &strobe[w*8+:8];
    return words;
  endfunction

  function automatic int io_free_id();
    for (int i = 0; i < NUM_IDS; i++) if (!io_used[i]) return i;
    return -1;
  endfunction

  task automatic io_send(int lidx, iv_opcode_e op, line_data_t data,
                         logic [LINE_BYTES-1:0] strobe);
    iv_req_beat_t beat;
    int           id;
    id = io_free_id();
    check(id >= 0, "no free host request ID");
    if (id < 0) return;
    io_used[id]    = 1'b1;
    io_line[id]    = lidx;
    io_op[id]      = op;
    io_wdata[id]   = data;
    io_wstrobe[id] = strobe;
    io_outstanding++;

    beat        = '0;
    beat.src    = SRC_IO;
    beat.id     = ID_W'(id);
    beat.opcode = op;
    beat.line   = line_addr[lidx];
    beat.last   = 1'b1;
    if (op == OP_IO_WRITE) begin
      beat.last   = 1'b0;
      beat.strobe = strobe[BEAT_BYTES-1:0];
      beat.data   = data[BEAT_W-1:0];
      req_queue.push_back(beat);
      beat.beat   = 1'b1;
      beat.last   = 1'b1;
      beat.strobe = strobe[LINE_BYTES-1:BEAT_BYTES];
      beat.data   = data[2*BEAT_W-1:BEAT_W];
    end
    req_queue.push_back(beat);
  endtask

  // Random host operations beside engine traffic: reads, whole-line writes
  // and partial writes of any line, at most four outstanding.
  localparam int HOST_MAX_OUT = 4;
  int host_pct;

  task automatic host_step();
    int         lidx;
    int         roll;
    line_data_t data;
    if (io_outstanding >= HOST_MAX_OUT || ($urandom % 100) >= host_pct) return;
    lidx = $urandom % NUM_LINES;
    // the random hash lines take hash operations and atomics only, because
    // their answers are computed when they are sent
    if (hash_line(lidx)) return;
    roll = $urandom % 100;
    data = random_line();
    if (roll < 45) io_send(lidx, OP_IO_READ, '0, '0);
    else if (roll < 65) io_send(lidx, OP_IO_WRITE, data, '1);
    else io_send(lidx, OP_IO_WRITE, data, {$urandom, $urandom});
  endtask

  task automatic finish_host(iv_rsp_beat_t first, iv_rsp_beat_t last, int beats);
    int         id;
    int         lidx;
    logic [7:0] expect_poison;
    line_data_t data;
    id = int'(last.id);
    check(io_used[id], $sformatf("host answer for id %0d with no request", id));
    if (!io_used[id]) return;
    lidx = io_line[id];
    check(last.opcode == io_op[id], $sformatf("host id %0d opcode mismatch", id));
    check(last.bank == BANK_W'(BANK_INDEX), "host answer from the wrong bank");
    check(last.result == RES_OK, $sformatf("host op %0d on line %0d answered %0d", io_op[id],
          lidx, last.result));
    check(last.state == MESI_I, "host answer with a grant");
    if (io_op[id] == OP_IO_READ) begin
      check(beats == 2, "host read answered without data");
      expect_poison = ref_poison[lidx] ? host_poison[lidx] : 8'h00;
      data = {last.data, first.data};
      check({last.poison, first.poison} == expect_poison, $sformatf(
            "host read of line %0d: poison %b, expected %b", lidx, {last.poison, first.poison},
            expect_poison));
      for (int w = 0; w < 8; w++) begin
        if (!expect_poison[w]) begin
          check(data[w*64+:64] == ref_data[lidx][w*64+:64], $sformatf(
                "host read of line %0d word %0d: %h, expected %h", lidx, w, data[w*64+:64],
                ref_data[lidx][w*64+:64]));
        end
      end
      count_host_reads++;
    end else begin
      check(beats == 1 && last.poison == '0, "host write acknowledge with data");
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(l1_state[p][lidx] == MESI_I, $sformatf(
              "host write of line %0d acknowledged with a copy at port %0d", lidx, p));
      end
      ref_data[lidx] = merge_line(ref_data[lidx], io_wdata[id], io_wstrobe[id]);
      if (ref_poison[lidx]) begin
        host_poison[lidx] = host_poison[lidx] & ~whole_words(io_wstrobe[id]);
        if (host_poison[lidx] == '0) begin
          ref_poison[lidx]  = 1'b0;
          host_poison[lidx] = 8'hFF;
        end
      end
      count_host_writes++;
    end
    io_used[id] = 1'b0;
    io_outstanding--;
  endtask

  // A host write takes effect in the bank before its acknowledge reaches the
  // bench, so memory can see its data first. A value is coherent when it is
  // the reference with some of the line's open host writes merged in ID order.
  function automatic bit host_value_ok(int lidx, line_data_t data);
    int         open_ids[$];
    line_data_t value;
    if (data == ref_data[lidx]) return 1'b1;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (io_used[i] && io_line[i] == lidx && io_op[i] == OP_IO_WRITE) open_ids.push_back(i);
    end
    for (int subset = 1; subset < (1 << open_ids.size()); subset++) begin
      value = ref_data[lidx];
      foreach (open_ids[k]) begin
        if (subset[k]) value = merge_line(value, io_wdata[open_ids[k]], io_wstrobe[open_ids[k]]);
      end
      if (data == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit host_idle();
    return io_outstanding == 0;
  endfunction

  task automatic host_init();
    if (!$value$plusargs("HOST=%d", host_pct)) host_pct = 5;
    for (int i = 0; i < NUM_IDS; i++) io_used[i] = 1'b0;
    for (int i = 0; i < NUM_LINES; i++) begin
      host_poison[i] = 8'hFF;
      l2_poison[i]   = 1'b0;
    end
    io_outstanding      = 0;
    count_host_reads    = 0;
    count_host_writes   = 0;
    cov_host_merge      = 0;
    cov_host_alloc      = 0;
    cov_host_snoop      = 0;
    cov_host_fill       = 0;
    cov_host_merge_wait = 0;
  endtask

  // the cache is empty after a reset and memory holds every line
  task automatic host_reset();
    for (int i = 0; i < NUM_IDS; i++) io_used[i] = 1'b0;
    io_outstanding = 0;
    for (int i = 0; i < NUM_LINES; i++) begin
      host_poison[i] = 8'hFF;
      l2_poison[i]   = backing_poison[i];
    end
  endtask

  // ===========================================================================
  // Host paths taken inside the bank
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_io.launch) cov_host_merge++;
      if (dut.u_decide.cmd.valid && dut.u_decide.cmd.alloc && dut.b3_flit.req.src == SRC_IO) begin
        if (dut.u_decide.cmd.kind == iv_bank_pkg::KIND_ALLOC) cov_host_alloc++;
        else if (dut.u_decide.cmd.kind == iv_bank_pkg::KIND_COHERENT) cov_host_snoop++;
        else if (dut.u_decide.cmd.kind == iv_bank_pkg::KIND_FILL) cov_host_fill++;
      end
      if (dut.u_decide.io_merge_wait && dut.u_decide.is_lead) cov_host_merge_wait++;
    end
  end

  task automatic host_report();
    $display("tb_iv_bank: host reads %0d, host writes %0d", count_host_reads, count_host_writes);
    $display("tb_iv_bank: host merges %0d (%0d waited for an entry), allocations %0d, snoops %0d,",
             cov_host_merge, cov_host_merge_wait, cov_host_alloc, cov_host_snoop);
    $display("tb_iv_bank: host fills %0d", cov_host_fill);
    check(io_outstanding == 0, $sformatf("%0d host requests unanswered", io_outstanding));
    check(cov_host_merge != 0 && cov_host_alloc != 0 && cov_host_snoop != 0 && cov_host_fill != 0,
          "a host path was never taken");
  endtask

  // Host line operations
  // ===========================================================================
  // Lines of sets 2 and 3, which the earlier directed tests leave alone.
  localparam int HOST_READ = 2;
  localparam int HOST_OWNED = 6;
  localparam int HOST_SHARED = 10;
  localparam int HOST_MERGE_M = 14;
  localparam int HOST_POISONED = 18;
  localparam int HOST_FULL_MISS = 3;
  localparam int HOST_PART_MISS = 7;
  localparam int HOST_HALF_MISS = 11;
  localparam logic [LINE_BYTES-1:0] ALL_BYTES = '1;

  function automatic logic [LINE_BYTES-1:0] random_strobe();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [127:0] head_key();
    for (int i = 0; i < BKT_SLOTS8; i++) begin
      if (ref_data[HEAD][8*BKT_OCC_OFF+i]) return 128'(ref_data[HEAD][8*(BKT_SLOT_OFF+16*i)+:64]);
    end
    return 128'h12;
  endfunction

  task automatic host_write_read_back(int lidx, logic [LINE_BYTES-1:0] strobe, int reads);
    int reads_before;
    reads_before = count_reads;
    io_send(lidx, OP_IO_WRITE, random_line(), strobe);
    wait_all();
    check(count_reads == reads_before + reads, $sformatf(
          "host write of line %0d made %0d memory reads, expected %0d", lidx, count_reads - reads_before,
          reads));
    io_send(lidx, OP_IO_READ, '0, '0);
    wait_all();
  endtask

  // ===========================================================================
  // Pinned line
  // ===========================================================================
  // The pinned bit and pin index are set in the state array directly, with
  // their check bits, so these cases do not depend on the pin table.
  localparam int HOST_PINNED = 15;

  logic [    STATE_W-1:0] pin_state_in;
  logic [STATE_ECC_W-1:0] pin_state_check;
  logic [      WAY_W-1:0] host_way       [NUM_LINES];

  iv_secded_enc #(
      .DATA_W(STATE_W)
  ) u_pin_enc (
      .data (pin_state_in),
      .check(pin_state_check)
  );

  // the way of each line a host operation last hit
  always @(posedge clk) begin
    if (rst_n && dut.u_decide.is_lead && dut.u_decide.from_host && dut.b3_hit &&
        line_index(dut.b3_flit.line) >= 0) begin
      host_way[line_index(dut.b3_flit.line)] = dut.b3_hit_way;
    end
  end

  function automatic iv_line_state_t stored_state(int lidx);
    return iv_line_state_t'(
        dut.u_arrays.u_state_ram.g_array.mem[lidx % hot_sets][host_way[lidx]*STATE_CODE_W+:STATE_W]);
  endfunction

  task automatic store_state(int lidx, iv_line_state_t state);
    pin_state_in = state;
    #1;
    dut.u_arrays.u_state_ram.g_array.mem[lidx % hot_sets][host_way[lidx]*STATE_CODE_W+:STATE_CODE_W]
        = {pin_state_check, pin_state_in};
  endtask

  task automatic check_pinned(int lidx, string where);
    iv_line_state_t state;
    state = stored_state(lidx);
    check(state.pinned && state.pin_index == 8'hA5, $sformatf(
          "%s: pinned %0d, pin index %h", where, state.pinned, state.pin_index));
    check(state.dirty && state.sharers == '0 && !state.exclusive, $sformatf(
          "%s: dirty %0d, sharers %h", where, state.dirty, state.sharers));
  endtask

  task automatic host_pinned_tests();
    iv_line_state_t state;
    io_send(HOST_PINNED, OP_IO_READ, '0, '0);
    wait_all();
    send(0, HOST_PINNED, OP_READ_SHARED);
    send(1, HOST_PINNED, OP_READ_SHARED);
    wait_all();
    state           = stored_state(HOST_PINNED);
    state.pinned    = 1'b1;
    state.pin_index = 8'hA5;
    store_state(HOST_PINNED, state);

    // a whole-line write and a partial one, each over L1 copies
    host_write_read_back(HOST_PINNED, ALL_BYTES, 0);
    check_pinned(HOST_PINNED, "pinned line after a full host write");
    send(2, HOST_PINNED, OP_READ_SHARED);
    wait_all();
    check(l1_state[2][HOST_PINNED] == MESI_S, "pinned line granted E");
    host_write_read_back(HOST_PINNED, random_strobe(), 0);
    check_pinned(HOST_PINNED, "pinned line after a partial host write");

    // unpinned again, so later traffic may evict it
    state           = stored_state(HOST_PINNED);
    state.pinned    = 1'b0;
    state.pin_index = '0;
    store_state(HOST_PINNED, state);
  endtask

  task automatic host_tests();
    logic [LINE_BYTES-1:0] strobe;

    // reads: miss, hit, and a line held modified
    io_send(HOST_READ, OP_IO_READ, '0, '0);
    wait_all();
    io_send(HOST_READ, OP_IO_READ, '0, '0);
    wait_all();
    send(1, HOST_OWNED, OP_READ_UNIQUE);
    wait_all();
    l1_state[1][HOST_OWNED] = MESI_M;
    l1_data[1][HOST_OWNED]  = random_line();
    ref_data[HOST_OWNED]    = l1_data[1][HOST_OWNED];
    io_send(HOST_OWNED, OP_IO_READ, '0, '0);
    wait_all();
    check(l1_state[1][HOST_OWNED] == MESI_S, "host read did not downgrade the owner");
    send(2, HOST_OWNED, OP_READ_SHARED);
    wait_all();

    // full-line writes: a hit, a line shared by every port, a miss
    host_write_read_back(HOST_READ, ALL_BYTES, 0);
    io_send(HOST_READ, OP_IO_READ, '0, '0);
    wait_all();
    for (int p = 0; p < NUM_PORTS; p++) begin
      send(p, HOST_SHARED, OP_READ_SHARED);
      wait_all();
    end
    host_write_read_back(HOST_SHARED, ALL_BYTES, 0);
    send(0, HOST_SHARED, OP_READ_SHARED);
    wait_all();
    host_write_read_back(HOST_FULL_MISS, ALL_BYTES, 0);
    io_send(HOST_FULL_MISS, OP_IO_READ, '0, '0);
    wait_all();

    // partial writes: a hit, a miss, a line held modified, and two in a row
    // with a read behind them
    host_write_read_back(HOST_READ, random_strobe(), 0);
    io_send(HOST_READ, OP_IO_READ, '0, '0);
    wait_all();
    host_write_read_back(HOST_PART_MISS, random_strobe(), 1);
    io_send(HOST_PART_MISS, OP_IO_READ, '0, '0);
    wait_all();
    send(2, HOST_MERGE_M, OP_READ_UNIQUE);
    wait_all();
    l1_state[2][HOST_MERGE_M] = MESI_M;
    l1_data[2][HOST_MERGE_M]  = random_line();
    ref_data[HOST_MERGE_M]    = l1_data[2][HOST_MERGE_M];
    host_write_read_back(HOST_MERGE_M, random_strobe(), 0);
    send(3, HOST_MERGE_M, OP_READ_SHARED);
    wait_all();
    io_send(HOST_READ, OP_IO_WRITE, random_line(), random_strobe());
    io_send(HOST_READ, OP_IO_WRITE, random_line(), random_strobe());
    io_send(HOST_READ, OP_IO_READ, '0, '0);
    send(1, HOST_READ, OP_READ_SHARED);
    wait_all();

    // one beat whole and the other not is a partial write, on a miss and a hit
    host_write_read_back(HOST_HALF_MISS, {32'h0, 32'hFFFF_FFFF}, 1);
    host_write_read_back(HOST_HALF_MISS, {32'hFFFF_FFFF, 32'h00FF_FF00}, 0);
    host_write_read_back(HOST_HALF_MISS, {32'hFF00_00FF, 32'hFFFF_FFFF}, 0);
    io_send(HOST_HALF_MISS, OP_IO_READ, '0, '0);
    wait_all();

    // Merges that start at once, each followed by engine read hits that
    // would use the array in the merge's write slots if it had not kept them.
    for (int r = 0; r < 4; r++) begin
      io_send(HOST_PART_MISS, OP_IO_WRITE, random_line(), random_strobe());
      for (int p = 0; p < NUM_PORTS; p++) send(p, HOST_OWNED, OP_READ_SHARED);
    end
    io_send(HOST_PART_MISS, OP_IO_READ, '0, '0);
    wait_all();

    // A host write that issues two cycles after a bucket update would write
    // its merge in the update's rewrite slots if it had not checked them. The
    // update adds to a key of the resident head bucket, so it rewrites it.
    hash_update(0, OP_UPSERT_ADD, HEAD, head_key(), 0, 4, 64'h1);
    wait_all();
    for (int r = 0; r < 3; r++) begin
      hash_update(r % NUM_PORTS, OP_UPSERT_ADD, HEAD, head_key(), 0, 4, 64'h1);
      io_send(HOST_PART_MISS, OP_IO_WRITE, random_line(), random_strobe());
      wait_all();
    end
    io_send(HOST_PART_MISS, OP_IO_READ, '0, '0);
    wait_all();

    // A poisoned line: word 1 written whole loses its poison, word 5 written
    // in part keeps it, and a full-line write clears the rest.
    fill_poison[HOST_POISONED] = 1'b1;
    io_send(HOST_POISONED, OP_IO_READ, '0, '0);
    wait_all();
    fill_poison[HOST_POISONED] = 1'b0;
    check(ref_poison[HOST_POISONED], "poisoned fill not seen by the reference");
    strobe = '0;
    strobe[15:8] = 8'hFF;
    strobe[43:40] = 4'hF;
    host_write_read_back(HOST_POISONED, strobe, 0);
    check(host_poison[HOST_POISONED] == 8'hFD, "poison reference not narrowed");
    io_send(HOST_POISONED, OP_IO_READ, '0, '0);
    send(0, HOST_POISONED, OP_READ_SHARED);
    wait_all();
    host_write_read_back(HOST_POISONED, ALL_BYTES, 0);
    check(!ref_poison[HOST_POISONED], "full-line host write left the reference poisoned");
    io_send(HOST_POISONED, OP_IO_READ, '0, '0);
    send(1, HOST_POISONED, OP_READ_SHARED);
    wait_all();
    host_pinned_tests();
    $display("tb_iv_bank: host operations done, %0d reads, %0d writes", count_host_reads,
             count_host_writes);
  endtask
