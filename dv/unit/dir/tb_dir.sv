// -----------------------------------------------------------------------------
// tb_dir.sv : directory decision and snoop engine testbench
// -----------------------------------------------------------------------------

module tb_dir;
  import iv_pkg::*;
  import tb_dir_ref_pkg::*;

  parameter int NUM_PORTS = 16;
  parameter int NUM_MSHRS = 16;
  parameter int CYCLES = 20000;
  parameter int TABLE_PORTS = 4;
  parameter int LINES = 48;
  parameter int MAX_OUTSTANDING = 32;

  localparam int DRAIN_LIMIT = 20000;
  localparam int APPLY_VECTORS = 20000;

  typedef struct {
    int                     entry;
    int                     port;
    logic [LINE_ADDR_W-1:0] line;
    iv_mesi_e               state;
    longint                 due;
    logic [BEAT_W-1:0]      data[2];
  } answer_t;

  typedef struct {
    logic              beat;
    logic [BEAT_W-1:0] data;
  } data_beat_t;

  logic clk;
  logic rst_n;

  iv_dir_if dir ();
  iv_bank_xbar_if xbar ();

  iv_dir #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_dir (
      .clk  (clk),
      .rst_n(rst_n),
      .dir  (dir),
      .xbar (xbar)
  );

  iv_dir_in_t     decide_in;
  iv_dir_out_t    decide_out;
  iv_line_state_t apply_state;
  iv_snoop_job_t  apply_job;
  iv_snoop_done_t apply_done;
  iv_line_state_t apply_next;

  iv_dir_decide u_decide (
      .in (decide_in),
      .out(decide_out)
  );

  iv_dir_decide_chk u_decide_chk (
      .in     (decide_in),
      .out    (decide_out),
      .discard(1'b0)
  );

  iv_dir_apply u_apply (
      .state(apply_state),
      .job  (apply_job),
      .done (apply_done),
      .next (apply_next)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int table_checks = 0;
  int apply_checks = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  // ---------------------------------------------------------------------------
  // Decision table, exhaustive over TABLE_PORTS ports
  // ---------------------------------------------------------------------------
  function automatic bit same_decision(iv_dir_out_t got, iv_dir_out_t want);
    if (got.snoop != want.snoop || got.respond != want.respond) return 0;
    if (got.with_data != want.with_data || got.take_data != want.take_data) return 0;
    if (got.state_write != want.state_write) return 0;
    if (want.snoop && (got.snoop_kind != want.snoop_kind || got.targets != want.targets)) return 0;
    if (!want.snoop && got.targets != '0) return 0;
    if (want.respond && got.grant != want.grant) return 0;
    if (want.state_write && got.next_state != want.next_state) return 0;
    return 1;
  endfunction

  task automatic check_table();
    iv_opcode_e              op;
    iv_dir_out_t             want;
    logic        [SRC_W-1:0] sources[$];

    op = op.first();
    forever begin
      // engine opcodes come from engines, the others from the host port or
      // the bank's own agents
      sources.delete();
      if (op <= OP_ATOMIC) begin
        for (int s = 0; s < TABLE_PORTS; s++) sources.push_back(SRC_W'(s));
      end else begin
        sources.push_back(SRC_IO);
        sources.push_back(SRC_PREFETCH);
      end
      foreach (sources[s]) begin
        for (int sharers = 0; sharers < (1 << TABLE_PORTS); sharers++) begin
          for (int flags = 0; flags < 16; flags++) begin
            decide_in                 = '0;
            decide_in.opcode          = op;
            decide_in.src             = sources[s];
            decide_in.hit             = flags[0];
            decide_in.state.exclusive = flags[1];
            decide_in.state.dirty     = flags[2];
            decide_in.state.pinned    = flags[3];
            decide_in.state.sharers   = MAX_PORTS'(sharers);
            decide_in.state.pin_index = PIN_INDEX_W'($urandom);
            // the unique flag always names exactly one holder
            if (decide_in.state.exclusive && !$onehot(decide_in.state.sharers)) continue;
            #1;
            want = decide(decide_in);
            table_checks++;
            if (!same_decision(decide_out, want)) begin
              fail($sformatf(
                   "decide %s src %0d sharers %b excl %0b dirty %0b pinned %0b hit %0b: got %p want %p",
                   op.name(),
                   sources[s],
                   sharers[TABLE_PORTS-1:0],
                   flags[1],
                   flags[2],
                   flags[3],
                   flags[0],
                   decide_out,
                   want
                   ));
            end
          end
        end
      end
      if (op == op.last()) break;
      op = op.next();
    end
  endtask

  task automatic check_apply();
    iv_line_state_t want;
    for (int i = 0; i < APPLY_VECTORS; i++) begin
      apply_state = iv_line_state_t'({$urandom, $urandom});
      apply_job   = iv_snoop_job_t'({$urandom, $urandom});
      apply_done  = iv_snoop_done_t'({$urandom, $urandom});
      #1;
      want = apply(apply_state, apply_job, apply_done);
      apply_checks++;
      if (apply_next != want) fail($sformatf("apply: got %p want %p", apply_next, want));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Snoop engine, random traffic
  // ---------------------------------------------------------------------------
  longint                       now = 0;
  bit                           generate_traffic = 0;

  int                           committed_count            [NUM_PORTS];
  int                           delivered_count            [NUM_PORTS];
  longint                       deliver_due                [NUM_PORTS] [        $];

  bit                           live                       [NUM_MSHRS];
  logic       [LINE_ADDR_W-1:0] live_line                  [NUM_MSHRS];
  iv_snoop_e                    live_kind                  [NUM_MSHRS];
  logic       [  NUM_PORTS-1:0] live_targets               [NUM_MSHRS];
  logic       [  NUM_PORTS-1:0] snooped                    [NUM_MSHRS];
  logic       [  NUM_PORTS-1:0] answered                   [NUM_MSHRS];
  logic       [  NUM_PORTS-1:0] expect_held                [NUM_MSHRS];
  bit                           expect_dirty               [NUM_MSHRS];
  int                           expect_port                [NUM_MSHRS];
  int                           snapshot                   [NUM_MSHRS] [NUM_PORTS];
  data_beat_t                   expect_data                [NUM_MSHRS] [        $];

  answer_t                      answers                    [        $];
  answer_t                      sending;
  bit                           sending_valid = 0;
  int                           sending_beat = 0;

  int                           stat_jobs = 0;
  int                           stat_done = 0;
  int                           stat_snoops = 0;
  int                           stat_waited = 0;
  int                           stat_partial = 0;
  int                           stat_m = 0;
  int                           stat_answer_stall = 0;
  int                           stat_same_cycle_commit = 0;
  int                           data_stall_phase = 0;

  function automatic int find_job(logic [LINE_ADDR_W-1:0] line);
    for (int e = 0; e < NUM_MSHRS; e++) if (live[e] && live_line[e] == line) return e;
    return -1;
  endfunction

  function automatic iv_mesi_e pick_answer(int entry, bit m_allowed);
    int r = $urandom_range(0, 99);
    if (m_allowed && r < 35) return MESI_M;
    if (r < 55) return MESI_I;
    if (r < 80) return MESI_S;
    return MESI_E;
  endfunction

  // outcomes of the previous cycle's drive
  task automatic observe();
    // busy mirrors the jobs in flight
    for (int e = 0; e < NUM_MSHRS; e++) begin
      bit want = live[e] && !(dir.done_valid && int'(dir.done.entry) == e);
      if (dir.busy[e] != want) fail($sformatf("busy[%0d] = %0b, want %0b", e, dir.busy[e], want));
    end

    // snoop issue, checked against deliveries seen before this edge
    if (xbar.snp_valid && xbar.snp_ready) begin
      int e = find_job(xbar.snp_req.line);
      logic [NUM_PORTS-1:0] t = xbar.snp_req.targets[NUM_PORTS-1:0];
      stat_snoops++;
      if (e < 0) fail($sformatf("snoop for line %h with no job", xbar.snp_req.line));
      else begin
        bit m_given = 0;
        if (xbar.snp_req.kind != live_kind[e]) fail("snoop kind differs from the job");
        if ((t & ~(live_targets[e] & ~snooped[e])) != '0)
          fail($sformatf("snoop targets %b not pending", t));
        if (t == '0) fail("snoop with no target");
        if ((snooped[e] | t) != live_targets[e]) stat_partial++;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (expect_dirty[e]) m_given = 1;
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!t[p]) continue;
          if (delivered_count[p] < snapshot[e][p])
            fail($sformatf(
                 "snoop to port %0d overtakes a response (delivered %0d, snapshot %0d)",
                 p,
                 delivered_count[p],
                 snapshot[e][p]
                 ));
          begin
            answer_t a;
            a.entry   = e;
            a.port    = p;
            a.line    = live_line[e];
            a.state   = pick_answer(e, !m_given);
            a.due     = now + $urandom_range(1, 40);
            a.data[0] = {8{$urandom}};
            a.data[1] = {8{$urandom}};
            if (a.state == MESI_M) begin
              data_beat_t b;
              m_given         = 1;
              expect_dirty[e] = 1;
              expect_port[e]  = p;
              stat_m++;
              b.beat = 0;
              b.data = a.data[0];
              expect_data[e].push_back(b);
              b.beat = 1;
              b.data = a.data[1];
              expect_data[e].push_back(b);
            end
            if (live_kind[e] == SNP_DOWNGRADE && a.state != MESI_I) expect_held[e][p] = 1'b1;
            answers.push_back(a);
          end
        end
        snooped[e] |= t;
      end
    end

    // answers
    if (xbar.snpr_valid && !xbar.snpr_ready) stat_answer_stall++;
    if (xbar.snpr_valid && xbar.snpr_ready) begin
      if (sending.state == MESI_M && sending_beat == 0) sending_beat = 1;
      else begin
        answered[sending.entry][sending.port] = 1'b1;
        sending_valid = 0;
      end
    end

    // data to the bank
    if (dir.data_valid && dir.data_ready) begin
      int e = int'(dir.data.entry);
      if (e >= NUM_MSHRS || expect_data[e].size() == 0)
        fail($sformatf("unexpected data for entry %0d", e));
      else begin
        data_beat_t b = expect_data[e].pop_front();
        if (dir.data.beat != b.beat || dir.data.data != b.data)
          fail($sformatf("data for entry %0d beat %0d differs", e, b.beat));
      end
    end

    // job outcome
    if (dir.done_valid) begin
      int e = int'(dir.done.entry);
      if (e >= NUM_MSHRS || !live[e]) fail($sformatf("outcome for idle entry %0d", e));
      else begin
        if (answered[e] != live_targets[e])
          fail($sformatf("entry %0d done before every answer", e));
        if (expect_data[e].size() != 0) fail($sformatf("entry %0d done before its data", e));
        if (dir.done.still_held != MAX_PORTS'(expect_held[e]))
          fail($sformatf("entry %0d still_held %b want %b", e, dir.done.still_held, expect_held[e]
               ));
        if (dir.done.dirty != expect_dirty[e]) fail($sformatf("entry %0d dirty flag", e));
        if (expect_dirty[e] && int'(dir.done.data_port) != expect_port[e])
          fail($sformatf("entry %0d data port %0d want %0d", e, dir.done.data_port, expect_port[e]
               ));
        live[e] = 0;
        stat_done++;
      end
    end

    // new job and commits, snapshot first
    if (dir.job_valid && !dir.job_ready) fail("job refused for a free entry");
    if (dir.job_valid && dir.job_ready) begin
      int e = int'(dir.job.entry);
      live[e]         = 1;
      live_line[e]    = dir.job.line;
      live_kind[e]    = dir.job.kind;
      live_targets[e] = dir.job.targets[NUM_PORTS-1:0];
      snooped[e]      = '0;
      answered[e]     = '0;
      expect_held[e]  = '0;
      expect_dirty[e] = 0;
      expect_port[e]  = 0;
      stat_jobs++;
      if (dir.commit_valid && dir.job.targets[dir.commit_port]) stat_same_cycle_commit++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        snapshot[e][p] = committed_count[p] + int'(dir.commit_valid && int'(dir.commit_port) == p);
        if (live_targets[e][p] && snapshot[e][p] != delivered_count[p]) stat_waited++;
      end
    end
    if (dir.commit_valid) begin
      int p = int'(dir.commit_port);
      longint last = deliver_due[p].size() ? deliver_due[p][$] : now;
      committed_count[p]++;
      deliver_due[p].push_back((last > now ? last : now) + $urandom_range(1, 12));
    end
    for (int p = 0; p < NUM_PORTS; p++) if (xbar.delivered[p]) delivered_count[p]++;
  endtask

  // next cycle's inputs
  task automatic drive();
    // commits
    dir.commit_valid <= 1'b0;
    if (generate_traffic && $urandom_range(0, 99) < 45) begin
      int p = $urandom_range(0, NUM_PORTS - 1);
      if (committed_count[p] - delivered_count[p] < MAX_OUTSTANDING) begin
        dir.commit_valid <= 1'b1;
        dir.commit_port  <= PORT_W'(p);
      end
    end

    // deliveries, in order per port
    for (int p = 0; p < NUM_PORTS; p++) begin
      xbar.delivered[p] <= 1'b0;
      if (deliver_due[p].size() && deliver_due[p][0] <= now) begin
        void'(deliver_due[p].pop_front());
        xbar.delivered[p] <= 1'b1;
      end
    end

    // jobs
    if (!dir.job_valid || dir.job_ready) begin
      dir.job_valid <= 1'b0;
      if (generate_traffic && $urandom_range(0, 99) < 30) begin
        int e = $urandom_range(0, NUM_MSHRS - 1);
        logic [LINE_ADDR_W-1:0] line = LINE_ADDR_W'($urandom_range(0, LINES - 1)) << 3;
        line[2:0] = 3'($urandom);
        if (!live[e] && find_job(line) < 0) begin
          iv_snoop_job_t j;
          int shape = $urandom_range(0, 9);
          j.entry   = MSHR_W'(e);
          j.line    = line;
          j.kind    = iv_snoop_e'($urandom_range(0, 1));
          j.targets = '0;
          if (shape == 0) j.targets[NUM_PORTS-1:0] = '1;
          else if (shape == 1) j.targets = '0;
          else if (shape < 5) j.targets[$urandom_range(0, NUM_PORTS-1)] = 1'b1;
          else j.targets[NUM_PORTS-1:0] = NUM_PORTS'({$urandom});
          dir.job_valid <= 1'b1;
          dir.job       <= j;
        end
      end
    end

    // snoop path readiness
    xbar.snp_ready <= ($urandom_range(0, 99) < 70);

    // answers: pick any due one, hold it until taken
    if (!sending_valid) begin
      foreach (answers[i]) begin
        if (answers[i].due <= now && $urandom_range(0, 3) != 0) begin
          sending       = answers[i];
          sending_valid = 1;
          sending_beat  = 0;
          answers.delete(i);
          break;
        end
      end
    end
    xbar.snpr_valid <= sending_valid;
    if (sending_valid) begin
      iv_snp_rsp_beat_t b;
      b.port  = PORT_W'(sending.port);
      b.line  = sending.line;
      b.state = sending.state;
      b.beat  = 1'(sending_beat);
      b.last  = (sending.state != MESI_M) || (sending_beat == 1);
      b.data  = (sending.state == MESI_M) ? sending.data[sending_beat] : '0;
      xbar.snpr_beat <= b;
    end

    // bank drain, with long stalls that fill the data buffer
    if (data_stall_phase > 0) data_stall_phase--;
    else if ($urandom_range(0, 199) == 0) data_stall_phase = $urandom_range(10, 60);
    dir.data_ready <= (data_stall_phase == 0) && ($urandom_range(0, 99) < 60);
  endtask

  function automatic bit idle();
    bit any = 0;
    for (int e = 0; e < NUM_MSHRS; e++) any |= live[e];
    for (int p = 0; p < NUM_PORTS; p++) any |= (deliver_due[p].size() != 0);
    return !any && answers.size() == 0 && !sending_valid && !dir.job_valid;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int drain;

    rst_n            = 1'b0;
    dir.commit_valid = 1'b0;
    dir.commit_port  = '0;
    dir.job_valid    = 1'b0;
    dir.job          = '0;
    dir.data_ready   = 1'b0;
    xbar.delivered   = '0;
    xbar.snp_ready   = 1'b0;
    xbar.snpr_valid  = 1'b0;
    xbar.snpr_beat   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      committed_count[p] = 0;
      delivered_count[p] = 0;
    end
    for (int e = 0; e < NUM_MSHRS; e++) live[e] = 0;

    check_table();
    check_apply();
    $display("decision table: %0d cases, apply: %0d vectors", table_checks, apply_checks);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    generate_traffic = 1;
    repeat (CYCLES) begin
      @(posedge clk);
      now++;
      observe();
      drive();
    end

    generate_traffic = 0;
    drain = 0;
    while (!idle() && drain < DRAIN_LIMIT) begin
      @(posedge clk);
      now++;
      drain++;
      observe();
      drive();
    end
    if (!idle()) fail("engine did not drain");

    $display(
        "jobs %0d done %0d snoops %0d waited %0d partial %0d M %0d answer stalls %0d same-cycle commits %0d",
        stat_jobs, stat_done, stat_snoops, stat_waited, stat_partial, stat_m, stat_answer_stall,
        stat_same_cycle_commit);
    if (stat_jobs == 0 || stat_done != stat_jobs) fail("jobs not all completed");
    if (stat_waited == 0) fail("no job had to wait for a delivery");
    if (stat_partial == 0) fail("no snoop went to part of a job's targets");
    if (stat_m == 0) fail("no M answer");
    if (stat_answer_stall == 0) fail("answers were never back-pressured");
    if (stat_same_cycle_commit == 0) fail("no commit in the cycle of a job");

    if (errors != 0) begin
      $display("tb_dir: 0 passed, 1 failed (%0d errors)", errors);
      $fatal(1, "tb_dir failed");
    end
    $display("tb_dir: 1 passed, 0 failed");
    $finish;
  end

endmodule
