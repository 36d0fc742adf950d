// -----------------------------------------------------------------------------
// iv_bank_order.sv : overflow allocation turns of counted updates
// -----------------------------------------------------------------------------

module iv_bank_order
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS = 16
) (
    input logic clk,
    input logic rst_n,

    // inserts and upserts counted at decide, and their end
    input  logic              start_valid,
    output logic [MSHR_W-1:0] alloc_start_ticket,
    input  logic              finish_valid,
    output logic              hold,

    // walk flit at decide
    input  logic  b3_lead,
    // only the walk's entry, ticket and flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_t b3_walk,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  alloc_turn_park,

    // allocation request, a cycle before its pass is decided
    input  logic [MSHR_W-1:0] early_ticket,
    output logic              early_turn,

    // a line or TABLE_FULL taken, or the operation answered
    input logic              resolve_valid,
    input logic [MSHR_W-1:0] resolve_ticket,

    // walks parked on their own entry until their turn
    output logic [NUM_MSHRS-1:0] alloc_turn_ready
);

  localparam int WINDOW = 1 << MSHR_W;
  localparam int COUNT_W = $clog2(NUM_MSHRS + 1);
  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  // ===========================================================================
  // Tickets
  // ===========================================================================
  // Tickets from oldest up to next_ticket are live. The hold below keeps
  // fewer than NUM_MSHRS of them live, so the window never wraps onto the
  // oldest.
  logic [ MSHR_W-1:0] next_ticket;
  logic [ MSHR_W-1:0] oldest;
  logic [ MSHR_W-1:0] span;
  logic [ WINDOW-1:0] done;
  logic [COUNT_W-1:0] counted;
  logic               resolve_oldest;
  logic               advance;

  assign alloc_start_ticket = next_ticket;
  assign span               = next_ticket - oldest;
  assign resolve_oldest     = resolve_valid && (resolve_ticket == oldest);
  assign advance            = (span != '0) && (done[oldest] || resolve_oldest);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ticket <= '0;
      oldest      <= '0;
      done        <= '0;
      counted     <= '0;
    end else begin
      if (start_valid) next_ticket <= next_ticket + 1'b1;
      if (resolve_valid && !resolve_oldest) done[resolve_ticket] <= 1'b1;
      if (advance) begin
        done[oldest] <= 1'b0;
        oldest       <= oldest + 1'b1;
      end
      if (start_valid && !finish_valid) counted <= counted + 1'b1;
      else if (finish_valid && !start_valid) counted <= counted - 1'b1;
    end
  end

  // Counted operations hold entries while they wait for their turn, so at
  // most NUM_MSHRS - 1 are counted and live, and two entries stay outside
  // the waiters.
  assign hold = (32'(span) >= NUM_MSHRS - 1) || (32'(counted) >= NUM_MSHRS - 1);

  // ===========================================================================
  // Turns
  // ===========================================================================
  assign early_turn      = (early_ticket == oldest);
  assign alloc_turn_park = b3_lead && b3_walk.hashing && b3_walk.alloc_wait &&
      (b3_walk.alloc_ticket != oldest);

  // ===========================================================================
  // Parked walks
  // ===========================================================================
  logic [ NUM_MSHRS-1:0] waiting;
  logic [    MSHR_W-1:0] wait_ticket[NUM_MSHRS];
  logic [ENTRY_BITS-1:0] walk_entry;
  logic                  walk_goes;

  assign walk_entry = b3_walk.entry[ENTRY_BITS-1:0];
  assign walk_goes  = b3_lead && b3_walk.hashing && !alloc_turn_park;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (alloc_turn_park) waiting[walk_entry] <= 1'b1;
      else if (walk_goes) waiting[walk_entry] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_turn_park) wait_ticket[walk_entry] <= b3_walk.alloc_ticket;
  end

  // The ready flags are registered, because the compare of every entry with
  // the oldest ticket fans out into the replay arbiter. Each flag is the
  // compare of the next cycle, made with the entry's next ticket against both
  // possible next oldest tickets and picked by the advance.
  logic [MSHR_W-1:0] oldest_step;

  assign oldest_step = oldest + 1'b1;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_ready
    logic              parks_here;
    logic              waiting_next;
    logic [MSHR_W-1:0] ticket_next;
    logic              ready_stay;
    logic              ready_step;

    assign parks_here   = alloc_turn_park && (walk_entry == ENTRY_BITS'(e));
    assign waiting_next = parks_here || (waiting[e] && !(walk_goes && walk_entry == ENTRY_BITS'(e)));
    assign ticket_next  = parks_here ? b3_walk.alloc_ticket : wait_ticket[e];
    assign ready_stay   = waiting_next && (ticket_next == oldest);
    assign ready_step   = waiting_next && (ticket_next == oldest_step);

    always_ff @(posedge clk) begin
      if (!rst_n) alloc_turn_ready[e] <= 1'b0;
      else alloc_turn_ready[e] <= advance ? ready_step : ready_stay;
    end
  end

endmodule
