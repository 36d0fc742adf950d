// -----------------------------------------------------------------------------
// iv_bump_if.sv : register access to one bank's bump pointers
// -----------------------------------------------------------------------------

interface iv_bump_if;
  import iv_pkg::*;

  // BUMP_LO and BUMP_HI writes addressed to this bank
  logic                   write_lo;
  logic                   write_hi;
  logic [    TABLE_W-1:0] write_table;
  logic [           31:0] write_data;

  // pointer of one table, read by the register unit
  logic [    TABLE_W-1:0] read_table;
  logic [LINE_ADDR_W-1:0] read_line;

  modport csr(
      output write_lo,
      output write_hi,
      output write_table,
      output write_data,
      output read_table,
      input read_line
  );

  modport bank(
      input write_lo,
      input write_hi,
      input write_table,
      input write_data,
      input read_table,
      output read_line
  );

endinterface
