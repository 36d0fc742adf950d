// -----------------------------------------------------------------------------
// iv_mem_prefetch.sv : eight-stream scan prefetcher
// -----------------------------------------------------------------------------

module iv_mem_prefetch
  import iv_pkg::*;
#(
    parameter int NUM_BANKS   = 8,
    parameter int QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // PF_CTRL
    input logic       enable,
    input logic [3:0] distance,

    // demand reads sent by the banks
    input logic [NUM_BANKS-1:0]                  miss_valid,
    input logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] miss_line,

    // prefetches offered to the owning banks
    output logic [NUM_BANKS-1:0]                  pf_valid,
    output logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] pf_line,
    input  logic [NUM_BANKS-1:0]                  pf_ready
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int STREAMS = PF_STREAMS;
  localparam int STREAM_W = $clog2(STREAMS);
  localparam int AHEAD_W = 4;
  localparam int DELTA_W = 6;
  localparam int STEP_W = DELTA_W + 1;
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int LOW_W = DELTA_W - 1;
  localparam int HIGH_W = LINE_ADDR_W - LOW_W;

  // Match windows, in lines from a stream's last miss. A new stream is
  // confirmed by a miss at most TRAIN_REACH lines away. A confirmed stream
  // takes misses from REACH_BACK lines behind to REACH_AHEAD lines ahead,
  // which covers a full DISTANCE of prefetched lines plus out-of-order
  // arrival across the banks.
  localparam logic signed [DELTA_W-1:0] TRAIN_REACH = 6'sd3;
  localparam logic signed [DELTA_W-1:0] REACH_BACK = 6'sd8;
  localparam logic signed [DELTA_W-1:0] REACH_AHEAD = 6'sd24;

  // ===========================================================================
  // Control
  // ===========================================================================
  // PF_CTRL is registered here, away from the register unit.
  logic       enable_q;
  logic [3:0] distance_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      distance_q <= '0;
    end else begin
      enable_q   <= enable;
      distance_q <= distance;
    end
  end

  // ===========================================================================
  // Stream table
  // ===========================================================================
  logic [    STREAMS-1:0]                  valid;
  logic [    STREAMS-1:0]                  confirmed;
  logic [    STREAMS-1:0]                  descending;
  logic [    STREAMS-1:0][LINE_ADDR_W-1:0] anchor;
  logic [    STREAMS-1:0][LINE_ADDR_W-1:0] next;
  logic [    STREAMS-1:0][    AHEAD_W-1:0] ahead;
  logic [    STREAMS-1:0][   STREAM_W-1:0] age;

  // ===========================================================================
  // Miss samples, one per bank
  // ===========================================================================
  // Each bank keeps only its newest demand miss. One sample per cycle enters
  // training, so samples that are overwritten before their turn are lost.
  logic [  NUM_BANKS-1:0]                  sample_valid;
  logic [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] sample_line;
  logic [  NUM_BANKS-1:0]                  sample_grant;
  logic [LINE_ADDR_W-1:0]                  sample_pick;

  iv_rr_arb #(
      .N(NUM_BANKS)
  ) u_sample_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (sample_valid),
      .grant  (sample_grant),
      .advance(1'b1)
  );

  always_comb begin
    sample_pick = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      sample_pick = sample_pick | (sample_grant[b] ? sample_line[b] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable_q) begin
      sample_valid <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (miss_valid[b]) sample_valid[b] <= 1'b1;
        else if (sample_grant[b]) sample_valid[b] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (miss_valid[b]) sample_line[b] <= miss_line[b];
    end
  end

  // ===========================================================================
  // Match stage
  // ===========================================================================
  logic                          train_valid;
  logic        [LINE_ADDR_W-1:0] train_line;
  logic        [     HIGH_W-1:0] train_high_up;
  logic        [     HIGH_W-1:0] train_high_down;
  logic        [    STREAMS-1:0] match;
  logic        [    STREAMS-1:0] moves;
  logic signed [    DELTA_W-1:0] delta             [STREAMS];
  logic                          any_match;
  logic        [   STREAM_W-1:0] match_stream;
  logic signed [    DELTA_W-1:0] match_delta;
  logic                          match_moves;
  logic        [   STREAM_W-1:0] victim;

  logic                          update_valid;
  logic                          update_alloc;
  logic                          update_moves;
  logic        [   STREAM_W-1:0] update_stream;
  logic signed [    DELTA_W-1:0] update_delta;
  logic        [LINE_ADDR_W-1:0] update_line;
  logic        [LINE_ADDR_W-1:0] update_up;
  logic        [LINE_ADDR_W-1:0] update_down;
  logic                          update_descending;
  logic        [LINE_ADDR_W-1:0] update_up2;
  logic        [LINE_ADDR_W-1:0] update_down2;

  // The match sees every stream as it will be after the update now in
  // flight, so back-to-back misses of one stream need no stall. The update
  // moves a stream's last read to its own line whenever it opens, confirms
  // or advances the stream, and these are all registered choices. The
  // distance to the updated line is formed once, beside the others, and
  // selected after the subtraction.
  logic        [    STREAMS-1:0] update_onehot;
  logic        [    STREAMS-1:0] near_valid;
  logic        [    STREAMS-1:0] near_confirmed;
  logic        [    STREAMS-1:0] near_descending;
  logic        [    STREAMS-1:0] rewrites;
  logic        [    DELTA_W-1:0] diff_update;
  logic                          near_update;

  // A line is near when its distance fits DELTA_W signed bits, that is when
  // the high bits of the difference are all zeros or all ones. The high bits
  // are the difference of the high parts less the borrow of the low parts,
  // so the test takes three equality compares against the high part and its
  // neighbours, registered beside the train line, and no long subtraction.
  function automatic logic near_line(
      input logic [LINE_ADDR_W-1:0] line, input logic [LINE_ADDR_W-1:0] base,
      input logic [HIGH_W-1:0] line_high_up, input logic [HIGH_W-1:0] line_high_down);
    logic borrow;
    borrow = line[LOW_W-1:0] < base[LOW_W-1:0];
    return (line[LINE_ADDR_W-1:LOW_W] == base[LINE_ADDR_W-1:LOW_W]) ||
        ((borrow ? line_high_down : line_high_up) == base[LINE_ADDR_W-1:LOW_W]);
  endfunction

  assign diff_update = train_line[DELTA_W-1:0] - update_line[DELTA_W-1:0];
  assign near_update = near_line(train_line, update_line, train_high_up, train_high_down);

  for (genvar s = 0; s < STREAMS; s++) begin : g_forward
    logic updated;

    assign updated = update_valid && update_onehot[s];
    assign rewrites[s] = updated && (update_alloc || update_moves);

    assign near_valid[s]      = valid[s] || (updated && update_alloc);
    assign near_confirmed[s]  = updated ? (!update_alloc && (confirmed[s] || update_moves)) :
        confirmed[s];
    assign near_descending[s] = (updated && !confirmed[s]) ?
        (!update_alloc && update_moves && update_delta < 0) : descending[s];
  end

  // distance to every stream's last read, all streams in parallel
  for (genvar s = 0; s < STREAMS; s++) begin : g_match
    logic [DELTA_W-1:0] diff;
    logic               near;
    logic               in_window;

    assign diff = rewrites[s] ? diff_update : train_line[DELTA_W-1:0] - anchor[s][DELTA_W-1:0];
    assign near = rewrites[s] ? near_update :
        near_line(train_line, anchor[s], train_high_up, train_high_down);
    assign delta[s] = $signed(diff);

    always_comb begin
      if (!near_confirmed[s]) begin
        in_window = (delta[s] >= -TRAIN_REACH) && (delta[s] <= TRAIN_REACH);
        moves[s]  = delta[s] != '0;
      end else if (near_descending[s]) begin
        in_window = (delta[s] >= -REACH_AHEAD) && (delta[s] <= REACH_BACK);
        moves[s]  = delta[s] < 0;
      end else begin
        in_window = (delta[s] >= -REACH_BACK) && (delta[s] <= REACH_AHEAD);
        moves[s]  = delta[s] > 0;
      end
    end

    assign match[s] = train_valid && near_valid[s] && near && in_window;
  end

  // first matching stream, else the first free one, else the least recent,
  // selected one-hot to keep encoders off the path
  logic [STREAMS-1:0] match_first;
  logic [STREAMS-1:0] victim_onehot;

  always_comb begin
    logic seen;
    seen         = 1'b0;
    match_stream = '0;
    match_delta  = '0;
    for (int s = 0; s < STREAMS; s++) begin
      match_first[s] = match[s] && !seen;
      seen           = seen || match[s];
      match_stream   = match_stream | (match_first[s] ? STREAM_W'(s) : '0);
      match_delta    = match_delta | (match_first[s] ? delta[s] : '0);
    end
  end

  assign any_match   = match != '0;
  assign match_moves = (match_first & moves) != '0;

  // The stream in the update stage becomes the most recent, so when it was
  // the oldest, the next oldest takes its place.
  always_comb begin
    logic                found;
    logic [STREAM_W-1:0] oldest;
    logic [STREAM_W-1:0] second;
    found  = 1'b0;
    victim = '0;
    oldest = '0;
    second = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (age[s] == STREAM_W'(STREAMS - 1)) oldest = oldest | STREAM_W'(s);
      if (age[s] == STREAM_W'(STREAMS - 2)) second = second | STREAM_W'(s);
    end
    for (int s = 0; s < STREAMS; s++) begin
      if (!found && !near_valid[s]) begin
        found  = 1'b1;
        victim = STREAM_W'(s);
      end
    end
    if (!found) victim = (update_valid && update_stream == oldest) ? second : oldest;
  end

  assign victim_onehot = STREAMS'(1) << victim;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable_q) begin
      train_valid  <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      train_valid  <= |sample_valid;
      update_valid <= train_valid;
    end
  end

  always_ff @(posedge clk) begin
    train_line        <= sample_pick;
    train_high_up     <= sample_pick[LINE_ADDR_W-1:LOW_W] + 1'b1;
    train_high_down   <= sample_pick[LINE_ADDR_W-1:LOW_W] - 1'b1;
    update_onehot     <= any_match ? match_first : victim_onehot;
    update_alloc      <= !any_match;
    update_moves      <= match_moves;
    update_stream     <= any_match ? match_stream : victim;
    update_delta      <= match_delta;
    update_line       <= train_line;
    update_up         <= train_line + 1'b1;
    update_down       <= train_line - 1'b1;
    update_up2        <= train_line + LINE_ADDR_W'(2);
    update_descending <= (match_first & near_descending) != '0;
    update_down2      <= train_line - LINE_ADDR_W'(2);
  end

  // ===========================================================================
  // Update stage
  // ===========================================================================
  logic signed [STEP_W-1:0] forward;
  logic signed [STEP_W-1:0] ahead_wide;
  logic                     update_confirm;
  logic                     update_advance;
  logic                     update_restart;

  always_comb begin
    forward = STEP_W'(update_delta);
    if (update_descending) forward = -forward;
  end

  assign ahead_wide     = $signed(STEP_W'(ahead[update_stream]));
  assign update_confirm = update_valid && !update_alloc && !confirmed[update_stream] &&
      update_moves;
  assign update_advance = update_valid && !update_alloc && confirmed[update_stream] && update_moves;
  assign update_restart = update_advance && (ahead_wide < forward);

  // ===========================================================================
  // Prefetch issue
  // ===========================================================================
  // One prefetch per cycle, round robin over confirmed streams that are
  // fewer than DISTANCE lines ahead of their last miss. A stream may issue
  // in the cycle it is updated, and the update counts the issued line.
  logic [    STREAMS-1:0] issue_ready;
  logic [    STREAMS-1:0] issue_grant;
  logic                   issue;
  logic [LINE_ADDR_W-1:0] issue_line;
  (* keep = "true" *)
  logic [LINE_ADDR_W-1:0] next_step   [STREAMS];
  logic [LINE_ADDR_W-1:0] next_up     [STREAMS];
  logic [LINE_ADDR_W-1:0] next_down   [STREAMS];
  logic                   out_valid;
  logic [LINE_ADDR_W-1:0] out_line;

  // Every stream forms its step ahead of the grant, so the grant only
  // enables the write. The step is kept as a net because synthesis would
  // otherwise fold the grant into the carry of the increment, which then
  // ripples through all the line bits after the arbiter.
  for (genvar s = 0; s < STREAMS; s++) begin : g_ready
    assign issue_ready[s] = valid[s] && confirmed[s] && (ahead[s] < distance_q) &&
        !(update_valid && update_onehot[s] && update_alloc);
    assign next_up[s]   = next[s] + 1'b1;
    assign next_down[s] = next[s] - 1'b1;
    assign next_step[s] = descending[s] ? next_down[s] : next_up[s];
  end

  iv_rr_arb #(
      .N(STREAMS)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (issue_ready),
      .grant  (issue_grant),
      .advance(1'b1)
  );

  // A stream restarted by its update issues from the line after the read.
  logic [LINE_ADDR_W-1:0] restart_line;
  logic [LINE_ADDR_W-1:0] restart_step;

  assign restart_line = update_descending ? update_down : update_up;
  assign restart_step = update_descending ? update_down2 : update_up2;

  always_comb begin
    issue_line = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (issue_grant[s]) begin
        issue_line = issue_line | ((update_restart && update_onehot[s]) ? restart_line : next[s]);
      end
    end
  end

  assign issue = |issue_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable_q) out_valid <= 1'b0;
    else out_valid <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) out_line <= issue_line;
  end

  // a line the stream issues in the cycle of its update
  logic signed [STEP_W-1:0] issued;

  assign issued = $signed(STEP_W'(issue_grant[update_stream]));

  // ===========================================================================
  // Stream table writes
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || !enable_q) begin
      valid      <= '0;
      confirmed  <= '0;
      descending <= '0;
      ahead      <= '0;
      for (int s = 0; s < STREAMS; s++) age[s] <= STREAM_W'(s);
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (issue_grant[s]) begin
          next[s]  <= next_step[s];
          ahead[s] <= ahead[s] + 1'b1;
        end
      end

      if (update_valid) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (age[s] < age[update_stream]) age[s] <= age[s] + 1'b1;
        end
        age[update_stream] <= '0;
      end

      if (update_valid && update_alloc) begin
        valid[update_stream]      <= 1'b1;
        confirmed[update_stream]  <= 1'b0;
        descending[update_stream] <= 1'b0;
        anchor[update_stream]     <= update_line;
        ahead[update_stream]      <= '0;
      end

      if (update_confirm) begin
        confirmed[update_stream]  <= 1'b1;
        descending[update_stream] <= update_delta < 0;
        anchor[update_stream]     <= update_line;
        ahead[update_stream]      <= '0;
        next[update_stream]       <= (update_delta < 0) ? update_down : update_up;
      end

      if (update_advance) begin
        anchor[update_stream] <= update_line;
        if (update_restart) begin
          ahead[update_stream] <= AHEAD_W'(issued);
          next[update_stream]  <= (issued != '0) ? restart_step : restart_line;
        end else begin
          ahead[update_stream] <= AHEAD_W'(ahead_wide - forward + issued);
        end
      end
    end
  end

  // ===========================================================================
  // Queues per bank
  // ===========================================================================
  // A prefetch for a bank whose queue is full is dropped, never waited for.
  // The head of each queue is the offer register at the bank port. The offer
  // is flushed by the enable input, so it clears in the cycle enable_q falls.
  logic [NUM_BANKS-1:0]               push_valid;
  logic [NUM_BANKS-1:0]               push_ready;
  logic [NUM_BANKS-1:0][QCOUNT_W-1:0] queue_count;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
    assign push_valid[b] = out_valid && (out_line[BANK_BITS-1:0] == BANK_BITS'(b));

    iv_fifo_head #(
        .WIDTH(LINE_ADDR_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid[b]),
        .push_ready(push_ready[b]),
        .push_data (out_line),
        .flush     (!enable),
        .pop_valid (pf_valid[b]),
        .pop_ready (pf_ready[b]),
        .pop_data  (pf_line[b]),
        .count     (queue_count[b])
    );
  end

  // Prefetches lost to a full queue, read through the hierarchy by the
  // testbench and by the bound checker.
  logic [31:0] drop_count;

  always_ff @(posedge clk) begin
    if (!rst_n) drop_count <= '0;
    else if ((push_valid & ~push_ready) != '0) drop_count <= drop_count + 1'b1;
  end

endmodule
