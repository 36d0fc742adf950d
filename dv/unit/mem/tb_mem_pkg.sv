// -----------------------------------------------------------------------------
// tb_mem_pkg.sv : memory contents and shared records for tb_mem
// -----------------------------------------------------------------------------

package tb_mem_pkg;
  import iv_pkg::*;

  // ---------------------------------------------------------------------------
  // Memory contents
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mix(logic [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [BEAT_W-1:0] read_beat(logic [LINE_ADDR_W-1:0] line, logic beat);
    logic [BEAT_W-1:0] data;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      data[32*w+:32] = mix(line[31:0] ^ mix({line[LINE_ADDR_W-1:32], 20'h0, 1'(beat), 4'(w)}));
    end
    return data;
  endfunction

  // lines whose reads or writes the memory answers with an error
  function automatic logic read_fails(logic [LINE_ADDR_W-1:0] line);
    return (mix(line[31:0] ^ 32'h5a5a_0001) % 61) == 0;
  endfunction

  function automatic logic write_fails(logic [LINE_ADDR_W-1:0] line);
    return (mix(line[31:0] ^ 32'h0f0f_0002) % 53) == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Shared records
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [BEAT_W-1:0] data[2];
    logic              poison[2];
  } stored_line_t;

  stored_line_t store[logic [LINE_ADDR_W-1:0]];

  longint now;

  // demand reads not yet on the address channel, by {bank, entry}
  longint demand_since[2][int];
  // reads that are still unpromoted prefetches, by {bank, entry}
  bit prefetch_read[int];

  int read_error_lines;
  int write_error_lines;

endpackage
