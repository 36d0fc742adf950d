// -----------------------------------------------------------------------------
// iv_hash_alloc_chk.sv : overflow allocation assertions
// -----------------------------------------------------------------------------

module iv_hash_alloc_chk
  import iv_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_BANKS  = 8,
    parameter int BANK_BITS  = $clog2(NUM_BANKS),
    parameter int PTR_W      = LINE_ADDR_W - BANK_BITS,
    parameter int FREE_W     = LINE_ADDR_W + 2 - BANK_BITS,
    parameter int COUNT_W    = $clog2(MAX_MSHRS + 1)
) (
    input logic clk,
    input logic rst_n,

    // descriptors, of which only the overflow fields are read, and restarts
    input iv_desc_t [NUM_TABLES-1:0] desc,
    input logic     [NUM_TABLES-1:0] restart,
    input logic     [NUM_TABLES-1:0] reload,

    // allocation
    input logic                 alloc_valid,
    input logic [  TABLE_W-1:0] alloc_table,
    input logic                 take,
    input logic                 alloc_done,
    input logic                 alloc_ok,
    input logic [BANK_BITS-1:0] alloc_bank,

    // register access
    input logic [NUM_TABLES-1:0] write_lo_hit,
    input logic [NUM_TABLES-1:0] write_hi_hit,
    input logic [ BANK_BITS-1:0] read_bank,
    input logic                  select_valid,
    input logic [   TABLE_W-1:0] select_table,
    input logic                  sum_valid,
    input logic [   TABLE_W-1:0] sum_table,
    input logic                  recount_valid,
    input logic [   TABLE_W-1:0] recount_table,

    // state
    input logic [NUM_TABLES-1:0][  PTR_W-1:0] pointer,
    input logic [NUM_TABLES-1:0][ FREE_W-1:0] free_lines,
    input logic [NUM_TABLES-1:0][COUNT_W-1:0] unfinished,
    input logic [NUM_TABLES-1:0]              starting,
    input logic [NUM_TABLES-1:0]              finishing,
    input logic                               hold
);

  localparam logic [BANK_BITS-1:0] BANK_ID = BANK_BITS'(BANK_INDEX);
  localparam int SUM_W = LINE_ADDR_W + 2;
  localparam logic [SUM_W-1:0] LINE_SPACE = SUM_W'(1) << LINE_ADDR_W;

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Region of each table
  // ===========================================================================
  // The free-count rules hold for regions that end, with the bank's rounding,
  // inside the line address space. A pointer write is followed by three cycles
  // in which its table's free count is rebuilt, and a restart by one.
  logic [NUM_TABLES-1:0][SUM_W-1:0] region_end;
  logic [NUM_TABLES-1:0]            in_space;
  logic [NUM_TABLES-1:0]            counting;
  logic [NUM_TABLES-1:0]            settled;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      region_end[t] = SUM_W'(desc[t].ovf_base_line) + SUM_W'(desc[t].ovf_lines);
      in_space[t]   = region_end[t] + SUM_W'(NUM_BANKS) <= LINE_SPACE;
      counting[t]   = (select_valid && select_table == TABLE_W'(t)) ||
          (sum_valid && sum_table == TABLE_W'(t)) ||
          (recount_valid && recount_table == TABLE_W'(t)) || reload[t];
      settled[t]    = in_space[t] && !counting[t] && !restart[t];
    end
  end

  // ===========================================================================
  // Allocation handshake
  // ===========================================================================
  a_done_after_valid :
  assert property (@(posedge clk) active && $past(rst_n) |-> alloc_done == $past(alloc_valid));

  a_ok_with_done :
  assert property (@(posedge clk) disable iff (!active) alloc_ok |-> alloc_done);

  a_line_in_bank :
  assert property (@(posedge clk) disable iff (!active) alloc_done |-> alloc_bank == BANK_ID);

  a_read_in_bank :
  assert property (@(posedge clk) disable iff (!active) read_bank == BANK_ID);

  a_restart_one_table :
  assert property (@(posedge clk) disable iff (!active) $onehot0(restart));

  // ===========================================================================
  // Pointers, region end and counters per table
  // ===========================================================================
  // The nets used under |=> and $past are vectors indexed by the loop
  // variable, not nets declared in the loop. For a |=> antecedent or a $past
  // argument that names only loop-local nets, Verilator 5.052 keeps one
  // sampled copy, and every iteration reads the first iteration's copy.
  logic [NUM_TABLES-1:0] taken;
  logic [NUM_TABLES-1:0] moved;

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    logic [SUM_W-1:0] pointer_line;

    assign taken[t] = take && alloc_table == TABLE_W'(t);
    assign moved[t] = restart[t] || write_lo_hit[t] || write_hi_hit[t];
    assign pointer_line = SUM_W'({pointer[t], BANK_ID});

    a_pointer_step :
    assert property (@(posedge clk) disable iff (!active) !moved[t] |=> pointer[t] == $past(
        pointer[t]
    ) + PTR_W'($past(
        taken[t]
    )));

    a_alloc_below_end :
    assert property (@(posedge clk) disable iff (!active)
        taken[t] && !counting[t] && !restart[t] |-> pointer_line < region_end[t]);

    a_reload_refuses :
    assert property (@(posedge clk) disable iff (!active) reload[t] |-> !taken[t]);

    a_full_at_end :
    assert property (@(posedge clk) disable iff (!active)
        alloc_valid && alloc_table == TABLE_W'(t) && !take && settled[t] |->
        pointer_line >= region_end[t]);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!active)
        finishing[t] && !starting[t] |-> unfinished[t] != '0);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!active)
        starting[t] && !finishing[t] |-> unfinished[t] < COUNT_W'(MAX_MSHRS));

    c_full :
    cover property (@(posedge clk) disable iff (!active)
        alloc_valid && alloc_table == TABLE_W'(t) && !take);
  end

  a_hold_needs_unfinished :
  assert property (@(posedge clk) disable iff (!active) hold |-> unfinished != '0);

  // ===========================================================================
  // Free count, immediate form
  // ===========================================================================
  // The free count equals the bank's lines between the pointer and the region
  // end. This form also serves the formal tools, which take immediate
  // assertions.
  logic [NUM_TABLES-1:0][SUM_W-1:0] expected_free;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      expected_free[t] = '0;
      if (SUM_W'({pointer[t], BANK_ID}) < region_end[t]) begin
        expected_free[t] = (region_end[t] - SUM_W'({pointer[t], BANK_ID}) +
                            SUM_W'(NUM_BANKS - 1)) >> BANK_BITS;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (settled[t]) begin
          a_free_count : assert (SUM_W'(free_lines[t]) == expected_free[t]);
        end
        a_unfinished_bound : assert (unfinished[t] <= COUNT_W'(MAX_MSHRS));
      end
    end
  end

endmodule
