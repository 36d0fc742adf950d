// -----------------------------------------------------------------------------
// iv_bank_order_formal.sv : allocation turn proofs at a small size
// -----------------------------------------------------------------------------

module iv_bank_order_formal
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS = 4
) (
    input logic clk,
    input logic rst_n,

    // free choices of the environment
    input logic               start_valid,
    input logic               finish_valid,
    input logic  [MSHR_W-1:0] finish_ticket,
    input logic               resolve_valid,
    input logic  [MSHR_W-1:0] resolve_ticket,
    input logic  [MSHR_W-1:0] early_ticket,
    input logic               b3_lead,
    input walk_t              b3_walk
);

  localparam int WINDOW = 1 << MSHR_W;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, then at any time
  // ---------------------------------------------------------------------------
  // The solver starts from this value; nothing in the design relies on it.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic [   MSHR_W-1:0] start_ticket;
  logic                 hold;
  logic                 turn_park;
  logic                 early_turn;
  logic [NUM_MSHRS-1:0] turn_ready;

  iv_bank_order #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .alloc_start_ticket(start_ticket),
      .finish_valid      (finish_valid),
      .hold              (hold),
      .b3_lead           (b3_lead),
      .b3_walk           (b3_walk),
      .alloc_turn_park   (turn_park),
      .early_ticket      (early_ticket),
      .early_turn        (early_turn),
      .resolve_valid     (resolve_valid),
      .resolve_ticket    (resolve_ticket),
      .alloc_turn_ready  (turn_ready)
  );

  // ---------------------------------------------------------------------------
  // Reference tickets
  // ---------------------------------------------------------------------------
  // Live tickets are counted and not yet resolved. A resolved operation
  // may still be unfinished while its ticket number comes round again, so
  // unfinished operations are only counted.
  logic [MSHR_W-1:0] next_ref;
  logic [WINDOW-1:0] live;
  logic [  MSHR_W:0] open_count;
  logic [  MSHR_W:0] live_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ref   <= '0;
      live       <= '0;
      open_count <= '0;
    end else begin
      if (start_valid) next_ref <= next_ref + 1'b1;
      for (int t = 0; t < WINDOW; t++) begin
        if (start_valid && start_ticket == MSHR_W'(t)) live[t] <= 1'b1;
        if (resolve_valid && resolve_ticket == MSHR_W'(t)) live[t] <= 1'b0;
      end
      open_count <= open_count + (MSHR_W + 1)'(start_valid) - (MSHR_W + 1)'(finish_valid);
    end
  end

  always_comb begin
    live_count = '0;
    for (int t = 0; t < WINDOW; t++) live_count = live_count + (MSHR_W + 1)'(live[t]);
  end

  // Arrivals come only while the unit does not hold them. A ticket resolves
  // once, and no later than its answer. Walks that park are live.
  always_comb begin
    if (!started) assume (!rst_n);
    if (start_valid) assume (!hold);
    if (resolve_valid) assume (live[resolve_ticket]);
    if (finish_valid) begin
      assume (open_count > live_count || (resolve_valid && resolve_ticket == finish_ticket));
    end
    if (b3_lead && b3_walk.hashing) begin
      assume (32'(b3_walk.entry) < NUM_MSHRS);
      if (b3_walk.alloc_wait) assume (live[b3_walk.alloc_ticket]);
      // the flit at decide is not the pass being decided
      if (resolve_valid) assume (resolve_ticket != b3_walk.alloc_ticket);
      if (finish_valid) assume (finish_ticket != b3_walk.alloc_ticket);
    end
    // a parked walk is the only walk of its entry, and it neither resolves
    // nor finishes while it is parked
    for (int e = 0; e < NUM_MSHRS; e++) begin
      if (u_order.waiting[e]) begin
        if (resolve_valid) assume (resolve_ticket != u_order.wait_ticket[e]);
        if (finish_valid) assume (finish_ticket != u_order.wait_ticket[e]);
        if (b3_lead && b3_walk.hashing && 32'(b3_walk.entry) == e) begin
          assume (b3_walk.alloc_wait && b3_walk.alloc_ticket == u_order.wait_ticket[e]);
        end
        if (b3_lead && b3_walk.hashing && 32'(b3_walk.entry) != e) begin
          assume (b3_walk.alloc_ticket != u_order.wait_ticket[e]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  function automatic logic [MSHR_W-1:0] age(logic [MSHR_W-1:0] ticket);
    return next_ref - ticket;
  endfunction

  logic older_live;

  always_comb begin
    older_live = 1'b0;
    for (int t = 0; t < WINDOW; t++) begin
      if (live[t] && age(MSHR_W'(t)) > age(early_ticket)) older_live = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // no line is asked for while an older ticket is live
      assert (!(early_turn && live[early_ticket]) || !older_live);
      // tickets are handed out in order, and fewer than NUM_MSHRS are live
      assert (u_order.next_ticket == next_ref);
      assert (32'(u_order.span) <= NUM_MSHRS - 1);
      assert (u_order.oldest == next_ref - u_order.span);
      assert (32'(u_order.counted) == 32'(open_count) && 32'(open_count) <= NUM_MSHRS - 1);
      assert (live_count <= open_count);
      // the oldest pointer never passes a live ticket, and a done bit marks
      // exactly the resolved tickets of the window
      for (int t = 0; t < WINDOW; t++) begin
        if (age(MSHR_W'(t)) != '0 && age(MSHR_W'(t)) <= u_order.span) begin
          assert (u_order.done[t] == !live[t]);
        end else begin
          assert (!u_order.done[t] && !live[t]);
        end
      end
      // a parked walk stays live and is woken only when no older ticket is
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (u_order.waiting[e]) assert (live[u_order.wait_ticket[e]]);
        for (int f = 0; f < e; f++) begin
          if (u_order.waiting[e] && u_order.waiting[f]) begin
            assert (u_order.wait_ticket[e] != u_order.wait_ticket[f]);
          end
        end
        if (turn_ready[e]) begin
          for (int t = 0; t < WINDOW; t++) begin
            if (live[t]) assert (age(MSHR_W'(t)) <= age(u_order.wait_ticket[e]));
          end
        end
      end
    end
  end

  // the proof is not vacuous: a parked walk is woken behind an older ticket,
  // and a line is asked for with three tickets live
  logic woken_late;

  always_ff @(posedge clk) begin
    if (!rst_n) woken_late <= 1'b0;
    else if (turn_ready != '0 && live_count >= 2) woken_late <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (woken_late && turn_ready != '0);
      cover (early_turn && live[early_ticket] && 32'(live_count) == NUM_MSHRS - 1);
    end
  end

endmodule
