// -----------------------------------------------------------------------------
// iv_mshr_offer.sv : drain, snoop data write and sweep offers
// -----------------------------------------------------------------------------

module iv_mshr_offer
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [  NUM_MSHRS-1:0] busy,
    output logic        [     MSHR_W-1:0] drain_entry,
    input  logic        [  NUM_MSHRS-1:0] drain_issued,
    output logic        [LINE_ADDR_W-1:0] drain_line,
    output bank_op_e                      drain_op,
    output logic                          drain_valid,
    output logic        [      WAY_W-1:0] drain_way,
    input  logic                          drain_take,
    input  logic      [ BEAT_COUNT_W-1:0] fill_beats   [NUM_MSHRS],
    output logic        [  NUM_MSHRS-1:0] fill_busy,
    output logic        [LINE_ADDR_W-1:0] fill_line    [NUM_MSHRS],
    input  logic        [  NUM_MSHRS-1:0] job_active,
    input  logic        [  NUM_MSHRS-1:0] job_armed,
    input  logic        [  NUM_MSHRS-1:0] job_pending,
    input  entry_kind_e                   kind         [NUM_MSHRS],
    input  logic        [LINE_ADDR_W-1:0] line         [NUM_MSHRS],
    output logic        [  NUM_MSHRS-1:0] maint_ready,
    input  logic        [  NUM_MSHRS-1:0] outcome_valid,
    input  logic        [  NUM_MSHRS-1:0] snpwr_issued,
    input  logic        [  NUM_MSHRS-1:0] snpwr_needed,
    input  logic        [  NUM_MSHRS-1:0] valid,
    input  logic        [      WAY_W-1:0] way          [NUM_MSHRS]
);

  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  // ===========================================================================
  // Drain and snoop data write offers
  // ===========================================================================
  logic [NUM_MSHRS-1:0] drain_ready;
  logic [NUM_MSHRS-1:0] snpwr_ready;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_offer
    assign drain_ready[e] = valid[e] && busy[e] && (kind[e] == KIND_FILL || kind[e] == KIND_ALLOC) &&
        fill_beats[e] == BEAT_COUNT_W'(BEATS_PER_LINE) &&
        job_armed[e] && !job_pending[e] && !job_active[e] && !drain_issued[e];
    assign snpwr_ready[e] = valid[e] && busy[e] &&
        (kind[e] == KIND_COHERENT || kind[e] == KIND_MAINT) &&
        snpwr_needed[e] && !snpwr_issued[e];
  end

  // The offer is registered, because the pick among the entries and the read
  // of the picked entry's line reach the tag address in issue. The next offer
  // skips an entry taken in this cycle, and an offer whose entry is no longer
  // ready is withdrawn. An entry that becomes ready is offered a cycle later.
  logic [ NUM_MSHRS-1:0] offer_ready;
  logic                  offer_next;
  bank_op_e              offer_op_next;
  logic [ENTRY_BITS-1:0] offer_entry_next;
  logic [ NUM_MSHRS-1:0] offer_hot_q;
  logic [ENTRY_BITS-1:0] offer_entry_q;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_offer_ready
    assign offer_ready[e] = (drain_ready[e] || snpwr_ready[e]) &&
        !(drain_take && drain_entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e));
  end

  always_comb begin
    offer_next       = 1'b0;
    offer_op_next    = BOP_DRAIN;
    offer_entry_next = '0;
    for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
      if (offer_ready[e]) begin
        offer_next       = 1'b1;
        offer_op_next    = drain_ready[e] ? BOP_DRAIN : BOP_SNPWR;
        offer_entry_next = ENTRY_BITS'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) offer_hot_q <= '0;
    else offer_hot_q <= offer_next ? NUM_MSHRS'(1) << offer_entry_next : '0;
  end

  always_ff @(posedge clk) begin
    offer_entry_q <= offer_entry_next;
    drain_op      <= offer_op_next;
    drain_way     <= way[offer_entry_next];
    drain_line    <= line[offer_entry_next];
  end

  assign drain_valid = (offer_hot_q & (drain_ready | snpwr_ready)) != '0;
  assign drain_entry = MSHR_W'(offer_entry_q);

  // ===========================================================================
  // Sweep progress
  // ===========================================================================
  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_sweep
    assign maint_ready[e] = valid[e] && busy[e] && kind[e] == KIND_MAINT && outcome_valid[e] &&
        (!snpwr_needed[e] || snpwr_issued[e]);
    assign fill_busy[e] = valid[e] && busy[e] && (kind[e] == KIND_FILL || kind[e] == KIND_ALLOC);
    assign fill_line[e] = line[e];
  end

endmodule
