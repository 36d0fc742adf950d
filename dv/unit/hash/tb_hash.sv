// -----------------------------------------------------------------------------
// tb_hash.sv : hash engine bucket datapath testbench
// -----------------------------------------------------------------------------

module tb_hash;
  import iv_pkg::*;
  import iv_hash_pkg::*;
  import tb_hash_ref_pkg::*;

  parameter int NUM_BANKS = 8;
  parameter int BANK_INDEX = 3;
  parameter int RANDOM_PASSES = 40000;
  parameter int CHAIN_OPS = 3000;

  localparam int NUM_TABLES = 4;
  localparam int HEADS = 2;
  localparam int KEYS = 24;
  localparam int REGION_LINES = 5;
  localparam int TIMEOUT = 2000000;

  logic clk;
  logic rst_n;
  int   errors;

  iv_hash_if hash_if ();

  iv_hash #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS (NUM_BANKS)
  ) u_hash (
      .clk  (clk),
      .rst_n(rst_n),
      .hash (hash_if)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Pass driver and decision monitor
  // ===========================================================================
  iv_hash_pass_t pass_queue    [ $];
  expect_t       expected      [ $];
  iv_hash_dec_t  answers       [int];
  int            throttle;
  bit            driver_hold;

  // coverage tallies
  int            kind_seen     [ 4];
  int            result_seen   [16];
  int            corrupt_seen;
  int            version_wraps;
  int            add_wraps;
  int            beat1_writes;
  int            back_to_back;
  int            passes_sent;

  initial begin
    hash_if.pass_valid = 1'b0;
    hash_if.pass       = '0;
  end

  always @(posedge clk) begin
    hash_if.pass_valid <= 1'b0;
    if (rst_n && !driver_hold && pass_queue.size() != 0 && ($urandom_range(99) >= throttle)) begin
      automatic iv_hash_pass_t pass = pass_queue.pop_front();
      hash_if.pass_valid <= 1'b1;
      hash_if.pass       <= pass;
      expected.push_back(ref_pass(pass, NUM_BANKS));
      if (hash_if.pass_valid) back_to_back++;
      passes_sent++;
    end
  end

  function automatic void check_decision(expect_t e, iv_hash_dec_t d, logic err_valid,
                                         iv_err_event_t err);
    bit bad = 0;
    if (d.tag != e.dec.tag || d.kind != e.dec.kind || d.result != e.dec.result) bad = 1;
    if (d.payload != e.dec.payload || d.version != e.dec.version) bad = 1;
    if (d.line != e.dec.line || d.depth != e.dec.depth) bad = 1;
    if (d.free_valid != e.dec.free_valid || d.free_line != e.dec.free_line) bad = 1;
    if (d.free_slot != e.dec.free_slot || d.write_beats != e.dec.write_beats) bad = 1;
    if (d.write_beats != '0 && d.data != e.dec.data) bad = 1;
    if (err_valid != e.corrupt) bad = 1;
    if (e.corrupt && (err.code != ERR_CORRUPT_CHAIN ||
                      err.unit != ERR_UNIT_BANK + 5'(BANK_INDEX) ||
                      err.addr != {e.dec.line, 6'd0} || err.info != 16'(e.dec.depth))) begin
      bad = 1;
    end
    if (bad) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_hash: decision mismatch tag %0d", d.tag);
        $display("  got      kind %s result %s payload %h version %h line %h depth %0d",
                 d.kind.name(), d.result.name(), d.payload, d.version, d.line, d.depth);
        $display("  expected kind %s result %s payload %h version %h line %h depth %0d",
                 e.dec.kind.name(), e.dec.result.name(), e.dec.payload, e.dec.version, e.dec.line,
                 e.dec.depth);
        $display("  got free %b %h %0d beats %b err %b, expected free %b %h %0d beats %b err %b",
                 d.free_valid, d.free_line, d.free_slot, d.write_beats, err_valid,
                 e.dec.free_valid, e.dec.free_line, e.dec.free_slot, e.dec.write_beats, e.corrupt);
        if (d.data != e.dec.data) $display("  data got %h\n  expected %h", d.data, e.dec.data);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (hash_if.err_valid && !hash_if.dec_valid) begin
        errors++;
        $display("tb_hash: error event without a decision");
      end
      if (hash_if.dec_valid) begin
        if (expected.size() == 0) begin
          errors++;
          $display("tb_hash: decision with no pass outstanding");
        end else begin
          automatic expect_t e = expected.pop_front();
          check_decision(e, hash_if.dec, hash_if.err_valid, hash_if.err);
          kind_seen[hash_if.dec.kind]++;
          result_seen[hash_if.dec.result]++;
          if (e.corrupt) corrupt_seen++;
          if (hash_if.dec.write_beats[1]) beat1_writes++;
          answers[int'(hash_if.dec.tag)] = hash_if.dec;
        end
      end
    end
  end

  // ===========================================================================
  // Random single passes
  // ===========================================================================
  function automatic logic [LINE_ADDR_W-1:0] bank_line(logic [LINE_ADDR_W-1:0] line);
    return {line[LINE_ADDR_W-1:$clog2(NUM_BANKS)], $clog2(NUM_BANKS)'(BANK_INDEX)};
  endfunction

  function automatic logic [127:0] random_128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic iv_hash_pass_t random_pass(int tag);
    iv_hash_pass_t        pass = '0;
    int                   slots;
    int                   pick;
    u64_t                 next_line;
    logic          [39:0] next;

    pass.tag = HASH_TAG_W'(tag);
    pass.opcode = iv_opcode_e'(OP_PROBE + $urandom_range(3));
    pass.key16 = 1'($urandom);
    pass.chain_limit_m1 = 2'($urandom);
    pass.depth = 2'($urandom_range(int'(pass.chain_limit_m1)));
    pass.key = random_128();
    pass.value = {$urandom, $urandom};
    pass.line = bank_line(LINE_ADDR_W'({$urandom, $urandom}));
    pass.ovf_base_line = LINE_ADDR_W'({$urandom_range(3), $urandom});
    pass.ovf_lines = ($urandom_range(9) == 0) ? LINE_ADDR_W'({$urandom_range(3), $urandom}) :
        LINE_ADDR_W'($urandom_range(4096));
    pass.link_line = bank_line(LINE_ADDR_W'({$urandom, $urandom}));
    for (int w = 0; w < BUCKET_W / 32; w++) pass.data[32*w+:32] = $urandom;
    slots = slot_count(pass.key16);

    // key placed in zero, one or two slots
    pick  = $urandom_range(slots - 1);
    if ($urandom_range(99) < 55) begin
      pass.data =
          put_field(pass.data, slot_start(pass.key16, pick), key_size(pass.key16), pass.key);
      if ($urandom_range(9) == 0) begin
        pass.data = put_field(pass.data, slot_start(pass.key16, slots - 1 - pick),
                              key_size(pass.key16), pass.key);
      end
    end

    // a near key that differs only in its upper or lower half
    if ($urandom_range(99) < 15) begin
      logic [127:0] near = pass.key;
      if (pass.key16 && $urandom_range(1) == 0)
        near[127:64] = near[127:64] ^ (64'd1 << $urandom_range(63));
      else near[63:0] = near[63:0] ^ (64'd1 << $urandom_range(63));
      pass.data = put_field(pass.data, slot_start(pass.key16, $urandom_range(slots - 1)),
                            key_size(pass.key16), near);
    end

    // occupancy often full or empty
    case ($urandom_range(
        3
    ))
      0: pass.data[8*12+:3] = 3'b111;
      1: pass.data[8*12+:3] = 3'b000;
      default: ;
    endcase

    // versions and payloads near their wrap
    if ($urandom_range(4) == 0) pass.data = put_field(pass.data, 8, 4, 128'(32'hffff_ffff));
    if ($urandom_range(3) == 0) pass.value = 64'hffff_ffff_ffff_fff0 | 64'($urandom_range(15));

    // next pointer: end, in region, or corrupt in one of four ways
    next_line = u64_t'(pass.ovf_base_line) + u64_t'($urandom_range(int'(pass.ovf_lines[11:0])));
    next_line = (next_line & ~u64_t'(NUM_BANKS - 1)) | u64_t'(BANK_INDEX);
    next = 40'(next_line << 6);
    case ($urandom_range(
        9
    ))
      0, 1, 2: next = '0;
      3: next = next | 40'($urandom_range(1, 63));
      4: next = next ^ 40'(64 << $urandom_range($clog2(NUM_BANKS) - 1));
      5: next = 40'((u64_t'(pass.ovf_base_line) - 1 - $urandom_range(20)) << 6);
      6:
      next = 40'((u64_t'(pass.ovf_base_line) + u64_t'(pass.ovf_lines) + $urandom_range(20)) << 6);
      default: ;
    endcase
    pass.data = put_field(pass.data, 0, 5, 128'(next));

    if ($urandom_range(9) == 0) pass.poison = 8'(1 << $urandom_range(7));

    if ($urandom_range(99) < 30) begin
      pass.free_valid = 1'b1;
      pass.free_line  = bank_line(LINE_ADDR_W'({$urandom, $urandom}));
      pass.free_slot  = 2'($urandom_range(slots - 1));
    end

    if ((pass.opcode == OP_INSERT || pass.opcode == OP_UPSERT_ADD) && ($urandom_range(
            99
        ) < 20)) begin
      pass.mode = ($urandom_range(1) == 0) ? HASH_FILL : HASH_LINK;
      if (pass.mode == HASH_FILL) begin
        pass.free_valid = 1'b1;
        pass.free_line  = pass.line;
        pass.free_slot  = 2'($urandom_range(slots - 1));
      end
    end
    return pass;
  endfunction

  task automatic random_phase(int count);
    for (int i = 0; i < count; i++) begin
      iv_hash_pass_t pass = random_pass(i % 256);
      if (pass.data[BKT_VERSION_LSB+:32] == 32'hffff_ffff) version_wraps++;
      pass_queue.push_back(pass);
      while (pass_queue.size() > 16) @(posedge clk);
    end
    while (pass_queue.size() != 0 || expected.size() != 0) @(posedge clk);
  endtask

  // Reset with passes in the pipeline, then a pass in the first cycle after it.
  task automatic reset_in_traffic();
    iv_hash_pass_t first;
    for (int i = 0; i < 8; i++) pass_queue.push_back(random_pass(200 + i));
    throttle = 0;
    repeat (4) @(posedge clk);
    driver_hold = 1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    pass_queue.delete();

    // Drive from the falling edge so the pass meets the first rising edge
    // that samples reset released.
    @(negedge clk);
    first              = random_pass(250);
    rst_n              = 1'b1;
    hash_if.pass_valid = 1'b1;
    hash_if.pass       = first;
    expected.push_back(ref_pass(first, NUM_BANKS));
    passes_sent++;
    @(posedge clk);
    driver_hold = 0;
    while (pass_queue.size() != 0 || expected.size() != 0) @(posedge clk);
  endtask

  // ===========================================================================
  // Chain operations against the table model
  // ===========================================================================
  table_t             tables    [NUM_TABLES];
  table_model         reference [NUM_TABLES];
  table_model         storage   [NUM_TABLES];
  logic       [127:0] keys      [NUM_TABLES] [KEYS];
  u64_t               head_base [NUM_TABLES];
  int                 op_results[        16];

  function automatic u64_t region_start(u64_t base);
    u64_t line = (base & ~u64_t'(NUM_BANKS - 1)) | u64_t'(BANK_INDEX);
    return (line < base) ? line + u64_t'(NUM_BANKS) : line;
  endfunction

  task automatic setup_tables();
    for (int t = 0; t < NUM_TABLES; t++) begin
      u64_t base = 64'h1000 + u64_t'(t) * 64'h400 + u64_t'($urandom_range(7));
      head_base[t]             = base;
      tables[t].key16          = t[0];
      tables[t].chain_limit_m1 = 2'(t);
      tables[t].ovf_base       = base + 64'h200;
      tables[t].ovf_lines      = u64_t'(REGION_LINES * NUM_BANKS - $urandom_range(NUM_BANKS - 1));
      reference[t]             = new(NUM_BANKS);
      storage[t]               = new(NUM_BANKS);
      reference[t].bump        = region_start(tables[t].ovf_base);
      storage[t].bump          = reference[t].bump;

      // Heads start empty, with junk in the reserved bytes, the unused
      // occupancy bits and the slots, and a version close to its wrap.
      for (int h = 0; h < HEADS; h++) begin
        u64_t    head = region_start(base) + u64_t'(h * NUM_BANKS);
        bucket_t bucket;
        for (int w = 0; w < BUCKET_W / 32; w++) bucket[32*w+:32] = $urandom;
        bucket = put_field(bucket, 0, 5, 128'd0);
        bucket = put_field(bucket, 8, 4, 128'(32'hffff_fffe - $urandom_range(3)));
        bucket[8*12+:3] = 3'b000;
        if (t[0]) bucket[8*12+2] = 1'($urandom);
        reference[t].mem[head] = bucket;
        storage[t].mem[head]   = bucket;
      end
      // Odd keys share their lower half with the key before them.
      for (int k = 0; k < KEYS; k++) begin
        keys[t][k] = random_128();
        if (k % 2 == 1) keys[t][k][63:0] = keys[t][k-1][63:0];
      end
    end
  endtask

  function automatic u64_t head_of(int t, int k);
    return region_start(head_base[t]) + u64_t'((k % HEADS) * NUM_BANKS);
  endfunction

  // bank side of one operation: recirculate, revisit, allocate and link
  task automatic bank_run(int t, int worker, int seq, iv_opcode_e opcode, table_t config_,
                          logic [127:0] key, u64_t value, output response_t rsp);
    iv_hash_pass_t pass = '0;
    iv_hash_dec_t  dec;
    int            tag;
    int            passes = 0;

    pass.opcode         = opcode;
    pass.mode           = HASH_WALK;
    pass.key16          = config_.key16;
    pass.chain_limit_m1 = config_.chain_limit_m1;
    pass.key            = key;
    pass.value          = value;
    pass.ovf_base_line  = LINE_ADDR_W'(config_.ovf_base);
    pass.ovf_lines      = LINE_ADDR_W'(config_.ovf_lines);
    pass.line           = config_.head;

    forever begin
      tag = worker * 64 + ((seq * 8 + passes) % 64);
      passes++;
      pass.tag = HASH_TAG_W'(tag);
      pass.data = storage[t].read(u64_t'(pass.line));
      pass.poison = storage[t].poison.exists(u64_t'(pass.line)) ?
          storage[t].poison[u64_t'(pass.line)] : '0;
      answers.delete(tag);
      pass_queue.push_back(pass);
      while (!answers.exists(tag)) @(posedge clk);
      dec = answers[tag];
      answers.delete(tag);

      unique case (dec.kind)
        HASH_DONE: begin
          bucket_t bucket = storage[t].read(u64_t'(dec.line));
          if (dec.write_beats[0]) bucket[255:0] = dec.data[255:0];
          if (dec.write_beats[1]) bucket[511:256] = dec.data[511:256];
          if (dec.write_beats != '0) storage[t].mem[u64_t'(dec.line)] = bucket;
          rsp = '{dec.result, dec.payload, dec.version};
          return;
        end
        HASH_NEXT: begin
          pass.line       = dec.line;
          pass.depth      = dec.depth;
          pass.free_valid = dec.free_valid;
          pass.free_line  = dec.free_line;
          pass.free_slot  = dec.free_slot;
        end
        HASH_REVISIT: begin
          pass.mode      = HASH_FILL;
          pass.line      = dec.line;
          pass.free_line = dec.line;
          pass.free_slot = dec.free_slot;
        end
        default: begin
          if (storage[t].bump >= config_.ovf_base + config_.ovf_lines) begin
            rsp = '{RES_TABLE_FULL, 0, 0};
            return;
          end
          storage[t].mem[storage[t].bump] = dec.data;
          pass.mode                       = HASH_LINK;
          pass.line                       = dec.line;
          pass.link_line                  = LINE_ADDR_W'(storage[t].bump);
          storage[t].bump += u64_t'(NUM_BANKS);
        end
      endcase
    end
  endtask

  function automatic void compare_tables(int t, int op_index);
    u64_t lines[$];
    foreach (reference[t].mem[line]) lines.push_back(line);
    foreach (storage[t].mem[line]) if (!reference[t].mem.exists(line)) lines.push_back(line);
    foreach (lines[i]) begin
      if (reference[t].read(lines[i]) != storage[t].read(lines[i])) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_hash: table %0d line %h differs after op %0d", t, lines[i], op_index);
          $display("  got      %h", storage[t].read(lines[i]));
          $display("  expected %h", reference[t].read(lines[i]));
        end
      end
    end
    if (reference[t].bump != storage[t].bump) begin
      errors++;
      $display("tb_hash: table %0d bump pointer differs after op %0d", t, op_index);
    end
  endfunction

  // walk a chain in the model for a line to damage
  function automatic u64_t chain_line(int t, u64_t head, int steps, output bit found);
    u64_t line = head;
    found = 0;
    for (int i = 0; i < steps; i++) begin
      u64_t next = next_of(reference[t].read(line));
      if (next == 0) return line;
      line = next >> 6;
    end
    found = 1;
    return line;
  endfunction

  task automatic table_worker(int t, int ops);
    for (int i = 0; i < ops; i++) begin
      int                 k = $urandom_range(KEYS - 1);
      int                 pick = $urandom_range(99);
      iv_opcode_e         opcode;
      table_t             config_ = tables[t];
      logic       [127:0] key = keys[t][k];
      u64_t               value = {$urandom, $urandom};
      response_t          expected_rsp;
      response_t          got_rsp;
      bit                 poisoned = 0;
      bit                 damaged = 0;
      bit                 deep;
      u64_t               hurt_line;
      logic       [ 39:0] saved_next;

      opcode = (pick < 30) ? OP_PROBE : (pick < 60) ? OP_INSERT :
               (pick < 85) ? OP_UPSERT_ADD : OP_DELETE;
      config_.head = LINE_ADDR_W'(head_of(t, k));
      if ($urandom_range(4) == 0) config_.chain_limit_m1 = 2'($urandom);
      if (!config_.key16) key[127:64] = {$urandom, $urandom};
      if ($urandom_range(3) == 0) value = 64'hffff_ffff_ffff_ff00 | 64'($urandom_range(255));

      // poison one bucket of the chain, or damage one NEXT pointer
      if ($urandom_range(99) < 3) begin
        hurt_line = chain_line(t, u64_t'(config_.head), $urandom_range(3), deep);
        reference[t].poison[hurt_line] = 8'(1 << $urandom_range(7));
        storage[t].poison[hurt_line] = reference[t].poison[hurt_line];
        poisoned = 1;
      end else if ($urandom_range(99) < 3) begin
        hurt_line  = chain_line(t, u64_t'(config_.head), $urandom_range(2), deep);
        saved_next = 40'(next_of(reference[t].read(hurt_line)));
        if (saved_next != 0) begin
          logic [39:0] bad = saved_next | 40'($urandom_range(1, 63));
          if ($urandom_range(1) == 0) bad = saved_next ^ 40'(64);
          reference[t].mem[hurt_line] = put_field(reference[t].read(hurt_line), 0, 5, 128'(bad));
          storage[t].mem[hurt_line] = reference[t].mem[hurt_line];
          damaged = 1;
        end
      end

      expected_rsp = reference[t].run(opcode, config_, key, value);
      bank_run(t, t, i, opcode, config_, key, value, got_rsp);
      op_results[got_rsp.result]++;

      if (got_rsp.result == RES_HIT && opcode == OP_UPSERT_ADD && got_rsp.payload < value) begin
        add_wraps++;
      end
      if ((got_rsp.result != expected_rsp.result) || (got_rsp.payload != expected_rsp.payload) ||
          (got_rsp.version != expected_rsp.version)) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_hash: table %0d op %0d %s: got %s %h %h, expected %s %h %h", t, i,
                   opcode.name(), got_rsp.result.name(), got_rsp.payload, got_rsp.version,
                   expected_rsp.result.name(), expected_rsp.payload, expected_rsp.version);
        end
      end
      compare_tables(t, i);

      if (poisoned) begin
        reference[t].poison.delete(hurt_line);
        storage[t].poison.delete(hurt_line);
      end
      if (damaged) begin
        reference[t].mem[hurt_line] =
            put_field(reference[t].read(hurt_line), 0, 5, 128'(saved_next));
        storage[t].mem[hurt_line] = put_field(storage[t].read(hurt_line), 0, 5, 128'(saved_next));
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic require(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("tb_hash: never exercised: %s", what);
    end
  endtask

  initial begin
    errors      = 0;
    throttle    = 30;
    driver_hold = 0;
    rst_n       = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    random_phase(RANDOM_PASSES / 2);
    reset_in_traffic();
    throttle = 0;
    random_phase(RANDOM_PASSES / 2);

    setup_tables();
    throttle = 20;
    fork
      table_worker(0, CHAIN_OPS);
      table_worker(1, CHAIN_OPS);
      table_worker(2, CHAIN_OPS);
      table_worker(3, CHAIN_OPS);
    join
    repeat (8) @(posedge clk);

    require(kind_seen[HASH_NEXT] > 0, "NEXT decision");
    require(kind_seen[HASH_REVISIT] > 0, "REVISIT decision");
    require(kind_seen[HASH_NEW_BUCKET] > 0, "NEW_BUCKET decision");
    require(corrupt_seen > 0, "corrupt NEXT pointer");
    require(version_wraps > 0, "version wrap");
    require(add_wraps > 0, "payload add wrap in a chain");
    require(beat1_writes > 0, "beat 1 write");
    require(back_to_back > 0, "back-to-back passes");
    foreach (op_results[r]) begin
      if (r inside {RES_HIT, RES_MISS, RES_INSERTED, RES_EXISTS, RES_CHAIN_LIMIT,
                    RES_TABLE_FULL, RES_POISON}) begin
        require(op_results[r] > 0, $sformatf("chain result code %0d", r));
      end
    end
    $display("tb_hash: %0d passes, chain results HIT %0d MISS %0d INSERTED %0d EXISTS %0d",
             passes_sent, op_results[RES_HIT], op_results[RES_MISS], op_results[RES_INSERTED],
             op_results[RES_EXISTS]);
    $display("tb_hash: CHAIN_LIMIT %0d TABLE_FULL %0d POISON %0d, NEXT %0d REVISIT %0d NEW %0d",
             op_results[RES_CHAIN_LIMIT], op_results[RES_TABLE_FULL], op_results[RES_POISON],
             kind_seen[HASH_NEXT], kind_seen[HASH_REVISIT], kind_seen[HASH_NEW_BUCKET]);

    if (errors != 0) $error("tb_hash failed");
    else $display("tb_hash passed");
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $error("tb_hash failed: time-out");
    $finish;
  end

endmodule
