// -----------------------------------------------------------------------------
// iv_dir_chk.sv : snoop engine ordering and handshake checks
// -----------------------------------------------------------------------------

module iv_dir_chk
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_MSHRS = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             commit_valid,
    input logic             [   PORT_W-1:0] commit_port,
    input logic                             job_valid,
    input iv_snoop_job_t                    job,
    input logic                             job_ready,
    input logic                             data_valid,
    input iv_snoop_data_t                   data,
    input logic                             data_ready,
    input logic                             done_valid,
    input iv_snoop_done_t                   done,
    input logic             [MAX_MSHRS-1:0] busy,
    input logic             [MAX_PORTS-1:0] delivered,
    input logic                             snp_valid,
    input iv_snp_req_t                      snp_req,
    input logic                             snp_ready,
    input logic                             snpr_valid,
    // the answer's data field is compared by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_snp_rsp_beat_t                 snpr_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             snpr_ready
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // Shadow counts are wide so that no wrap needs reasoning about here.
  typedef logic [31:0] wide_t;
  typedef logic [NUM_PORTS-1:0] ports_t;

  // ---------------------------------------------------------------------------
  // Shadow job table
  // ---------------------------------------------------------------------------
  wide_t                       committed         [NUM_PORTS];
  wide_t                       deliveries        [NUM_PORTS];
  logic                        live              [NUM_MSHRS];
  logic      [LINE_ADDR_W-1:0] live_line         [NUM_MSHRS];
  ports_t                      targets           [NUM_MSHRS];
  ports_t                      issued            [NUM_MSHRS];
  ports_t                      answered          [NUM_MSHRS];
  logic      [            1:0] m_answers         [NUM_MSHRS];
  logic      [     PORT_W-1:0] m_port            [NUM_MSHRS];
  iv_snoop_e                   kind              [NUM_MSHRS];
  ports_t                      held              [NUM_MSHRS];
  wide_t                       snapshot          [NUM_MSHRS] [NUM_PORTS];

  logic                        job_take;
  logic                        snp_take;
  logic                        answer_take;
  ports_t                      snp_targets;
  ports_t                      answer_port;
  logic      [  NUM_MSHRS-1:0] snp_match;
  logic      [  NUM_MSHRS-1:0] answer_match;
  logic                        job_line_taken;
  logic                        snoop_early;
  logic                        snoop_extra;
  logic                        answer_unexpected;
  logic                        done_early;
  logic                        done_wrong;
  logic                        two_m_answers;
  logic      [  MAX_MSHRS-1:0] live_mask;

  assign job_take    = job_valid && job_ready;
  assign snp_take    = snp_valid && snp_ready;
  assign answer_take = snpr_valid && snpr_ready;
  assign snp_targets = snp_req.targets[NUM_PORTS-1:0];
  assign answer_port = ports_t'(1) << snpr_beat.port;

  always_comb begin
    job_line_taken    = 1'b0;
    snoop_early       = 1'b0;
    snoop_extra       = 1'b0;
    answer_unexpected = 1'b0;
    done_early        = 1'b0;
    done_wrong        = 1'b0;
    two_m_answers     = 1'b0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      snp_match[e]    = live[e] && (live_line[e] == snp_req.line);
      answer_match[e] = live[e] && (live_line[e] == snpr_beat.line);

      if (job_take && live[e] && live_line[e] == job.line) job_line_taken = 1'b1;

      if (snp_valid && snp_match[e]) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (snp_targets[p] && deliveries[p] < snapshot[e][p]) snoop_early = 1'b1;
        end
        if ((snp_targets & ~(targets[e] & ~issued[e])) != '0) snoop_extra = 1'b1;
      end

      if (answer_take && snpr_beat.last && answer_match[e]) begin
        if ((answer_port & issued[e] & ~answered[e]) == '0) answer_unexpected = 1'b1;
        if (snpr_beat.state == MESI_M && m_answers[e] != 2'd0) two_m_answers = 1'b1;
      end

      if (done_valid && done.entry == MSHR_W'(e)) begin
        if (!live[e] || answered[e] != targets[e]) done_early = 1'b1;
        if (done.still_held[NUM_PORTS-1:0] != held[e] || done.dirty != (m_answers[e] != 2'd0) ||
            (done.dirty && done.data_port != m_port[e]))
          done_wrong = 1'b1;
      end
    end
    if (snp_valid && snp_match == '0) snoop_extra = 1'b1;
    live_mask = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      live_mask[e] = live[e] && !(done_valid && done.entry == MSHR_W'(e));
    end
    if (answer_take && answer_match == '0) answer_unexpected = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        committed[p]  <= '0;
        deliveries[p] <= '0;
      end
      for (int e = 0; e < NUM_MSHRS; e++) begin
        live[e]      <= 1'b0;
        live_line[e] <= '0;
        targets[e]   <= '0;
        issued[e]    <= '0;
        answered[e]  <= '0;
        m_answers[e] <= '0;
        m_port[e]    <= '0;
        kind[e]      <= SNP_INVALIDATE;
        held[e]      <= '0;
        for (int p = 0; p < NUM_PORTS; p++) snapshot[e][p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_valid && commit_port == PORT_W'(p)) committed[p] <= committed[p] + 1;
        if (delivered[p]) deliveries[p] <= deliveries[p] + 1;
      end

      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (done_valid && done.entry == MSHR_W'(e)) live[e] <= 1'b0;

        if (job_take && job.entry == MSHR_W'(e)) begin
          live[e]      <= 1'b1;
          live_line[e] <= job.line;
          targets[e]   <= job.targets[NUM_PORTS-1:0];
          issued[e]    <= '0;
          answered[e]  <= '0;
          m_answers[e] <= '0;
          kind[e]      <= job.kind;
          held[e]      <= '0;
          for (int p = 0; p < NUM_PORTS; p++) begin
            snapshot[e][p] <= committed[p] + wide_t'(commit_valid && commit_port == PORT_W'(p));
          end
        end

        if (snp_take && snp_match[e]) issued[e] <= issued[e] | snp_targets;

        if (answer_take && snpr_beat.last && answer_match[e]) begin
          answered[e] <= answered[e] | answer_port;
          if (snpr_beat.state == MESI_M) begin
            m_answers[e] <= m_answers[e] + 1'b1;
            m_port[e]    <= snpr_beat.port;
          end
          if (kind[e] == SNP_DOWNGRADE && snpr_beat.state != MESI_I)
            held[e] <= held[e] | answer_port;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ordering and accounting
  // ---------------------------------------------------------------------------
  a_snoop_after_delivery :
  assert property (@(posedge clk) disable iff (!active) !snoop_early)
  else $error("snoop issued before earlier responses were delivered");

  a_snoop_targets :
  assert property (@(posedge clk) disable iff (!active) !snoop_extra)
  else $error("snoop to a port that is not an unissued target of a live job");

  a_one_answer_per_target :
  assert property (@(posedge clk) disable iff (!active) !answer_unexpected)
  else $error("snoop answer not expected by any live job");

  a_one_job_per_line :
  assert property (@(posedge clk) disable iff (!active) !job_line_taken)
  else $error("second job accepted for a line already in flight");

  a_done_after_answers :
  assert property (@(posedge clk) disable iff (!active) !done_early)
  else $error("job outcome before every target answered");

  a_done_outcome :
  assert property (@(posedge clk) disable iff (!active) !done_wrong)
  else $error("job outcome differs from the answers collected");

  a_single_m_answer :
  assert property (@(posedge clk) disable iff (!active) !two_m_answers)
  else $error("two M answers to one job");

  a_busy_matches :
  assert property (@(posedge clk) disable iff (!active) busy == live_mask)
  else $error("busy differs from the jobs in flight");

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_snp_stable :
  assert property (@(posedge clk) disable iff (!active) snp_valid && !snp_ready |=>
      snp_valid && $stable(
      snp_req
  ))
  else $error("snoop request changed before it was taken");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!active) data_valid && !data_ready |=>
      data_valid && $stable(
      data
  ))
  else $error("snoop data changed before it was taken");

  a_data_of_live_job :
  assert property (@(posedge clk) disable iff (!active) data_valid |-> live_mask[data.entry])
  else $error("snoop data for an entry with no job");

  a_no_answer_stall_without_data :
  assert property (@(posedge clk) disable iff (!active) snpr_valid && !snpr_ready |-> data_valid)
  else $error("answers stalled while no data waits for the bank");

endmodule
