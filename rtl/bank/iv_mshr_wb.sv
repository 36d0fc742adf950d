// -----------------------------------------------------------------------------
// iv_mshr_wb.sv : eight-line write-back buffer
// -----------------------------------------------------------------------------

module iv_mshr_wb
  import iv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation at decide
    input  logic                   alloc,
    input  logic [       WB_W-1:0] alloc_index,
    input  logic [LINE_ADDR_W-1:0] alloc_line,
    input  logic                   alloc_dirty,
    input  logic                   alloc_wait_job,
    // a cleaned line stays in its way, which no victim choice may take
    // before the write response
    input  logic                   alloc_keep,
    input  logic [      SET_W-1:0] alloc_set,
    input  logic [      WAY_W-1:0] alloc_way,
    // set of the flit in B2, checked a cycle early for its decide
    input  logic [      SET_W-1:0] next_query_set,
    output logic [   MAX_WAYS-1:0] way_held,
    output logic [ WB_ENTRIES-1:0] busy,
    output logic                   free_valid,
    output logic [       WB_W-1:0] free_index,

    // line lookup for the write-back and re-fetch hazard, against the line
    // of the flit behind the decide flit a cycle ahead
    input  logic [LINE_ADDR_W-1:0] next_query_line,
    output logic                   holds,

    // victim beats from the data array
    input logic              move_we,
    input logic [  WB_W-1:0] move_index,
    input logic              move_beat,
    input logic [BEAT_W-1:0] move_data,
    input logic              move_poison,
    input logic              moved,
    input logic [  WB_W-1:0] moved_index,

    // M data from the victim's back-invalidation
    input  logic              snoop_we,
    input  logic [  WB_W-1:0] snoop_index,
    input  logic              snoop_beat,
    input  logic [BEAT_W-1:0] snoop_data,
    output logic              snoop_ready,
    input  logic              job_done,
    input  logic [  WB_W-1:0] job_index,
    input  logic              job_dirty,

    // memory side
    output logic        wb_valid,
    output iv_wb_beat_t wb_beat,
    input  logic        wb_ready,
    input  logic        wb_done_valid,
    // a write error is logged by the memory ports
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_wb_done_t wb_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic freed
);

  localparam int BEAT_ADDR_W = WB_W + 1;

  logic [    WB_ENTRIES-1:0] valid;
  logic    [LINE_ADDR_W-1:0] line     [WB_ENTRIES];
  logic [    WB_ENTRIES-1:0] dirty;
  logic [    WB_ENTRIES-1:0] is_moved;
  logic [    WB_ENTRIES-1:0] job_wait;
  logic [BEATS_PER_LINE-1:0] poison   [WB_ENTRIES];
  logic [    WB_ENTRIES-1:0] keep;
  logic [         SET_W-1:0] keep_set [WB_ENTRIES];
  logic [         WAY_W-1:0] keep_way [WB_ENTRIES];

  assign busy = valid;

  // ---------------------------------------------------------------------------
  // Kept ways
  // ---------------------------------------------------------------------------
  // The kept sets are compared with the set of the flit in B2 and the results
  // registered, and an entry allocated at the end of that cycle uses the
  // registered compare of its allocation set instead.
  logic [WB_ENTRIES-1:0] keep_set_early;
  logic [WB_ENTRIES-1:0] keep_set_written;
  logic                  alloc_same_set;
  logic [WB_ENTRIES-1:0] keep_set_hit;

  always_ff @(posedge clk) begin
    alloc_same_set <= alloc_set == next_query_set;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      keep_set_early[i]   <= keep_set[i] == next_query_set;
      keep_set_written[i] <= alloc && (alloc_index == WB_W'(i));
    end
  end

  for (genvar i = 0; i < WB_ENTRIES; i++) begin : g_keep_hit
    assign keep_set_hit[i] = keep_set_written[i] ? alloc_same_set : keep_set_early[i];
  end

  always_comb begin
    way_held = '0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (valid[i] && keep[i] && keep_set_hit[i]) way_held[keep_way[i]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Free slot and line lookup
  // ---------------------------------------------------------------------------
  // Each line is compared with the next flit's line and registered, and a
  // line written now is compared as it is written.
  logic [WB_ENTRIES-1:0] line_same;
  logic                  alloc_line_next;

  assign alloc_line_next = (alloc_line == next_query_line);

  always_ff @(posedge clk) begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      line_same[i] <= (alloc && alloc_index == WB_W'(i)) ? alloc_line_next :
          (line[i] == next_query_line);
    end
  end

  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    holds      = 1'b0;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_valid = 1'b1;
        free_index = WB_W'(i);
      end
    end
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (valid[i] && line_same[i]) holds = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Line storage
  // ---------------------------------------------------------------------------
  logic                   ram_we;
  logic [BEAT_ADDR_W-1:0] ram_waddr;
  logic [     BEAT_W-1:0] ram_wdata;
  logic                   ram_re;
  logic [BEAT_ADDR_W-1:0] ram_raddr;
  logic [     BEAT_W-1:0] ram_rdata;

  // Victim beats come at fixed pipeline slots, so snoop data waits for them.
  assign snoop_ready = !move_we;
  assign ram_we      = move_we || snoop_we;
  assign ram_waddr   = move_we ? {move_index, move_beat} : {snoop_index, snoop_beat};
  assign ram_wdata   = move_we ? move_data : snoop_data;

  iv_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(WB_ENTRIES * BEATS_PER_LINE)
  ) u_line_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // Send to memory
  // ---------------------------------------------------------------------------
  // Beats are read one cycle ahead into a two-beat output queue, so a line's
  // beats and the next line follow back to back while memory takes them. A
  // read is started only when its beat has room even if nothing leaves.
  localparam int OUT_DEPTH = 2;
  localparam int HELD_W = $clog2(OUT_DEPTH + 2);  // queued beats and a read in flight

  logic        [WB_ENTRIES-1:0] ready_send;
  logic        [WB_ENTRIES-1:0] ready_drop;
  logic        [WB_ENTRIES-1:0] started;
  logic                         pick_valid;
  logic        [      WB_W-1:0] pick;
  logic                         second_due;
  logic        [      WB_W-1:0] second_index;
  logic                         read_pending;
  logic                         read_beat;
  logic        [      WB_W-1:0] read_index;
  logic                         out_valid;
  iv_wb_beat_t                  out_beat;
  logic                         skid_valid;
  iv_wb_beat_t                  skid_beat;
  iv_wb_beat_t                  read_out;
  logic                         out_pop;
  logic        [    HELD_W-1:0] held;
  logic                         room;

  for (genvar i = 0; i < WB_ENTRIES; i++) begin : g_ready
    assign ready_send[i] = valid[i] && is_moved[i] && !job_wait[i] && dirty[i] && !started[i];
    assign ready_drop[i] = valid[i] && is_moved[i] && !job_wait[i] && !dirty[i];
  end

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      if (ready_send[i]) begin
        pick_valid = 1'b1;
        pick       = WB_W'(i);
      end
    end
  end

  assign out_pop   = out_valid && wb_ready;
  assign held      = HELD_W'(out_valid) + HELD_W'(skid_valid) + HELD_W'(read_pending);
  assign room      = (held - HELD_W'(out_pop)) < HELD_W'(OUT_DEPTH);
  assign ram_re    = room && (second_due || pick_valid);
  assign ram_raddr = second_due ? {second_index, 1'b1} : {pick, 1'b0};

  always_comb begin
    read_out        = '0;
    read_out.line   = line[read_index];
    read_out.wb     = read_index;
    read_out.beat   = read_beat;
    read_out.last   = read_beat;
    read_out.poison = poison[read_index][read_beat];
    read_out.data   = ram_rdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_due   <= 1'b0;
      second_index <= '0;
      read_pending <= 1'b0;
      read_beat    <= 1'b0;
      read_index   <= '0;
      out_valid    <= 1'b0;
      skid_valid   <= 1'b0;
    end else begin
      read_pending <= ram_re;
      if (ram_re) begin
        read_beat  <= second_due;
        read_index <= second_due ? second_index : pick;
        second_due <= !second_due;
        if (!second_due) second_index <= pick;
      end

      // output queue: out_beat is the head, skid_beat the beat behind it
      if (out_valid && !out_pop) begin
        if (!skid_valid) skid_valid <= read_pending;
      end else begin
        out_valid  <= skid_valid || read_pending;
        skid_valid <= skid_valid && read_pending;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && !out_pop) begin
      if (!skid_valid) skid_beat <= read_out;
    end else begin
      out_beat  <= skid_valid ? skid_beat : read_out;
      skid_beat <= read_out;
    end
  end

  assign wb_valid = out_valid;
  assign wb_beat  = out_beat;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid    <= '0;
      dirty    <= '0;
      is_moved <= '0;
      job_wait <= '0;
      started  <= '0;
      keep     <= '0;
      for (int i = 0; i < WB_ENTRIES; i++) poison[i] <= '0;
    end else begin
      for (int i = 0; i < WB_ENTRIES; i++) begin
        if (alloc && alloc_index == WB_W'(i)) begin
          valid[i]    <= 1'b1;
          dirty[i]    <= alloc_dirty;
          is_moved[i] <= 1'b0;
          job_wait[i] <= alloc_wait_job;
          started[i]  <= 1'b0;
          poison[i]   <= '0;
          keep[i]     <= alloc_keep;
        end else begin
          if (move_we && move_index == WB_W'(i)) poison[i][move_beat] <= move_poison;
          if (snoop_we && snoop_ready && snoop_index == WB_W'(i)) poison[i][snoop_beat] <= 1'b0;
          if (moved && moved_index == WB_W'(i)) is_moved[i] <= 1'b1;
          if (job_done && job_index == WB_W'(i)) begin
            job_wait[i] <= 1'b0;
            if (job_dirty) dirty[i] <= 1'b1;
          end
          if (ram_re && !second_due && pick == WB_W'(i)) started[i] <= 1'b1;
          if (ready_drop[i] || (wb_done_valid && wb_done.wb == WB_W'(i))) valid[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (alloc && alloc_index == WB_W'(i)) begin
        line[i]     <= alloc_line;
        keep_set[i] <= alloc_set;
        keep_way[i] <= alloc_way;
      end
    end
  end

  assign freed = (|ready_drop) || wb_done_valid;

endmodule
