// -----------------------------------------------------------------------------
// iv_csr_maint.sv : sweep control, status and pinned-line registers
// -----------------------------------------------------------------------------

module iv_csr_maint
  import iv_pkg::*;
  import iv_csr_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    // register writes
    input logic                  ctrl_write,
    input logic                  status_write,
    input logic                  start_lo_write,
    input logic                  start_hi_write,
    input logic                  end_lo_write,
    input logic                  end_hi_write,
    input logic [APB_DATA_W-1:0] wdata,

    // table scopes
    input iv_desc_t [NUM_TABLES-1:0] desc,

    // banks
    output logic                                    sweep_start,
    output logic [ MAINT_OP_W-1:0]                  sweep_op,
    output logic [LINE_ADDR_W-1:0]                  range0_lo,
    output logic [LINE_ADDR_W-1:0]                  range0_hi,
    output logic [LINE_ADDR_W-1:0]                  range1_lo,
    output logic [LINE_ADDR_W-1:0]                  range1_hi,
    input  logic [  NUM_BANKS-1:0]                  bank_done,
    input  logic [  NUM_BANKS-1:0]                  bank_pinned,
    input  logic [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] bank_pinned_line,

    // read values and interrupt
    output logic [APB_DATA_W-1:0] ctrl_value,
    output logic [APB_DATA_W-1:0] status_value,
    output logic [APB_DATA_W-1:0] start_lo_value,
    output logic [APB_DATA_W-1:0] start_hi_value,
    output logic [APB_DATA_W-1:0] end_lo_value,
    output logic [APB_DATA_W-1:0] end_hi_value,
    output logic [APB_DATA_W-1:0] pinned_count_value,
    output logic [APB_DATA_W-1:0] pinned_lo_value,
    output logic [APB_DATA_W-1:0] pinned_hi_value,
    output logic                  maint_done
);

  localparam int COUNT_W = $clog2(NUM_BANKS + 1);

  // ===========================================================================
  // Fields
  // ===========================================================================
  logic [ MAINT_OP_W-1:0] op;
  logic                   by_table;
  logic [    TABLE_W-1:0] table_id;
  logic [LINE_ADDR_W-1:0] start_line;
  logic [LINE_ADDR_W-1:0] end_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op         <= '0;
      by_table   <= 1'b0;
      table_id   <= '0;
      start_line <= '0;
      end_line   <= '0;
    end else begin
      if (ctrl_write) begin
        op       <= wdata[MAINT_OP_LSB+:MAINT_OP_W];
        by_table <= wdata[MAINT_BY_TABLE_BIT];
        table_id <= wdata[MAINT_TABLE_LSB+:TABLE_W];
      end
      if (start_lo_write) start_line[0+:ADDR_LO_LINE_W] <= wdata[ADDR_LO_LSB+:ADDR_LO_LINE_W];
      if (start_hi_write) start_line[ADDR_LO_LINE_W+:ADDR_HI_W] <= wdata[0+:ADDR_HI_W];
      if (end_lo_write) end_line[0+:ADDR_LO_LINE_W] <= wdata[ADDR_LO_LSB+:ADDR_LO_LINE_W];
      if (end_hi_write) end_line[ADDR_LO_LINE_W+:ADDR_HI_W] <= wdata[0+:ADDR_HI_W];
    end
  end

  // ===========================================================================
  // Start, scope and completion
  // ===========================================================================
  // The scope is resolved in the cycle after the START write, from the
  // fields that write left. A table's range ends are added from the
  // registered fields in the next cycle, so the descriptor select and the
  // adds fall in different cycles, and the banks see the start one cycle
  // later. Their done flags are looked at only once they have seen it.
  logic                       launch;
  logic                       resolve;
  logic                       clamp;
  logic                       table_scope;
  logic     [LINE_ADDR_W-1:0] head_count;
  logic     [LINE_ADDR_W-1:0] ovf_lines;
  logic                       ovf_past_top;
  logic                       range_empty;
  logic                       watch;
  logic                       busy;
  logic                       done;
  logic                       complete;
  // only the table's head and overflow fields are needed
  /* verilator lint_off UNUSEDSIGNAL */
  iv_desc_t                   scope_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign launch       = ctrl_write && wdata[MAINT_START_BIT] && !busy;
  assign complete     = busy && watch && (&bank_done);
  assign scope_desc   = desc[table_id];
  assign maint_done   = complete;

  // The overflow sum carries exactly when OVF_LINES exceeds ~OVF_BASE, so the
  // carry comes from a compare beside the add. An address range leaves the
  // base at 0, which never carries.
  assign ovf_past_top = ovf_lines > ~range1_lo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      done        <= 1'b0;
      resolve     <= 1'b0;
      clamp       <= 1'b0;
      watch       <= 1'b0;
      sweep_start <= 1'b0;
      sweep_op    <= '0;
      table_scope <= 1'b0;
      head_count  <= '0;
      ovf_lines   <= '0;
      range0_lo   <= '0;
      range0_hi   <= '0;
      range1_lo   <= '0;
      range1_hi   <= '0;
    end else begin
      resolve     <= launch;
      clamp       <= resolve;
      sweep_start <= clamp;
      if (launch) busy <= 1'b1;
      if (sweep_start) watch <= 1'b1;
      if (complete) begin
        busy  <= 1'b0;
        watch <= 1'b0;
      end
      if (complete) done <= 1'b1;
      else if (status_write && wdata[MAINT_DONE_BIT]) done <= 1'b0;

      // Each range is taken modulo 2**34, with hi below lo running through
      // the top. Head addresses wrap there, while an overflow region stops
      // at the top, so its end is held at 0 when the sum carries.
      if (resolve) begin
        sweep_op    <= op;
        table_scope <= by_table;
        if (by_table) begin
          range0_lo  <= scope_desc.base_line;
          range1_lo  <= scope_desc.ovf_base_line;
          head_count <= LINE_ADDR_W'(1) << scope_desc.log2_buckets;
          ovf_lines  <= scope_desc.ovf_lines;
        end else begin
          range0_lo <= range_empty ? end_line : start_line;
          range0_hi <= end_line;
          range1_lo <= '0;
          range1_hi <= '0;
        end
      end
      if (clamp && table_scope) begin
        range0_hi <= range0_lo + head_count;
        range1_hi <= range1_lo + ovf_lines;
      end
      if (clamp && ovf_past_top) range1_hi <= '0;
    end
  end

  // The END compare is registered from the fields, which settle at least two
  // cycles before a START write can resolve.
  always_ff @(posedge clk) begin
    if (!rst_n) range_empty <= 1'b1;
    else range_empty <= (end_line <= start_line);
  end

  // ===========================================================================
  // Pinned lines met
  // ===========================================================================
  // Banks reporting in one cycle are counted together, and the lowest bank
  // gives the first address.
  logic [ APB_DATA_W-1:0] pinned_count;
  logic                   pinned_valid;
  logic [LINE_ADDR_W-1:0] pinned_line;
  logic [    COUNT_W-1:0] reports;
  logic [LINE_ADDR_W-1:0] first_line;

  always_comb begin
    reports    = '0;
    first_line = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      reports = reports + COUNT_W'(bank_pinned[b]);
      if (bank_pinned[b]) first_line = bank_pinned_line[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned_count <= '0;
      pinned_valid <= 1'b0;
      pinned_line  <= '0;
    end else if (launch) begin
      pinned_count <= '0;
      pinned_valid <= 1'b0;
    end else if (bank_pinned != '0) begin
      pinned_count <= pinned_count + 32'(reports);
      if (!pinned_valid) begin
        pinned_valid <= 1'b1;
        pinned_line  <= first_line;
      end
    end
  end

  // ===========================================================================
  // Read values
  // ===========================================================================
  always_comb begin
    ctrl_value                                  = '0;
    ctrl_value[MAINT_OP_LSB+:MAINT_OP_W]        = op;
    ctrl_value[MAINT_BY_TABLE_BIT]              = by_table;
    ctrl_value[MAINT_TABLE_LSB+:TABLE_W]        = table_id;

    status_value                                = '0;
    status_value[MAINT_BUSY_BIT]                = busy;
    status_value[MAINT_DONE_BIT]                = done;

    pinned_hi_value                             = addr_hi(pinned_line);
    pinned_hi_value[MAINT_PINNED_VALID_BIT]     = pinned_valid;
  end

  assign start_lo_value     = addr_lo(start_line);
  assign start_hi_value     = addr_hi(start_line);
  assign end_lo_value       = addr_lo(end_line);
  assign end_hi_value       = addr_hi(end_line);
  assign pinned_count_value = pinned_count;
  assign pinned_lo_value    = addr_lo(pinned_line);

endmodule
