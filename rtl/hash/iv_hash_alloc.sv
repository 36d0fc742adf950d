// -----------------------------------------------------------------------------
// iv_hash_alloc.sv : per-bank overflow bump pointers
// -----------------------------------------------------------------------------

module iv_hash_alloc
  import iv_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_BANKS  = 8
) (
    input logic           clk,
    input logic           rst_n,
    iv_cfg_if.user  cfg,
    iv_bump_if.bank bump,

    // one overflow line per cycle
    input  logic                   alloc_valid,
    input  logic [    TABLE_W-1:0] alloc_table,
    output logic                   alloc_done,
    output logic                   alloc_ok,
    output logic [LINE_ADDR_W-1:0] alloc_line,

    // unfinished Insert and UpsertAdd operations
    input  logic               start_valid,
    input  logic [TABLE_W-1:0] start_table,
    input  logic               finish_valid,
    input  logic [TABLE_W-1:0] finish_table,
    input  logic [TABLE_W-1:0] check_table,
    output logic               hold
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam logic [BANK_BITS-1:0] BANK_ID = BANK_BITS'(BANK_INDEX);

  // pointer bits above the bank bits
  localparam int PTR_W = LINE_ADDR_W - BANK_BITS;

  // base + lines + NUM_BANKS - 1 needs two bits above the line address
  localparam int SUM_W = LINE_ADDR_W + 2;
  localparam int FREE_W = SUM_W - BANK_BITS;
  localparam int BANK_GAP = NUM_BANKS - 1 - BANK_INDEX;
  localparam logic [SUM_W-1:0] ROUND_UP = SUM_W'(BANK_GAP);

  // the top of the line address space in pointer units
  localparam logic [FREE_W-1:0] TOP_UNITS = FREE_W'(1) << PTR_W;

  // unfinished counts, sized for the largest build
  localparam int COUNT_W = $clog2(MAX_MSHRS + 1);

  // the _LO register holds line bits 25:0, the _HI register bits 33:26
  localparam int LO_LINE_BITS = 26;
  localparam int HI_LINE_BITS = LINE_ADDR_W - LO_LINE_BITS;
  localparam int LO_PTR_W = LO_LINE_BITS - BANK_BITS;
  localparam int LO_DATA_LSB = LINE_OFF_W + BANK_BITS;

  // ===========================================================================
  // State per table
  // ===========================================================================
  // free_lines counts the lines of the table's overflow region that are still
  // free in this bank. It decides every allocation, so the region end is
  // never compared on the allocation path.
  logic [ NUM_TABLES-1:0][  PTR_W-1:0] pointer;
  logic [ NUM_TABLES-1:0][ FREE_W-1:0] free_lines;
  logic [ NUM_TABLES-1:0][COUNT_W-1:0] unfinished;

  // ===========================================================================
  // Restart at the overflow base
  // ===========================================================================
  // The register unit writes one descriptor per cycle, so one adder set
  // serves every table.
  logic [ NUM_TABLES-1:0] restart;
  logic [LINE_ADDR_W-1:0] restart_base;
  logic [LINE_ADDR_W-1:0] restart_lines;
  logic [      SUM_W-1:0] start_sum;
  logic [      PTR_W-1:0] start_pointer;

  assign restart = cfg.ovf_reset;

  always_comb begin
    restart_base  = '0;
    restart_lines = '0;
    for (int t = 0; t < NUM_TABLES; t++) begin
      if (restart[t]) begin
        restart_base  = restart_base | cfg.desc[t].ovf_base_line;
        restart_lines = restart_lines | cfg.desc[t].ovf_lines;
      end
    end
  end

  // Base and end are rounded up to the bank's lines and counted in pointer
  // units.
  assign start_sum = SUM_W'(restart_base) + ROUND_UP;
  assign start_pointer = start_sum[LINE_ADDR_W-1:BANK_BITS];

  // ===========================================================================
  // Free count after a restart
  // ===========================================================================
  // The pointer restarts in the cycle of the pulse, but the free count is
  // zeroed then and loaded a cycle later from the registered region. The
  // table refuses allocation in that cycle, which keeps the region arithmetic
  // off the wide restart select.
  logic [NUM_TABLES-1:0] reload;
  logic [     SUM_W-1:0] reload_start;
  logic [LINE_ADDR_W-1:0] reload_lines;
  logic [     SUM_W-1:0] reload_end_sum;
  logic [     SUM_W-1:0] reload_inside_sum;
  logic [    FREE_W-1:0] reload_inside;
  logic [    FREE_W-1:0] reload_clamped;
  logic [    FREE_W-1:0] reload_free;

  always_ff @(posedge clk) begin
    if (!rst_n) reload <= '0;
    else reload <= restart;
  end

  always_ff @(posedge clk) begin
    reload_start <= start_sum;
    reload_lines <= restart_lines;
  end

  // The bank's lines in the region are its lines below the end less those
  // below the start, which is the size plus the start's offset in a bank
  // stride, counted in strides. A region whose end passes the top of the
  // line address space ends at the top and does not wrap to line 0.
  assign reload_end_sum = reload_start + SUM_W'(reload_lines);
  assign reload_inside_sum = SUM_W'(reload_lines) + SUM_W'(reload_start[BANK_BITS-1:0]);
  assign reload_inside = reload_inside_sum[SUM_W-1:BANK_BITS];
  assign reload_clamped = TOP_UNITS - reload_start[SUM_W-1:BANK_BITS];
  assign reload_free = reload_end_sum[SUM_W-1:BANK_BITS] > TOP_UNITS ? reload_clamped :
      reload_inside;

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic [NUM_TABLES-1:0] write_lo_hit;
  logic [NUM_TABLES-1:0] write_hi_hit;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      write_lo_hit[t] = bump.write_lo && bump.write_table == TABLE_W'(t) && !restart[t];
      write_hi_hit[t] = bump.write_hi && bump.write_table == TABLE_W'(t) && !restart[t];
    end
  end

  // ===========================================================================
  // Free count after a register write
  // ===========================================================================
  // The count of a written pointer is rebuilt in three stages: the table's
  // region is selected, its end is summed in pointer units, and the distance
  // to the pointer is taken. The table must be idle while software writes
  // its pointer, because the count is stale for those three cycles.
  logic                   select_valid;
  logic [    TABLE_W-1:0] select_table;
  logic                   sum_valid;
  logic [    TABLE_W-1:0] sum_table;
  logic [LINE_ADDR_W-1:0] sum_base;
  logic [LINE_ADDR_W-1:0] sum_lines;
  logic [      SUM_W-1:0] end_sum;
  logic                   recount_valid;
  logic [    TABLE_W-1:0] recount_table;
  logic [     FREE_W-1:0] recount_end;
  logic [       FREE_W:0] recount_diff;
  logic [       FREE_W:0] recount_diff_taken;
  logic [     FREE_W-1:0] recount_free;
  logic [     FREE_W-1:0] recount_free_taken;

  assign end_sum = SUM_W'(sum_base) + SUM_W'(sum_lines) + ROUND_UP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid  <= 1'b0;
      select_table  <= '0;
      sum_valid     <= 1'b0;
      sum_table     <= '0;
      sum_base      <= '0;
      sum_lines     <= '0;
      recount_valid <= 1'b0;
      recount_table <= '0;
      recount_end   <= '0;
    end else begin
      select_valid  <= (|write_lo_hit) || (|write_hi_hit);
      select_table  <= bump.write_table;
      sum_valid     <= select_valid && !restart[select_table];
      sum_table     <= select_table;
      sum_base      <= cfg.desc[select_table].ovf_base_line;
      sum_lines     <= cfg.desc[select_table].ovf_lines;
      recount_valid <= sum_valid && !restart[sum_table];
      recount_table <= sum_table;
      recount_end   <= end_sum[SUM_W-1:BANK_BITS] > TOP_UNITS ? TOP_UNITS :
          end_sum[SUM_W-1:BANK_BITS];
    end
  end

  // An allocation of the table in the last stage's cycle takes one line off.
  // Both counts are formed, so the table number only selects between them.
  assign recount_diff = {1'b0, recount_end} - (FREE_W + 1)'(pointer[recount_table]);
  assign recount_diff_taken = {1'b0, recount_end} + ~(FREE_W + 1)'(pointer[recount_table]);
  assign recount_free = recount_diff[FREE_W] ? '0 : recount_diff[FREE_W-1:0];
  assign recount_free_taken = recount_diff_taken[FREE_W] ? '0 : recount_diff_taken[FREE_W-1:0];

  // ===========================================================================
  // Allocation
  // ===========================================================================
  logic [NUM_TABLES-1:0] has_free;
  logic                  take;
  logic [NUM_TABLES-1:0] taken;
  logic [     PTR_W-1:0] chosen_pointer;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) has_free[t] = free_lines[t] != '0;
  end

  // Every table steps its own pointer and count, so the late table number
  // only selects and enables.
  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) taken[t] = take && alloc_table == TABLE_W'(t);
  end

  assign take = alloc_valid && has_free[alloc_table];
  assign chosen_pointer = pointer[alloc_table];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_done <= 1'b0;
      alloc_ok   <= 1'b0;
      alloc_line <= '0;
    end else begin
      alloc_done <= alloc_valid;
      alloc_ok   <= take;
      alloc_line <= {chosen_pointer, BANK_ID};
    end
  end

  // ===========================================================================
  // Pointers and free counts
  // ===========================================================================
  // A restart wins over a register write, and both win over an allocation.
  // Taking the bank's last line below the top wraps the pointer to the
  // bank's lowest line, which is what BUMP then reads. The count is zero by
  // then, so nothing is taken there until the pointer is written or reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer    <= '0;
      free_lines <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (restart[t]) begin
          pointer[t] <= start_pointer;
        end else if (write_lo_hit[t] || write_hi_hit[t]) begin
          if (write_lo_hit[t]) pointer[t][LO_PTR_W-1:0] <= bump.write_data[LO_DATA_LSB+:LO_PTR_W];
          if (write_hi_hit[t]) pointer[t][PTR_W-1:LO_PTR_W] <= bump.write_data[HI_LINE_BITS-1:0];
        end else if (taken[t]) begin
          pointer[t] <= pointer[t] + PTR_W'(1);
        end

        if (restart[t]) begin
          free_lines[t] <= '0;
        end else if (reload[t]) begin
          free_lines[t] <= reload_free;
        end else if (recount_valid && recount_table == TABLE_W'(t)) begin
          free_lines[t] <= taken[t] ? recount_free_taken : recount_free;
        end else if (taken[t]) begin
          free_lines[t] <= free_lines[t] - FREE_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Register read
  // ===========================================================================
  // A read in the cycle of a restart returns the starting line, because the
  // next transfer's setup cycle samples the pointer while it is written.
  logic [PTR_W-1:0] read_pointer;

  assign read_pointer   = restart[bump.read_table] ? start_pointer : pointer[bump.read_table];
  assign bump.read_line = {read_pointer, BANK_ID};

  // ===========================================================================
  // Unfinished updates and the hold
  // ===========================================================================
  logic [NUM_TABLES-1:0] starting;
  logic [NUM_TABLES-1:0] finishing;
  logic [NUM_TABLES-1:0] few_free;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      starting[t]  = start_valid && start_table == TABLE_W'(t);
      finishing[t] = finish_valid && finish_table == TABLE_W'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unfinished <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (starting[t] && !finishing[t]) unfinished[t] <= unfinished[t] + COUNT_W'(1);
        else if (finishing[t] && !starting[t]) unfinished[t] <= unfinished[t] - COUNT_W'(1);
      end
    end
  end

  // Each table's comparison works on flops alone, so the new operation's
  // table only picks one bit.
  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      few_free[t] = unfinished[t] != '0 && free_lines[t][FREE_W-1:COUNT_W] == '0 &&
          free_lines[t][COUNT_W-1:0] <= unfinished[t];
    end
  end

  assign hold = few_free[check_table];

  // bank bits of written words and the sums' rounding bits are not stored
  logic unused_bits;
  assign unused_bits = ^{bump.write_data, end_sum[BANK_BITS-1:0], reload_end_sum[BANK_BITS-1:0],
                         reload_inside_sum[BANK_BITS-1:0]};

endmodule
