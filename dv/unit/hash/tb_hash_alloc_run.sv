// -----------------------------------------------------------------------------
// tb_hash_alloc_run.sv : overflow allocation tests for one bank
// -----------------------------------------------------------------------------

module tb_hash_alloc_run
  import iv_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_BANKS  = 8,
    parameter int SEED       = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam longint LINE_SPACE = 64'd1 << LINE_ADDR_W;
  localparam int RANDOM_CYCLES = 6000;

  // a written pointer reaches the free count three cycles later
  localparam int RECOUNT_CYCLES = 3;

  // a restarted table refuses allocation in the next cycle, while its free
  // count is loaded
  localparam int RELOAD_CYCLES = 1;

  // ===========================================================================
  // Unit under test
  // ===========================================================================
  logic rst_n;

  iv_cfg_if cfg ();
  iv_bump_if bump ();

  logic                   alloc_valid;
  logic [    TABLE_W-1:0] alloc_table;
  logic                   alloc_done;
  logic                   alloc_ok;
  logic [LINE_ADDR_W-1:0] alloc_line;
  logic                   start_valid;
  logic [    TABLE_W-1:0] start_table;
  logic                   finish_valid;
  logic [    TABLE_W-1:0] finish_table;
  logic [    TABLE_W-1:0] check_table;
  logic                   hold;

  iv_hash_alloc #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS (NUM_BANKS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bump        (bump),
      .alloc_valid (alloc_valid),
      .alloc_table (alloc_table),
      .alloc_done  (alloc_done),
      .alloc_ok    (alloc_ok),
      .alloc_line  (alloc_line),
      .start_valid (start_valid),
      .start_table (start_table),
      .finish_valid(finish_valid),
      .finish_table(finish_table),
      .check_table (check_table),
      .hold        (hold)
  );

  assign cfg.part_mask   = '0;
  assign cfg.req_class   = '0;
  assign cfg.quota       = '0;
  assign cfg.pf_enable   = 1'b0;
  assign cfg.pf_distance = '0;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Line addresses are held as plain integers and the rules are applied with
  // division and remainder, independently of the unit's shifts.
  longint m_base      [NUM_TABLES];
  longint m_lines     [NUM_TABLES];
  longint m_pointer   [NUM_TABLES];
  int     m_unfinished[NUM_TABLES];
  int     recount_wait[NUM_TABLES];
  int     reload_wait [NUM_TABLES];

  // A bank with no line at or above the base starts past the top.
  function automatic longint start_line(longint base);
    return base + ((BANK_INDEX - base) % NUM_BANKS + NUM_BANKS) % NUM_BANKS;
  endfunction

  // A region that passes the top of the line address space ends there. The
  // model's pointer is not wrapped, so one that has passed the top stays past
  // the region until it is restarted or written.
  function automatic longint region_end_of(int t);
    longint region_end;
    region_end = m_base[t] + m_lines[t];
    return region_end > LINE_SPACE ? LINE_SPACE : region_end;
  endfunction

  // lines of this bank in [pointer, end of region)
  function automatic longint free_of(int t);
    if (m_pointer[t] >= region_end_of(t)) return 0;
    return (region_end_of(t) - m_pointer[t] + NUM_BANKS - 1) / NUM_BANKS;
  endfunction

  // A table that refuses allocation counts as having no free line.
  function automatic bit hold_of(int t);
    return m_unfinished[t] != 0 && (reload_wait[t] != 0 || free_of(t) <= m_unfinished[t]);
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NUM_TABLES; t++) begin
      m_base[t]       = 0;
      m_lines[t]      = 0;
      m_pointer[t]    = BANK_INDEX;
      m_unfinished[t] = 0;
      recount_wait[t] = 0;
      reload_wait[t]  = 0;
    end
  endfunction

  // ===========================================================================
  // Cycle driver and checks
  // ===========================================================================
  // One cycle's inputs. The outputs of the cycle are checked against the
  // model before the model takes the cycle's updates.
  typedef struct {
    bit          alloc;
    int          alloc_t;
    bit          start;
    int          start_t;
    bit          finish;
    int          finish_t;
    int          check_t;
    int          read_t;
    bit          restart;
    int          restart_t;
    longint      restart_base;
    longint      restart_lines;
    bit          other_desc;
    int          other_t;
    bit          write_lo;
    bit          write_hi;
    int          write_t;
    logic [31:0] write_data;
  } cycle_t;

  bit     expect_done;
  bit     expect_ok;
  longint expect_line;
  int     checks;
  int     allocations;
  int     table_full;
  int     holds_seen;

  function automatic cycle_t idle_cycle();
    cycle_t c;
    c.alloc         = 0;
    c.alloc_t       = 0;
    c.start         = 0;
    c.start_t       = 0;
    c.finish        = 0;
    c.finish_t      = 0;
    c.check_t       = 0;
    c.read_t        = 0;
    c.restart       = 0;
    c.restart_t     = 0;
    c.restart_base  = 0;
    c.restart_lines = 0;
    c.other_desc    = 0;
    c.other_t       = 0;
    c.write_lo      = 0;
    c.write_hi      = 0;
    c.write_t       = 0;
    c.write_data    = '0;
    return c;
  endfunction

  task automatic fail(string text);
    $display("ERROR %m bank %0d of %0d: %s", BANK_INDEX, NUM_BANKS, text);
    errors++;
  endtask

  task automatic drive(cycle_t c);
    alloc_valid  = c.alloc;
    alloc_table  = TABLE_W'(c.alloc_t);
    start_valid  = c.start;
    start_table  = TABLE_W'(c.start_t);
    finish_valid = c.finish;
    finish_table = TABLE_W'(c.finish_t);
    check_table  = TABLE_W'(c.check_t);
    bump.read_table  = TABLE_W'(c.read_t);
    bump.write_lo    = c.write_lo;
    bump.write_hi    = c.write_hi;
    bump.write_table = TABLE_W'(c.write_t);
    bump.write_data  = c.write_data;
    cfg.ovf_reset    = '0;
    if (c.restart) begin
      cfg.ovf_reset[c.restart_t]          = 1'b1;
      cfg.desc[c.restart_t].ovf_base_line = LINE_ADDR_W'(c.restart_base);
      cfg.desc[c.restart_t].ovf_lines     = LINE_ADDR_W'(c.restart_lines);
    end
    if (c.other_desc) begin
      cfg.desc[c.other_t].enable         = 1'($urandom);
      cfg.desc[c.other_t].key16          = 1'($urandom);
      cfg.desc[c.other_t].chain_limit_m1 = 2'($urandom);
      cfg.desc[c.other_t].log2_buckets   = 5'($urandom);
      cfg.desc[c.other_t].base_line      = {2'($urandom), $urandom};
    end
  endtask

  // registered answer of the previous cycle's allocation
  task automatic check_answer();
    if (alloc_done !== expect_done) begin
      fail($sformatf("alloc_done %b, expected %b", alloc_done, expect_done));
    end else if (expect_done) begin
      checks++;
      if (alloc_ok !== expect_ok) begin
        fail($sformatf("alloc_ok %b, expected %b", alloc_ok, expect_ok));
      end else if (expect_ok && longint'(alloc_line) != expect_line) begin
        fail($sformatf("alloc_line %h, expected %h", alloc_line, expect_line));
      end
    end
  endtask

  task automatic check_outputs(cycle_t c);
    longint expected_read;
    expected_read = m_pointer[c.read_t] % LINE_SPACE;
    if (c.restart && c.restart_t == c.read_t) begin
      expected_read = start_line(c.restart_base) % LINE_SPACE;
    end
    checks++;
    if (longint'(bump.read_line) != expected_read) begin
      fail($sformatf(
           "table %0d pointer reads %h, expected %h", c.read_t, bump.read_line, expected_read));
    end
    if (recount_wait[c.check_t] == 0) begin
      checks++;
      if (hold !== hold_of(c.check_t)) begin
        fail($sformatf(
             "table %0d hold %b, expected %b (free %0d, unfinished %0d)",
             c.check_t,
             hold,
             hold_of(
                 c.check_t
             ),
             free_of(
                 c.check_t
             ),
             m_unfinished[c.check_t]
             ));
      end
      if (hold) holds_seen++;
    end
  endtask

  function automatic void model_step(cycle_t c);
    bit took;
    bit wrote;
    bit refused;
    refused = c.alloc && reload_wait[c.alloc_t] != 0;
    for (int t = 0; t < NUM_TABLES; t++) begin
      if (recount_wait[t] != 0) recount_wait[t]--;
      if (reload_wait[t] != 0) reload_wait[t]--;
    end

    // allocation answer
    expect_done = c.alloc;
    took        = 0;
    if (c.alloc) begin
      took        = !refused && m_pointer[c.alloc_t] < region_end_of(c.alloc_t);
      expect_ok   = took;
      expect_line = m_pointer[c.alloc_t] % LINE_SPACE;
      if (took) allocations++;
      else table_full++;
    end

    // pointers: restart, then register writes, then the allocation
    wrote = (c.write_lo || c.write_hi) && !(c.restart && c.restart_t == c.write_t);
    if (c.restart) begin
      m_base[c.restart_t]    = c.restart_base;
      m_lines[c.restart_t]   = c.restart_lines;
      m_pointer[c.restart_t] = start_line(c.restart_base);
      reload_wait[c.restart_t] = RELOAD_CYCLES;
    end
    if (wrote) m_pointer[c.write_t] = m_pointer[c.write_t] % LINE_SPACE;
    if (wrote && c.write_lo) begin
      m_pointer[c.write_t] = (m_pointer[c.write_t] & ~longint'('h3FF_FFFF)) |
          longint'(c.write_data[31:6]);
      m_pointer[c.write_t] = m_pointer[c.write_t] - (m_pointer[c.write_t] % NUM_BANKS) + BANK_INDEX;
    end
    if (wrote && c.write_hi) begin
      m_pointer[c.write_t] = (m_pointer[c.write_t] & longint'('h3FF_FFFF)) |
          (longint'(c.write_data[7:0]) << 26);
    end
    if (wrote) recount_wait[c.write_t] = RECOUNT_CYCLES;
    if (took && !(c.restart && c.restart_t == c.alloc_t) && !(wrote && c.write_t == c.alloc_t)) begin
      m_pointer[c.alloc_t] = m_pointer[c.alloc_t] + NUM_BANKS;
    end

    // unfinished updates
    if (c.start) m_unfinished[c.start_t]++;
    if (c.finish) m_unfinished[c.finish_t]--;
  endfunction

  task automatic cycle(cycle_t c);
    @(negedge clk);
    check_answer();
    drive(c);
    #1;
    check_outputs(c);
    model_step(c);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) cycle(idle_cycle());
  endtask

  // ===========================================================================
  // Building blocks
  // ===========================================================================
  task automatic restart_table(int t, longint base, longint lines);
    cycle_t c;
    c               = idle_cycle();
    c.restart       = 1;
    c.restart_t     = t;
    c.restart_base  = base;
    c.restart_lines = lines;
    c.read_t        = t;
    c.check_t       = t;
    cycle(c);
  endtask

  task automatic allocate(int t);
    cycle_t c;
    c         = idle_cycle();
    c.alloc   = 1;
    c.alloc_t = t;
    c.read_t  = t;
    c.check_t = t;
    cycle(c);
  endtask

  task automatic write_pointer(int t, longint line);
    cycle_t c;
    c            = idle_cycle();
    c.write_lo   = 1;
    c.write_t    = t;
    c.read_t     = t;
    c.write_data = {line[25:0], 6'($urandom)};
    cycle(c);
    c.write_lo   = 0;
    c.write_hi   = 1;
    c.write_data = {$urandom, line[33:26]};
    cycle(c);
  endtask

  // a region placed so that it ends inside the line address space
  function automatic longint random_base(longint lines);
    longint limit;
    limit = LINE_SPACE - lines - 2 * NUM_BANKS;
    unique case ($urandom % 4)
      0: return longint'($urandom % 64);
      1: return longint'({$urandom, $urandom} >> 1) % limit;
      2: return limit - longint'($urandom % 64);
      default: return longint'($urandom) % limit;
    endcase
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    for (int t = 0; t < NUM_TABLES; t++) cfg.desc[t] = '0;
    drive(idle_cycle());
    repeat (cycles) @(negedge clk);
    @(posedge clk);
    #2;
    rst_n = 1'b1;
    model_reset();
    expect_done = 0;
  endtask

  // every table reads its reset value and refuses allocation
  task automatic test_reset_values();
    for (int t = 0; t < NUM_TABLES; t++) begin
      allocate(t);
    end
    idle(1);
  endtask

  task automatic test_start_lines();
    longint bases[$];
    bases = '{
        0,
        1,
        NUM_BANKS - 1,
        NUM_BANKS,
        NUM_BANKS + 1,
        2 * NUM_BANKS - 1,
        'h3FF_FFFF,
        'h400_0000,
        'h3_FFFF_FFC0,
        LINE_SPACE - 1,
        LINE_SPACE - NUM_BANKS
    };
    for (int i = 0; i < 40; i++) bases.push_back(random_base(0));
    foreach (bases[i]) begin
      restart_table(i % NUM_TABLES, bases[i], 0);
      for (int t = 0; t < NUM_TABLES; t++) begin
        cycle_t c;
        c        = idle_cycle();
        c.read_t = t;
        cycle(c);
      end
    end
  endtask

  // the bank's share of small regions, then TABLE_FULL with the pointer kept
  task automatic test_exhaustion();
    longint base;
    for (longint lines = 0; lines <= 3 * NUM_BANKS + 1; lines++) begin
      base = random_base(lines);
      restart_table(int'(lines) % NUM_TABLES, base, lines);
      repeat (int'(free_of(int'(lines) % NUM_TABLES)) + 3) allocate(int'(lines) % NUM_TABLES);
      idle(1);
    end
  endtask

  // Regions whose end passes the top of the line address space: every bank
  // takes its lines up to the top and none at line 0, then a written pointer
  // is counted against the clamped end.
  task automatic test_past_the_top();
    longint starts[$];
    longint lines;
    int     t;
    starts = '{1, NUM_BANKS - 1, NUM_BANKS, NUM_BANKS + 1, 3 * NUM_BANKS + 1, 'h40};
    foreach (starts[i]) begin
      t = i % NUM_TABLES;
      lines = starts[i] + 1 + longint'($urandom % (8 * NUM_BANKS));
      restart_table(t, LINE_SPACE - starts[i], lines);
      repeat (int'(free_of(t)) + 3) allocate(t);
      idle(1);
    end
    restart_table(7, LINE_SPACE - 4 * NUM_BANKS, 'h3_0000_0000);
    repeat (6) allocate(7);
    write_pointer(7, LINE_SPACE - 2 * NUM_BANKS);
    idle(RECOUNT_CYCLES);
    repeat (4) allocate(7);
    write_pointer(7, 'h100);
    idle(RECOUNT_CYCLES);
    repeat (3) allocate(7);
  endtask

  // only a restart moves the pointer back, other descriptor fields leave it
  task automatic test_restart_only();
    cycle_t c;
    restart_table(5, 'h1000 + BANK_INDEX, 40 * NUM_BANKS);
    repeat (7) allocate(5);
    for (int i = 0; i < 12; i++) begin
      c            = idle_cycle();
      c.other_desc = 1;
      c.other_t    = 5;
      c.read_t     = 5;
      cycle(c);
    end
    repeat (3) allocate(5);
    restart_table(5, 'h2000 + 3, 16 * NUM_BANKS);
    repeat (4) allocate(5);
    restart_table(5, 'h2000 + 3, 16 * NUM_BANKS);
    repeat (20) allocate(5);
  endtask

  // pointers written over the register bus, read back and used
  task automatic test_register_access();
    longint line;
    restart_table(2, 'h8000, 64 * NUM_BANKS);
    for (int i = 0; i < 60; i++) begin
      unique case (i % 4)
        0: line = longint'({$urandom, $urandom} >> 1) % LINE_SPACE;
        1: line = 'h8000 + longint'($urandom % (64 * NUM_BANKS + 8));
        2: line = 'h8000 + 64 * NUM_BANKS - longint'($urandom % (3 * NUM_BANKS));
        default: line = 'h8000 - longint'($urandom % (2 * NUM_BANKS));
      endcase
      write_pointer(2, line);
      idle(RECOUNT_CYCLES);
      repeat (4) allocate(2);
    end

    // a write in the cycle of a restart loses to the restart
    begin
      cycle_t c;
      c               = idle_cycle();
      c.restart       = 1;
      c.restart_t     = 9;
      c.restart_base  = 'h40;
      c.restart_lines = 8 * NUM_BANKS;
      c.write_lo      = 1;
      c.write_t       = 9;
      c.write_data    = $urandom;
      c.read_t        = 9;
      cycle(c);
      idle(RECOUNT_CYCLES);
      repeat (10) allocate(9);
    end

    // Allocations while the count is rebuilt, with both counts above zero.
    // The rebuilt count must take off the allocation of its own cycle.
    begin
      cycle_t c;
      restart_table(3, 'h4000, 40 * NUM_BANKS);
      c         = idle_cycle();
      c.start   = 1;
      c.start_t = 3;
      cycle(c);
      c            = idle_cycle();
      c.write_lo   = 1;
      c.write_t    = 3;
      c.write_data = 32'(('h4000 + 37 * NUM_BANKS) << 6);
      cycle(c);
      repeat (RECOUNT_CYCLES) allocate(3);
      for (int i = 0; i < 4; i++) begin
        c         = idle_cycle();
        c.check_t = 3;
        c.read_t  = 3;
        cycle(c);
      end
      allocate(3);
      allocate(3);
      c          = idle_cycle();
      c.finish   = 1;
      c.finish_t = 3;
      c.check_t  = 3;
      cycle(c);
    end
  endtask

  // hold follows free lines against unfinished updates
  task automatic test_hold();
    cycle_t c;
    restart_table(7, 'h100, 3 * NUM_BANKS);
    for (int step = 0; step < 12; step++) begin
      c         = idle_cycle();
      c.check_t = 7;
      c.read_t  = 7;
      c.start   = m_unfinished[7] < MAX_MSHRS;
      c.start_t = 7;
      cycle(c);
    end
    repeat (2) allocate(7);
    for (int step = 0; step < 12; step++) begin
      c          = idle_cycle();
      c.check_t  = 7;
      c.finish   = m_unfinished[7] > 0;
      c.finish_t = 7;
      c.start    = (step % 3) == 0;
      c.start_t  = 7;
      cycle(c);
    end

    // start and finish of one table in one cycle
    for (int step = 0; step < 8; step++) begin
      c          = idle_cycle();
      c.check_t  = 7;
      c.start    = 1;
      c.start_t  = 7;
      c.finish   = m_unfinished[7] > 0;
      c.finish_t = 7;
      cycle(c);
    end
    while (m_unfinished[7] > 0) begin
      c          = idle_cycle();
      c.check_t  = 7;
      c.finish   = 1;
      c.finish_t = 7;
      cycle(c);
    end
  endtask

  // every input at random, within the rules the bank keeps
  task automatic test_random(int cycles);
    cycle_t c;
    int     starts_left;
    for (int i = 0; i < cycles; i++) begin
      c         = idle_cycle();
      c.check_t = $urandom % NUM_TABLES;
      c.read_t  = $urandom % NUM_TABLES;
      if ($urandom % 100 < 60) begin
        c.alloc_t = $urandom % 4;
        c.alloc   = recount_wait[c.alloc_t] == 0;
      end
      if ($urandom % 100 < 30) begin
        c.start_t = $urandom % 4;
        c.start   = m_unfinished[c.start_t] < MAX_MSHRS;
      end
      if ($urandom % 100 < 30) begin
        c.finish_t  = $urandom % 4;
        starts_left = m_unfinished[c.finish_t];
        if (c.start && c.start_t == c.finish_t) starts_left++;
        c.finish = starts_left > 0;
      end
      if ($urandom % 100 < 3) begin
        c.restart       = 1;
        c.restart_t     = $urandom % 4;
        c.restart_lines = ($urandom % 4 == 0) ? longint'($urandom) : longint'($urandom % 80);
        c.restart_base  = random_base(c.restart_lines);
      end
      if ($urandom % 100 < 3) begin
        c.other_desc = 1;
        c.other_t    = $urandom % NUM_TABLES;
      end
      if ($urandom % 100 < 2) begin
        c.write_t = 8 + $urandom % 8;
        c.write_lo = $urandom % 2;
        c.write_hi = !c.write_lo || ($urandom % 2);
        c.write_data = $urandom;
      end
      cycle(c);
    end
    while (1) begin
      bit busy;
      busy = 0;
      for (int t = 0; t < NUM_TABLES; t++) busy |= m_unfinished[t] != 0;
      if (!busy) break;
      c = idle_cycle();
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (m_unfinished[t] != 0) begin
          c.finish   = 1;
          c.finish_t = t;
        end
      end
      cycle(c);
    end
  endtask

  // block reset in the middle of traffic, then an allocation in the first
  // cycle after it ends
  task automatic test_reset_mid_traffic();
    fork
      test_random(200);
      begin
        repeat (50 + $urandom % 100) @(posedge clk);
      end
    join_any
    disable fork;
    apply_reset(5);
    allocate(0);
    for (int t = 0; t < NUM_TABLES; t++) begin
      cycle_t c;
      c         = idle_cycle();
      c.read_t  = t;
      c.check_t = t;
      cycle(c);
    end
    restart_table(0, 'h300, 4 * NUM_BANKS);
    repeat (6) allocate(0);
  endtask

  initial begin
    errors      = 0;
    checks      = 0;
    allocations = 0;
    table_full  = 0;
    holds_seen  = 0;
    done        = 1'b0;
    rst_n       = 1'b0;
    void'($urandom(SEED));
    apply_reset(4);

    test_reset_values();
    test_start_lines();
    test_exhaustion();
    test_past_the_top();
    test_restart_only();
    test_register_access();
    test_hold();
    test_random(RANDOM_CYCLES);
    test_reset_mid_traffic();
    test_random(RANDOM_CYCLES / 4);
    idle(2);

    if (allocations == 0 || table_full == 0 || holds_seen == 0) begin
      fail($sformatf(
           "coverage short: %0d allocations, %0d TABLE_FULL, %0d holds",
           allocations,
           table_full,
           holds_seen
           ));
    end
    $display(
        "tb_hash_alloc_run bank %0d of %0d: %0d checks, %0d allocations, %0d TABLE_FULL, %0d errors",
        BANK_INDEX, NUM_BANKS, checks, allocations, table_full, errors);
    done = 1'b1;
  end

endmodule
