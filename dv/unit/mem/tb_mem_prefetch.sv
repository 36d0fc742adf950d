// -----------------------------------------------------------------------------
// tb_mem_prefetch.sv : stream prefetcher unit test
// -----------------------------------------------------------------------------

module tb_mem_prefetch
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int SEED      = 7
);

  localparam int QUEUE_DEPTH = 2;
  localparam int QUIET = 48;
  localparam longint LINE_MASK = (64'd1 << LINE_ADDR_W) - 1;

  // Stream rules of the interface specification, restated for the model
  localparam int STREAMS = 8;
  localparam int TRAIN_REACH = 3;
  localparam int REACH_BACK = 8;
  localparam int REACH_AHEAD = 24;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  enable;
  logic [          3:0]                  distance;
  logic [NUM_BANKS-1:0]                  miss_valid;
  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] miss_line;
  logic [NUM_BANKS-1:0]                  pf_valid;
  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] pf_line;
  logic [NUM_BANKS-1:0]                  pf_ready;

  iv_mem_prefetch #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .distance  (distance),
      .miss_valid(miss_valid),
      .miss_line (miss_line),
      .pf_valid  (pf_valid),
      .pf_line   (pf_line),
      .pf_ready  (pf_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int checks;
  int cycle;

  always @(posedge clk) cycle++;

  // ===========================================================================
  // Received prefetches, per bank
  // ===========================================================================
  longint got[NUM_BANKS][$];

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rst_n && pf_valid[b] && pf_ready[b]) begin
        if (int'(pf_line[b] % NUM_BANKS) != b) begin
          $error("bank %0d offered line %h of bank %0d", b, pf_line[b], pf_line[b] % NUM_BANKS);
          errors++;
        end
        got[b].push_back(longint'(pf_line[b]));
      end
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================
  typedef struct {
    bit     valid;
    bit     confirmed;
    bit     descending;
    longint last;        // newest miss that moved the stream
    longint furthest;    // furthest line prefetched, or the last miss
    int     age;
  } stream_t;

  stream_t streams [  STREAMS];
  longint  expected[NUM_BANKS] [$];
  int      queued  [NUM_BANKS];
  int      dropped;

  function automatic void model_clear();
    for (int s = 0; s < STREAMS; s++) begin
      streams[s].valid      = 0;
      streams[s].confirmed  = 0;
      streams[s].descending = 0;
      streams[s].age        = s;
    end
  endfunction

  function automatic void model_touch(int s);
    for (int t = 0; t < STREAMS; t++) begin
      if (streams[t].age < streams[s].age) streams[t].age++;
    end
    streams[s].age = 0;
  endfunction

  function automatic bit in_reach(int s, longint line);
    longint d;
    d = line - streams[s].last;
    if (!streams[s].confirmed) return d >= -TRAIN_REACH && d <= TRAIN_REACH;
    if (streams[s].descending) return d >= -REACH_AHEAD && d <= REACH_BACK;
    return d >= -REACH_BACK && d <= REACH_AHEAD;
  endfunction

  // Lines from just past the furthest prefetch up to DISTANCE past the last
  // miss. With blocked[b] set, bank b takes no prefetch and keeps only what
  // fits its queue.
  function automatic void model_issue(int s, int lines_ahead, bit blocked[NUM_BANKS]);
    longint step;
    longint target;
    step   = streams[s].descending ? -1 : 1;
    target = streams[s].last + step * lines_ahead;
    while ((target - streams[s].furthest) * step > 0) begin
      int b;
      streams[s].furthest += step;
      b = int'(streams[s].furthest % NUM_BANKS);
      if (blocked[b] && queued[b] >= QUEUE_DEPTH) begin
        dropped++;
      end else begin
        expected[b].push_back(streams[s].furthest);
        if (blocked[b]) queued[b]++;
      end
    end
  endfunction

  function automatic void model_miss(longint line, int lines_ahead, bit blocked[NUM_BANKS]);
    int     hit;
    int     victim;
    longint d;
    longint forward;
    hit = -1;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (streams[s].valid && in_reach(s, line)) hit = s;
    end

    if (hit < 0) begin
      victim = -1;
      for (int s = STREAMS - 1; s >= 0; s--) if (!streams[s].valid) victim = s;
      if (victim < 0) begin
        for (int s = 0; s < STREAMS; s++) if (streams[s].age == STREAMS - 1) victim = s;
      end
      streams[victim].valid      = 1;
      streams[victim].confirmed  = 0;
      streams[victim].descending = 0;
      streams[victim].last       = line;
      streams[victim].furthest   = line;
      model_touch(victim);
      return;
    end

    model_touch(hit);
    d = line - streams[hit].last;
    if (!streams[hit].confirmed) begin
      if (d == 0) return;
      streams[hit].confirmed  = 1;
      streams[hit].descending = d < 0;
      streams[hit].last       = line;
      streams[hit].furthest   = line;
    end else begin
      forward = streams[hit].descending ? -d : d;
      if (forward <= 0) return;
      if ((line - streams[hit].furthest) * (streams[hit].descending ? -1 : 1) > 0) begin
        streams[hit].furthest = line;
      end
      streams[hit].last = line;
    end
    model_issue(hit, lines_ahead, blocked);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  bit no_block[NUM_BANKS];

  task automatic quiet(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send_miss(longint line);
    int b;
    b = int'(line % NUM_BANKS);
    @(negedge clk);
    miss_valid[b] = 1'b1;
    miss_line[b]  = LINE_ADDR_W'(line);
    @(negedge clk);
    miss_valid = '0;
  endtask

  // one miss, then wait until its prefetches are out, model alongside
  task automatic miss_blocked(longint line, bit blocked[NUM_BANKS]);
    model_miss(line, int'(distance), blocked);
    send_miss(line);
    quiet(QUIET);
  endtask

  task automatic miss(longint line);
    miss_blocked(line, no_block);
  endtask

  task automatic compare(string phase);
    for (int b = 0; b < NUM_BANKS; b++) begin
      checks++;
      if (got[b].size() != expected[b].size()) begin
        $error("%s: bank %0d received %0d prefetches, expected %0d", phase, b, got[b].size(),
               expected[b].size());
        errors++;
      end
      for (int i = 0; i < got[b].size() && i < expected[b].size(); i++) begin
        if (got[b][i] != expected[b][i]) begin
          $error("%s: bank %0d prefetch %0d is line %h, expected %h", phase, b, i, got[b][i],
                 expected[b][i]);
          errors++;
          break;
        end
      end
      got[b].delete();
      expected[b].delete();
    end
  endtask

  // Software writes PF_CTRL. Clearing ENABLE forgets every stream.
  task automatic set_ctrl(bit on, int lines_ahead);
    @(negedge clk);
    enable   = on;
    distance = 4'(lines_ahead);
    if (!on) model_clear();
    quiet(4);
  endtask

  task automatic restart(int lines_ahead);
    set_ctrl(1'b0, lines_ahead);
    set_ctrl(1'b1, lines_ahead);
  endtask

  function automatic longint random_base();
    return (longint'($urandom) << 1 | longint'($urandom_range(0, 1))) & (LINE_MASK >> 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic phase_ascending();
    longint a;
    restart(4);
    a = 64'h1_0000_0100;
    miss(a);
    miss(a + 1);
    miss(a + 6);
    miss(a + 8);
    miss(a + 7);
    miss(a + 30);
    miss(a + 31);
    compare("ascending");
  endtask

  task automatic phase_descending();
    longint a;
    restart(7);
    a = 64'h2_0000_0800;
    miss(a);
    miss(a - 2);
    miss(a - 10);
    miss(a - 9);
    miss(a - 40);
    miss(a - 41);
    compare("descending");
  endtask

  task automatic phase_off();
    longint a;
    restart(0);
    a = 64'h3_0000_0000;
    for (int i = 0; i < 6; i++) miss(a + i);
    compare("distance zero");

    set_ctrl(1'b0, 9);
    for (int i = 0; i < 6; i++) begin
      send_miss(a + 100 + i);
      quiet(QUIET);
    end
    compare("disabled");
  endtask

  // eight streams, then a ninth replaces the least recently used one
  task automatic phase_replace();
    longint base[10];
    restart(5);
    for (int s = 0; s < 10; s++) base[s] = 64'h0_8000_0000 + longint'(s) * 4096;
    for (int s = 0; s < 8; s++) begin
      miss(base[s]);
      miss(base[s] + 1);
    end
    for (int s = 1; s < 8; s++) miss(base[s] + 7);
    miss(base[8]);
    miss(base[8] + 1);
    miss(base[0] + 7);
    miss(base[0] + 8);
    miss(base[1] + 13);
    miss(base[9]);
    miss(base[9] - 1);
    compare("replacement");
  endtask

  // random streams, strides and jumps, one miss at a time
  task automatic phase_random(int count);
    longint pos[12];
    int     dir[12];
    restart(int'($urandom_range(1, 15)));
    for (int s = 0; s < 12; s++) begin
      pos[s] = random_base();
      dir[s] = ($urandom_range(0, 1) != 0) ? 1 : -1;
    end
    for (int i = 0; i < count; i++) begin
      int s;
      int pick;
      s    = int'($urandom_range(0, 11));
      pick = int'($urandom_range(0, 99));
      if (pick < 55) pos[s] += dir[s];
      else if (pick < 70) pos[s] += dir[s] * longint'($urandom_range(2, 20));
      else if (pick < 80) pos[s] -= dir[s] * longint'($urandom_range(1, 10));
      else if (pick < 85) pos[s] = random_base();
      else if (pick < 90) dir[s] = -dir[s];
      miss(pos[s]);
      if (pick >= 97) begin
        compare("random");
        restart(int'($urandom_range(0, 15)));
      end
    end
    compare("random");
  endtask

  // a bank that takes nothing keeps two prefetches, the rest are dropped
  task automatic phase_blocked();
    longint a;
    bit     blocked      [NUM_BANKS];
    int     drops_before;
    restart(15);
    a = 64'h0_9000_0003;
    for (int b = 0; b < NUM_BANKS; b++) begin
      blocked[b] = (b == 3) || (b == 6);
      queued[b]  = 0;
    end
    dropped      = 0;
    drops_before = int'(u_dut.drop_count);
    @(negedge clk);
    pf_ready[3] = 1'b0;
    pf_ready[6] = 1'b0;
    miss_blocked(a, blocked);
    miss_blocked(a + 1, blocked);
    miss_blocked(a + 16, blocked);
    miss_blocked(a + 17, blocked);
    @(negedge clk);
    pf_ready = '1;
    quiet(8);
    compare("blocked bank");
    checks++;
    if (int'(u_dut.drop_count) - drops_before != dropped) begin
      $error("blocked bank: %0d prefetches dropped, expected %0d",
             int'(u_dut.drop_count) - drops_before, dropped);
      errors++;
    end
  endtask

  // Misses every cycle, one bank at a time, so no sample is lost and every
  // update overlaps the next match. Each visit sends a stream's line twice
  // in a row, and the line moves one step every other visit, slow enough
  // that the prefetches keep ahead, so the model's lines are exact. Streams
  // interleave, so each bank is compared as a set.
  task automatic phase_interleaved(int count, int lines_ahead);
    longint pos        [8];
    int     dir        [8];
    longint sorted_got [$];
    longint sorted_exp [$];
    int     lines_seen;
    restart(lines_ahead);
    for (int s = 0; s < count; s++) begin
      pos[s] = 64'h0_b000_0000 + longint'(s) * 8192;
      dir[s] = (s % 2 == 0) ? 1 : -1;
    end
    for (int visit = 0; visit < 24; visit++) begin
      for (int s = 0; s < count; s++) begin
        int b;
        if (visit % 2 == 1) pos[s] += dir[s];
        b = int'(pos[s] % NUM_BANKS);
        repeat (2) begin
          model_miss(pos[s], lines_ahead, no_block);
          @(negedge clk);
          miss_valid    = '0;
          miss_valid[b] = 1'b1;
          miss_line[b]  = LINE_ADDR_W'(pos[s]);
        end
      end
    end
    @(negedge clk);
    miss_valid = '0;
    quiet(QUIET * 2);
    lines_seen = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      sorted_got = got[b];
      sorted_exp = expected[b];
      sorted_got.sort();
      sorted_exp.sort();
      lines_seen += sorted_exp.size();
      checks++;
      if (sorted_got != sorted_exp) begin
        $error("interleaved %0d: bank %0d received %0d prefetches, expected %0d, or other lines",
               count, b, sorted_got.size(), sorted_exp.size());
        errors++;
      end
      got[b].delete();
      expected[b].delete();
    end
    checks++;
    if (lines_seen == 0) begin
      $error("interleaved %0d: the model expects no prefetch", count);
      errors++;
    end
  endtask

  // Two new streams open in consecutive cycles while all eight are in use,
  // so the second victim is chosen while the first is being written.
  task automatic phase_back_to_back_open();
    longint base[12];
    restart(4);
    for (int s = 0; s < 12; s++) base[s] = 64'h0_c000_0000 + longint'(s) * 4096;
    for (int s = 0; s < 8; s++) begin
      miss(base[s]);
      miss(base[s] + 1);
    end
    for (int pair = 0; pair < 2; pair++) begin
      for (int k = 0; k < 2; k++) begin
        int b;
        model_miss(base[8+2*pair+k], int'(distance), no_block);
        b = int'(base[8+2*pair+k] % NUM_BANKS);
        @(negedge clk);
        miss_valid    = '0;
        miss_valid[b] = 1'b1;
        miss_line[b]  = LINE_ADDR_W'(base[8+2*pair+k]);
      end
      @(negedge clk);
      miss_valid = '0;
      quiet(QUIET);
    end
    // the newest streams first, before other opens can evict them
    for (int s = 11; s >= 0; s--) miss(base[s] + 2);
    compare("back-to-back open");
  endtask

  // A scan missing every cycle: samples may be lost, so only the rules that
  // hold regardless are checked. Nothing outside the scan's reach and nothing
  // twice, and the window of the final miss is complete.
  task automatic phase_scan(int lines);
    longint a;
    int     lines_ahead;
    bit     seen        [longint];
    int     total;
    restart(8);
    lines_ahead = 8;
    a    = 64'h0_a000_0000;
    for (int i = 0; i < lines; i++) begin
      @(negedge clk);
      miss_valid = '0;
      miss_valid[(a+i)%NUM_BANKS] = 1'b1;
      miss_line[(a+i)%NUM_BANKS] = LINE_ADDR_W'(a + i);
    end
    @(negedge clk);
    miss_valid = '0;
    quiet(QUIET * 2);
    total = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < got[b].size(); i++) begin
        longint line;
        line = got[b][i];
        total++;
        checks++;
        if (line < a + 2 || line > a + lines - 1 + lines_ahead) begin
          $error("scan: prefetch of line %h outside the scan", line);
          errors++;
        end
        if (seen.exists(line)) begin
          $error("scan: line %h prefetched twice", line);
          errors++;
        end
        seen[line] = 1;
      end
      got[b].delete();
    end
    for (int i = 0; i < lines_ahead; i++) begin
      checks++;
      if (!seen.exists(a + lines + i)) begin
        $error("scan: line %h of the last window not prefetched", a + lines + i);
        errors++;
      end
    end
    $display("scan of %0d lines: %0d prefetches", lines, total);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    void'($urandom(SEED));
    errors     = 0;
    checks     = 0;
    rst_n      = 1'b0;
    enable     = 1'b0;
    distance   = '0;
    miss_valid = '0;
    miss_line  = '0;
    pf_ready   = '1;
    model_clear();
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    phase_ascending();
    phase_descending();
    phase_off();
    phase_replace();
    phase_random(400);
    phase_blocked();
    phase_back_to_back_open();
    phase_interleaved(4, 6);
    phase_interleaved(8, 3);
    phase_scan(200);

    if (checks == 0) begin
      $error("no check ran");
      errors++;
    end
    if (errors == 0) $display("tb_mem_prefetch passed: %0d checks", checks);
    else $display("tb_mem_prefetch FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #(10 * 200000);
    $error("watchdog: bench did not finish");
    $finish;
  end

endmodule
