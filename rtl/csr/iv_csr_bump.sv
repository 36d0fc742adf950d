// -----------------------------------------------------------------------------
// iv_csr_bump.sv : overflow bump pointer registers
// -----------------------------------------------------------------------------

module iv_csr_bump
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    // register write
    input logic               write_lo,
    input logic               write_hi,
    input logic [ BANK_W-1:0] write_bank,
    input logic [TABLE_W-1:0] write_table,
    input logic [       31:0] write_data,

    // restart at the overflow base
    input logic [NUM_TABLES-1:0]                  restart,
    input logic [NUM_TABLES-1:0][LINE_ADDR_W-1:0] ovf_base_line,

    // register read
    input  logic [ BANK_W-1:0] read_bank,
    input  logic [TABLE_W-1:0] read_table,
    output logic [       31:0] read_lo,
    output logic [       31:0] read_hi
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int HIGH_W = LINE_ADDR_W - BANK_BITS;

  // the _LO register holds line bits 25:0 and the _HI register bits 33:26
  localparam int LO_LINE_BITS = 26;
  localparam int LO_HIGH_W = LO_LINE_BITS - BANK_BITS;

  // Only the line bits above the bank bits are stored. The bank bits are the
  // bank number, so the reset value b x 64 is zero here.
  logic [ NUM_TABLES-1:0][NUM_BANKS-1:0][HIGH_W-1:0] pointer;

  // ===========================================================================
  // Starting lines
  // ===========================================================================
  // A write reaches one table per cycle, so one incrementer serves every table.
  logic [LINE_ADDR_W-1:0]                            base;
  logic [     HIGH_W-1:0]                            base_high;
  logic [     HIGH_W-1:0]                            base_next;
  logic [  BANK_BITS-1:0]                            base_bank;

  always_comb begin
    base = '0;
    for (int t = 0; t < NUM_TABLES; t++) begin
      if (restart[t]) base = base | ovf_base_line[t];
    end
  end

  assign base_high = base[LINE_ADDR_W-1:BANK_BITS];
  assign base_bank = base[BANK_BITS-1:0];
  assign base_next = base_high + HIGH_W'(1);

  // ===========================================================================
  // Storage
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (restart[t]) begin
            pointer[t][b] <= (BANK_BITS'(b) >= base_bank) ? base_high : base_next;
          end else if (write_table == TABLE_W'(t) && write_bank == BANK_W'(b)) begin
            if (write_lo) pointer[t][b][LO_HIGH_W-1:0] <= write_data[31:LINE_OFF_W+BANK_BITS];
            if (write_hi) pointer[t][b][HIGH_W-1:LO_HIGH_W] <= write_data[7:0];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================
  // A read in the cycle of a restart returns the starting line, because the
  // setup cycle of the next transfer samples the pointer as it is written.
  logic [HIGH_W-1:0] selected;
  logic [HIGH_W-1:0] read_start;

  assign read_start = (read_bank[BANK_BITS-1:0] >= base_bank) ? base_high : base_next;
  assign selected = restart[read_table] ? read_start
                                        : pointer[read_table][read_bank[BANK_BITS-1:0]];
  assign read_lo = {selected[LO_HIGH_W-1:0], read_bank[BANK_BITS-1:0], LINE_OFF_W'(0)};
  assign read_hi = {24'd0, selected[HIGH_W-1:LO_HIGH_W]};

  // bank bits of the written address and of wide bank numbers are not stored
  logic unused_bits;
  assign unused_bits = ^{write_data, read_bank, write_bank};

endmodule
