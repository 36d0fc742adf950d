// -----------------------------------------------------------------------------
// iv_io_burst.sv : AXI burst decode into line walk parameters
// -----------------------------------------------------------------------------

module iv_io_burst
  import iv_pkg::*;
  import iv_io_pkg::*;
(
    input  logic [S_AXI_ID_W-1:0] id,
    input  logic [    ADDR_W-1:0] addr,
    input  logic [     LEN_W-1:0] len,
    input  logic [           2:0] size,
    input  logic [           1:0] burst,
    output io_burst_t             info
);

  localparam int SPAN_W = OFF_W + 1;
  localparam logic [2:0] MAX_SIZE = 3'd5;

  logic [        2:0] size_used;
  logic [ SPAN_W-1:0] total;
  logic [ SPAN_W-1:0] aligned;
  // only the line bits of the last byte are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SPAN_W-1:0] last_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] incr_lines;
  logic [COUNT_W-1:0] wrap_lines;
  logic               refused;
  logic               wrap;

  // ---------------------------------------------------------------------------
  // Span of the burst
  // ---------------------------------------------------------------------------
  // Sizes above the bus width are outside AXI4 and are walked as 32 bytes.
  assign size_used = (size > MAX_SIZE) ? MAX_SIZE : size;
  assign total     = (SPAN_W'(len) + SPAN_W'(1)) << size_used;
  assign aligned   = SPAN_W'(addr[PAGE_OFF_W-1:0]) & ~((SPAN_W'(1) << size_used) - SPAN_W'(1));
  assign last_byte = aligned + total - SPAN_W'(1);

  assign incr_lines = COUNT_W'(last_byte[SPAN_W-1:LINE_OFF_W]
                    - (SPAN_W - LINE_OFF_W)'(addr[PAGE_OFF_W-1:LINE_OFF_W])) + COUNT_W'(1);
  assign wrap_lines = (total > SPAN_W'(LINE_BYTES)) ? COUNT_W'(total[SPAN_W-1:LINE_OFF_W])
                                                    : COUNT_W'(1);

  assign refused = (burst == AXI_FIXED) || (burst == AXI_RESERVED);
  assign wrap    = (burst == AXI_WRAP);

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  always_comb begin
    info           = '0;
    info.id        = id;
    info.addr      = addr;
    info.line      = addr[ADDR_W-1:LINE_OFF_W];
    info.offset    = OFF_W'(addr[PAGE_OFF_W-1:0]);
    info.size      = size_used;
    info.len       = len;
    info.fixed     = refused;
    info.wrap      = wrap;
    info.cmask     = CMASK_W'(total - SPAN_W'(1));
    info.line_mask = (total > SPAN_W'(LINE_BYTES)) ? WRAP_LINE_W'(wrap_lines - COUNT_W'(1)) : '0;
    info.lines     = refused ? '0 : (wrap ? wrap_lines : incr_lines);
    info.revisit   = wrap && (total > SPAN_W'(LINE_BYTES)) && (addr[LINE_OFF_W-1:0] != '0);
  end

endmodule
