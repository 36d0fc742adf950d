// -----------------------------------------------------------------------------
// tb_iv_bank_pf_room.svh : prefetches taken while four entries are free
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Prefetch room
  // ===========================================================================
  // Each trial holds exactly two entries of a six-entry bank: a read miss
  // whose memory read is held back, and a downgrade of a line that port 3
  // holds exclusive, with two more reads of that line waiting on its lock.
  // A prefetch of an untouched line is offered at a different delay in every
  // trial. Four entries stay free throughout, so every prefetch must reach
  // memory, including those decided while the lock's waiters replay.
  bit                     pf_room_on;
  bit                     pf_force;
  logic [LINE_ADDR_W-1:0] pf_force_line;
  bit                     pf_fetched [NUM_LINES];

  localparam int PF_ROOM_TRIALS = 16;
  localparam int PF_ROOM_STEP   = 2;

  task automatic pf_room_trial(int trial);
    int line_a;
    int line_b;
    int line_p;
    int taken_before;
    line_a = 3 * trial;
    line_b = 3 * trial + 1;
    line_p = 3 * trial + 2;

    // port 3 takes line A exclusive
    send(3, line_a, OP_READ_UNIQUE);
    wait_idle(3, line_a);

    // entry 0 stays with the held read of line B
    rd_hold = 1'b1;
    send(0, line_b, OP_READ_SHARED);
    repeat (20) @(posedge clk);

    // the downgrade of line A takes entry 1 and its waiters park on the lock
    send(0, line_a, OP_READ_SHARED);
    send(1, line_a, OP_READ_SHARED);
    send(2, line_a, OP_READ_SHARED);

    repeat (PF_ROOM_STEP * trial) @(posedge clk);
    taken_before = count_pf_taken;
    pf_force_line = line_addr[line_p];
    pf_force = 1'b1;
    for (int t = 0; t < 200 && count_pf_taken == taken_before; t++) @(posedge clk);
    check(count_pf_taken != taken_before, $sformatf("trial %0d: prefetch not taken", trial));

    wait_idle(1, line_a);
    wait_idle(2, line_a);
    repeat (40) @(posedge clk);
    rd_hold = 1'b0;
    wait_all();
    repeat (20) @(posedge clk);
    check(pf_fetched[line_p], $sformatf(
          "trial %0d: prefetch offered %0d cycles after the waiting reads was dropped with four entries free",
          trial, PF_ROOM_STEP * trial));
  endtask

  task automatic pf_room_tests();
    int fetched_count;
    // start from an empty cache so that no prefetched line is present
    stim_on = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    pin_reset_model();
    for (int i = 0; i < NUM_LINES; i++) pf_fetched[i] = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (5) @(posedge clk);

    for (int trial = 0; trial < PF_ROOM_TRIALS; trial++) pf_room_trial(trial);
    fetched_count = 0;
    for (int trial = 0; trial < PF_ROOM_TRIALS; trial++) fetched_count += pf_fetched[3 * trial + 2];
    $display("tb_iv_bank: %0d of %0d prefetches with four entries free reached memory",
             fetched_count, PF_ROOM_TRIALS);
  endtask
