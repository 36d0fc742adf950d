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
    output logic                   free_valid,
    output logic [       WB_W-1:0] free_index,

    // line lookup for the write-back and re-fetch hazard
    input  logic [LINE_ADDR_W-1:0] query_line,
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

  typedef enum logic [2:0] {
    SEND_IDLE,
    SEND_LOAD0,
    SEND_BEAT0,
    SEND_LOAD1,
    SEND_BEAT1
  } send_state_e;

  logic [ WB_ENTRIES-1:0] valid;
  logic [LINE_ADDR_W-1:0] line     [WB_ENTRIES];
  logic [ WB_ENTRIES-1:0] dirty;
  logic [ WB_ENTRIES-1:0] is_moved;
  logic [ WB_ENTRIES-1:0] job_wait;
  logic [ WB_ENTRIES-1:0] sent;
  logic [            1:0] poison   [WB_ENTRIES];

  // ---------------------------------------------------------------------------
  // Free slot and line lookup
  // ---------------------------------------------------------------------------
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
      if (valid[i] && line[i] == query_line) holds = 1'b1;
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
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // Send to memory, one line at a time
  // ---------------------------------------------------------------------------
  send_state_e                  state;
  logic        [      WB_W-1:0] sending;
  logic        [WB_ENTRIES-1:0] ready_send;
  logic        [WB_ENTRIES-1:0] ready_drop;
  logic                         pick_valid;
  logic        [      WB_W-1:0] pick;
  iv_wb_beat_t                  out_beat;

  for (genvar i = 0; i < WB_ENTRIES; i++) begin : g_ready
    assign ready_send[i] = valid[i] && is_moved[i] && !job_wait[i] && dirty[i] && !sent[i];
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

  assign ram_re    = (state == SEND_IDLE && pick_valid) || (state == SEND_BEAT0 && wb_ready);
  assign ram_raddr = (state == SEND_IDLE) ? {pick, 1'b0} : {sending, 1'b1};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= SEND_IDLE;
      sending  <= '0;
      out_beat <= '0;
    end else begin
      unique case (state)
        SEND_IDLE: begin
          if (pick_valid) begin
            state   <= SEND_LOAD0;
            sending <= pick;
          end
        end
        SEND_LOAD0, SEND_LOAD1: begin
          state           <= (state == SEND_LOAD0) ? SEND_BEAT0 : SEND_BEAT1;
          out_beat.line   <= line[sending];
          out_beat.wb     <= sending;
          out_beat.beat   <= (state == SEND_LOAD1);
          out_beat.last   <= (state == SEND_LOAD1);
          out_beat.poison <= poison[sending][state==SEND_LOAD1];
          out_beat.data   <= ram_rdata;
        end
        SEND_BEAT0: if (wb_ready) state <= SEND_LOAD1;
        SEND_BEAT1: if (wb_ready) state <= SEND_IDLE;
        default: state <= SEND_IDLE;
      endcase
    end
  end

  assign wb_valid = (state == SEND_BEAT0) || (state == SEND_BEAT1);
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
      sent     <= '0;
      for (int i = 0; i < WB_ENTRIES; i++) poison[i] <= '0;
    end else begin
      for (int i = 0; i < WB_ENTRIES; i++) begin
        if (alloc && alloc_index == WB_W'(i)) begin
          valid[i]    <= 1'b1;
          dirty[i]    <= alloc_dirty;
          is_moved[i] <= 1'b0;
          job_wait[i] <= alloc_wait_job;
          sent[i]     <= 1'b0;
          poison[i]   <= '0;
        end else begin
          if (move_we && move_index == WB_W'(i)) poison[i][move_beat] <= move_poison;
          if (snoop_we && snoop_ready && snoop_index == WB_W'(i)) poison[i][snoop_beat] <= 1'b0;
          if (moved && moved_index == WB_W'(i)) is_moved[i] <= 1'b1;
          if (job_done && job_index == WB_W'(i)) begin
            job_wait[i] <= 1'b0;
            if (job_dirty) dirty[i] <= 1'b1;
          end
          if (state == SEND_BEAT1 && wb_ready && sending == WB_W'(i)) sent[i] <= 1'b1;
          if (ready_drop[i] || (wb_done_valid && wb_done.wb == WB_W'(i))) valid[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (alloc && alloc_index == WB_W'(i)) line[i] <= alloc_line;
    end
  end

  assign freed = (|ready_drop) || wb_done_valid;

endmodule
