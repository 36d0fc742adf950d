// -----------------------------------------------------------------------------
// iv_bank_mem_if.sv : bank to memory port channels
// -----------------------------------------------------------------------------

interface iv_bank_mem_if;
  import iv_pkg::*;

  // line reads, sent when a fill is allocated
  logic                   rd_valid;
  iv_mem_rd_t             rd_req;
  logic                   rd_ready;

  // a demand request merged into a queued prefetch read
  logic                   promote_valid;
  logic [     MSHR_W-1:0] promote_entry;

  // read data into the fill buffers, always accepted
  logic                   fill_valid;
  iv_fill_beat_t          fill;

  // write-backs, two beats per line
  logic                   wb_valid;
  iv_wb_beat_t            wb_beat;
  logic                   wb_ready;

  // write responses, always accepted
  logic                   wb_done_valid;
  iv_wb_done_t            wb_done;

  // prefetches into the bank at the lowest issue priority
  logic                   pf_valid;
  logic [LINE_ADDR_W-1:0] pf_line;
  logic                   pf_ready;

  modport bank(
      output rd_valid,
      output rd_req,
      input rd_ready,
      output promote_valid,
      output promote_entry,
      input fill_valid,
      input fill,
      output wb_valid,
      output wb_beat,
      input wb_ready,
      input wb_done_valid,
      input wb_done,
      input pf_valid,
      input pf_line,
      output pf_ready
  );

  modport mem(
      input rd_valid,
      input rd_req,
      output rd_ready,
      input promote_valid,
      input promote_entry,
      output fill_valid,
      output fill,
      input wb_valid,
      input wb_beat,
      output wb_ready,
      output wb_done_valid,
      output wb_done,
      output pf_valid,
      output pf_line,
      input pf_ready
  );

endinterface
