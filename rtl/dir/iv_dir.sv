// -----------------------------------------------------------------------------
// iv_dir.sv : per-bank snoop issue and collection engine
// -----------------------------------------------------------------------------

module iv_dir
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_MSHRS = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    iv_dir_if.dir         dir,
    iv_bank_xbar_if.snoop xbar
);

  // At most 32 responses from one bank to one port are outstanding (one per
  // request ID), so committed minus delivered stays within 0..32. Six bits keep
  // every count a waiting job sees before its snapshot distinct from the
  // snapshot itself, which five bits would not do at exactly 32.
  localparam int COUNT_W = 6;
  localparam int DATA_DEPTH = 4;
  localparam int BEATS_W = $clog2(DATA_DEPTH + 1);
  localparam int ENTRY_W = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1;
  localparam int DATA_W = $bits(iv_snoop_data_t);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NUM_PORTS-1:0] ports_t;

  // ---------------------------------------------------------------------------
  // Per-port response counters
  // ---------------------------------------------------------------------------
  count_t committed_q[NUM_PORTS];
  count_t delivered_q[NUM_PORTS];
  ports_t commit_now;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign commit_now[p] = dir.commit_valid && (dir.commit_port == PORT_W'(p));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        committed_q[p] <= '0;
        delivered_q[p] <= '0;
      end else begin
        if (commit_now[p]) committed_q[p] <= committed_q[p] + 1'b1;
        if (xbar.delivered[p]) delivered_q[p] <= delivered_q[p] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job table, one entry per transaction entry
  // ---------------------------------------------------------------------------
  logic                                      valid_q         [NUM_MSHRS];
  logic           [         LINE_ADDR_W-1:0] line_q          [NUM_MSHRS];
  iv_snoop_e                                 kind_q          [NUM_MSHRS];
  ports_t                                    pending_q       [NUM_MSHRS];
  ports_t                                    awaiting_q      [NUM_MSHRS];
  ports_t                                    reached_q       [NUM_MSHRS];
  count_t                                    snapshot_q      [NUM_MSHRS] [NUM_PORTS];
  ports_t                                    still_held_q    [NUM_MSHRS];
  logic                                      dirty_q         [NUM_MSHRS];
  logic           [              PORT_W-1:0] data_port_q     [NUM_MSHRS];
  logic           [             BEATS_W-1:0] data_beats_q    [NUM_MSHRS];

  ports_t                                    eligible        [NUM_MSHRS];
  logic           [           NUM_MSHRS-1:0] accept;
  logic           [           NUM_MSHRS-1:0] issue_request;
  logic           [           NUM_MSHRS-1:0] issue_grant;
  logic           [           NUM_MSHRS-1:0] answer_match;
  logic           [           NUM_MSHRS-1:0] data_push_hit;
  logic           [           NUM_MSHRS-1:0] data_pop_hit;
  logic           [           NUM_MSHRS-1:0] complete;
  logic           [           NUM_MSHRS-1:0] done_grant;
  logic           [           MAX_MSHRS-1:0] busy;

  // snoop request register
  logic                                      snp_valid_q;
  iv_snp_req_t                               snp_req_q;
  logic                                      snp_load;

  // answers
  logic                                      answer_take;
  logic                                      answer_last;
  ports_t                                    answer_port;
  logic                                      answer_m;
  logic                                      answer_held;
  logic           [             ENTRY_W-1:0] answer_entry;

  // data buffer
  iv_snoop_data_t                            push_data;
  iv_snoop_data_t                            pop_data;
  logic                                      data_push;
  logic                                      data_pop;
  logic                                      snpr_ready;
  // the registered ready stands for the count
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(DATA_DEPTH+1)-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // job outcome
  logic                                      done_valid_q;
  iv_snoop_done_t                            done_q;

  // ---------------------------------------------------------------------------
  // Job acceptance
  // ---------------------------------------------------------------------------
  always_comb begin
    dir.job_ready = 1'b1;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      if (dir.job.entry == MSHR_W'(e) && valid_q[e]) dir.job_ready = 1'b0;
    end
  end

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_accept
    assign accept[e] = dir.job_valid && dir.job_ready && (dir.job.entry == MSHR_W'(e));
  end

  // ---------------------------------------------------------------------------
  // Snoop issue
  // ---------------------------------------------------------------------------
  // A target becomes eligible once its delivered count equals the snapshot.
  // The count moves by at most one per cycle and starts within 32 of the
  // snapshot, so the first equal cycle is exactly when every earlier response
  // has been delivered. The flag is kept because later deliveries move past it.
  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_eligible
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign eligible[e][p] = pending_q[e][p] &&
          (reached_q[e][p] || (snapshot_q[e][p] == delivered_q[p]));
    end
    assign issue_request[e] = |eligible[e];
  end

  assign snp_load = !snp_valid_q || xbar.snp_ready;

  iv_rr_arb #(
      .N(NUM_MSHRS)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (issue_request),
      .grant  (issue_grant),
      .advance(snp_load)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_q <= 1'b0;
      snp_req_q   <= '0;
    end else if (snp_load) begin
      snp_valid_q <= |issue_request;
      snp_req_q   <= '0;
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (issue_grant[e]) begin
          snp_req_q.line                   <= line_q[e];
          snp_req_q.kind                   <= kind_q[e];
          snp_req_q.targets[NUM_PORTS-1:0] <= eligible[e];
        end
      end
    end
  end

  assign xbar.snp_valid = snp_valid_q;
  assign xbar.snp_req   = snp_req_q;

  // ---------------------------------------------------------------------------
  // Answer matching
  // ---------------------------------------------------------------------------
  assign xbar.snpr_ready = snpr_ready;
  assign answer_take     = xbar.snpr_valid && snpr_ready;
  assign answer_last     = xbar.snpr_beat.last;
  assign answer_port     = ports_t'(1) << xbar.snpr_beat.port;
  assign answer_m        = (xbar.snpr_beat.state == MESI_M);
  assign answer_held     = (xbar.snpr_beat.state != MESI_I);

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_match
    assign answer_match[e] = valid_q[e] && (line_q[e] == xbar.snpr_beat.line);
  end

  always_comb begin
    answer_entry = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      if (answer_match[e]) answer_entry = answer_entry | ENTRY_W'(e);
    end
  end

  // ---------------------------------------------------------------------------
  // M data buffer
  // ---------------------------------------------------------------------------
  // The bank drains this buffer at its top issue priority and never waits on
  // a snoop answer or a new request to do so, so a full buffer always empties
  // and snpr_ready, the only back-pressure on answers, always returns. The
  // ready is registered, so the crossbar's logic behind it starts at the bank
  // port.
  assign data_push       = answer_take && answer_m && (|answer_match);
  assign push_data.entry = MSHR_W'(answer_entry);
  assign push_data.beat  = xbar.snpr_beat.beat;
  assign push_data.data  = xbar.snpr_beat.data;

  iv_fifo #(
      .WIDTH         (DATA_W),
      .DEPTH         (DATA_DEPTH),
      .REGISTER_READY(1'b1),
      .READY_AT_RESET(1'b1)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_push),
      .push_ready(snpr_ready),
      .push_data (push_data),
      .pop_valid (dir.data_valid),
      .pop_ready (dir.data_ready),
      .pop_data  (pop_data),
      .count     (data_count)
  );

  assign dir.data = pop_data;
  assign data_pop = dir.data_valid && dir.data_ready;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_data_hit
    assign data_push_hit[e] = data_push && answer_match[e];
    assign data_pop_hit[e]  = data_pop && (pop_data.entry == MSHR_W'(e));
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_entry
    logic   answer_here;
    ports_t job_targets;
    count_t job_snapshot[NUM_PORTS];

    assign answer_here = answer_take && answer_last && answer_match[e];
    assign job_targets = dir.job.targets[NUM_PORTS-1:0];

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_snapshot
      assign job_snapshot[p] = committed_q[p] + COUNT_W'(commit_now[p]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          snapshot_q[e][p] <= '0;
          reached_q[e][p]  <= 1'b0;
        end else if (accept[e]) begin
          snapshot_q[e][p] <= job_snapshot[p];
          reached_q[e][p]  <= 1'b0;
        end else if (snapshot_q[e][p] == delivered_q[p]) begin
          reached_q[e][p] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[e]      <= 1'b0;
        kind_q[e]       <= SNP_INVALIDATE;
        pending_q[e]    <= '0;
        awaiting_q[e]   <= '0;
        still_held_q[e] <= '0;
        dirty_q[e]      <= 1'b0;
        data_port_q[e]  <= '0;
        data_beats_q[e] <= '0;
      end else if (accept[e]) begin
        valid_q[e]      <= 1'b1;
        kind_q[e]       <= dir.job.kind;
        pending_q[e]    <= job_targets;
        awaiting_q[e]   <= '0;
        still_held_q[e] <= '0;
        dirty_q[e]      <= 1'b0;
        data_port_q[e]  <= '0;
      end else begin
        if (done_grant[e]) valid_q[e] <= 1'b0;

        if (snp_load && issue_grant[e]) begin
          pending_q[e]  <= pending_q[e] & ~eligible[e];
          awaiting_q[e] <= (awaiting_q[e] | eligible[e]) & ~(answer_here ? answer_port : '0);
        end else if (answer_here) begin
          awaiting_q[e] <= awaiting_q[e] & ~answer_port;
        end

        if (answer_here && answer_held && kind_q[e] == SNP_DOWNGRADE) begin
          still_held_q[e] <= still_held_q[e] | answer_port;
        end

        if (answer_here && answer_m) begin
          dirty_q[e]     <= 1'b1;
          data_port_q[e] <= xbar.snpr_beat.port;
        end

        if (data_push_hit[e] != data_pop_hit[e]) begin
          data_beats_q[e] <= data_push_hit[e] ? data_beats_q[e] + 1'b1 : data_beats_q[e] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (accept[e]) line_q[e] <= dir.job.line;
    end

    assign complete[e] = valid_q[e] && (pending_q[e] == '0) && (awaiting_q[e] == '0) &&
        (data_beats_q[e] == '0);
  end

  // ---------------------------------------------------------------------------
  // Job outcome
  // ---------------------------------------------------------------------------
  iv_rr_arb #(
      .N(NUM_MSHRS)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (complete),
      .grant  (done_grant),
      .advance(1'b1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= |complete;
      done_q       <= '0;
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (done_grant[e]) begin
          done_q.entry                     <= MSHR_W'(e);
          done_q.still_held[NUM_PORTS-1:0] <= still_held_q[e];
          done_q.dirty                     <= dirty_q[e];
          done_q.data_port                 <= data_port_q[e];
        end
      end
    end
  end

  assign dir.done_valid = done_valid_q;
  assign dir.done       = done_q;

  // ---------------------------------------------------------------------------
  // Busy entries
  // ---------------------------------------------------------------------------
  always_comb begin
    busy = '0;
    for (int e = 0; e < NUM_MSHRS; e++) busy[e] = valid_q[e];
  end

  assign dir.busy = busy;

endmodule
