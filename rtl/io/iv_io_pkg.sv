// -----------------------------------------------------------------------------
// iv_io_pkg.sv : host port burst descriptor
// -----------------------------------------------------------------------------

package iv_io_pkg;
  import iv_pkg::*;

  // Offsets are kept below 16 KiB, which covers any INCR burst that starts
  // inside a 4 KiB page, so the beat and line walks need no full address add.
  localparam int OFF_W = 14;
  localparam int LEN_W = 8;
  localparam int COUNT_W = 8;
  localparam int CMASK_W = 9;
  localparam int WRAP_LINE_W = 3;

  localparam logic [1:0] AXI_FIXED = 2'd0;
  localparam logic [1:0] AXI_WRAP = 2'd2;
  localparam logic [1:0] AXI_RESERVED = 2'd3;
  localparam logic [1:0] AXI_OKAY = 2'd0;
  localparam logic [1:0] AXI_SLVERR = 2'd2;

  typedef struct packed {
    logic [S_AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]      addr;
    logic [LINE_ADDR_W-1:0] line;         // first line
    logic [OFF_W-1:0]       offset;       // start offset within the page
    logic [2:0]             size;
    logic [LEN_W-1:0]       len;          // beats minus one
    logic                   fixed;        // FIXED or reserved type, refused
    logic                   wrap;
    logic [CMASK_W-1:0]     cmask;        // WRAP container size minus one
    logic [WRAP_LINE_W-1:0] line_mask;    // WRAP container lines minus one
    logic [COUNT_W-1:0]     lines;        // line operations, zero when refused
    logic                   revisit;      // WRAP ends in its first line
  } io_burst_t;

  // ---------------------------------------------------------------------------
  // Beat walk
  // ---------------------------------------------------------------------------
  function automatic logic [OFF_W-1:0] next_offset(
      logic [2:0] size, logic wrap, logic [CMASK_W-1:0] container, logic [OFF_W-1:0] offset);
    logic [OFF_W-1:0] bytes;
    logic [OFF_W-1:0] aligned;
    logic [OFF_W-1:0] cmask;
    bytes   = OFF_W'(1) << size;
    aligned = offset & ~(bytes - OFF_W'(1));
    cmask   = OFF_W'(container);
    if (wrap) return (offset & ~cmask) | ((aligned + bytes) & cmask);
    return aligned + bytes;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] next_line(
      logic wrap, logic [WRAP_LINE_W-1:0] line_mask, logic [LINE_ADDR_W-1:0] line);
    logic [WRAP_LINE_W-1:0] low;
    if (!wrap) return line + LINE_ADDR_W'(1);
    low = (line[WRAP_LINE_W-1:0] & ~line_mask)
        | ((line[WRAP_LINE_W-1:0] + WRAP_LINE_W'(1)) & line_mask);
    return {line[LINE_ADDR_W-1:WRAP_LINE_W], low};
  endfunction

  // byte lanes of one beat, from its address up to the end of its size
  function automatic logic [BEAT_BYTES-1:0] lane_mask(logic [2:0] size, logic [4:0] lane);
    logic [4:0] low_mask;
    logic [4:0] last_lane;
    logic [BEAT_BYTES-1:0] mask;
    low_mask  = 5'((6'd1 << size) - 6'd1);
    last_lane = lane | low_mask;
    for (int i = 0; i < BEAT_BYTES; i++) mask[i] = (5'(i) >= lane) && (5'(i) <= last_lane);
    return mask;
  endfunction

endpackage
