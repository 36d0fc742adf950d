// -----------------------------------------------------------------------------
// iv_port_req_buf.sv : request beat buffer with per-bank oldest offer
// -----------------------------------------------------------------------------

module iv_port_req_buf
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int SLOTS     = REQ_CREDITS
) (
    input logic clk,
    input logic rst_n,

    // slot reserved and data written at acceptance
    input  logic                     alloc,
    input  logic [       BEAT_W-1:0] alloc_data,
    output logic [$clog2(SLOTS)-1:0] alloc_slot,
    output logic                     alloc_possible,

    // header written at the end of the address pipeline
    input logic                             commit_valid,
    input logic         [$clog2(SLOTS)-1:0] commit_slot,
    input logic         [       BANK_W-1:0] commit_bank,
    // data bits unused, the data was written at acceptance
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_req_beat_t                     commit_header,
    /* verilator lint_on UNUSEDSIGNAL */

    // offer to the crossbar
    output logic         [NUM_BANKS-1:0] req_valid,
    output iv_req_beat_t [NUM_BANKS-1:0] req_beat,
    input  logic         [NUM_BANKS-1:0] req_ready,
    output logic                         req_enq,
    output logic         [   BANK_W-1:0] req_enq_bank,

    // freed slots give their credits back
    output logic [$clog2(SLOTS+1)-1:0] slots_freed,
    output logic [          SLOTS-1:0] slot_busy
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int HEADER_W = $bits(iv_req_beat_t) - BEAT_W;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // busy    reserved at acceptance, data written
  // valid   header written, visible to the crossbar
  // whole   every beat of the message is buffered
  logic [ SLOTS-1:0]               slot_valid;
  logic [ SLOTS-1:0]               slot_whole;
  logic [ SLOTS-1:0][  BANK_W-1:0] slot_bank;
  logic [ SLOTS-1:0][HEADER_W-1:0] slot_header;
  logic [ SLOTS-1:0][  BEAT_W-1:0] slot_data;
  logic [ SLOTS-1:0][   SLOTS-1:0] older;
  logic [SLOT_W-1:0]               wb_first_slot;
  logic [ SLOTS-1:0]               slot_pop;

  // ---------------------------------------------------------------------------
  // Free slot select
  // ---------------------------------------------------------------------------
  always_comb begin
    alloc_slot     = '0;
    alloc_possible = 1'b0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slot_busy[i]) begin
        alloc_slot     = SLOT_W'(i);
        alloc_possible = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank oldest slot
  // ---------------------------------------------------------------------------
  // A bank is offered nothing while its oldest slot waits for the second
  // beat of a WriteBack, because a younger beat must never pass it.
  logic [NUM_BANKS-1:0][SLOTS-1:0] candidate;
  logic [NUM_BANKS-1:0][SLOTS-1:0] oldest;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < SLOTS; i++) begin
        candidate[b][i] = slot_valid[i] && (slot_bank[i] == BANK_W'(b));
      end
      for (int i = 0; i < SLOTS; i++) begin
        logic blocked;
        blocked = 1'b0;
        for (int j = 0; j < SLOTS; j++) begin
          if (j != i) blocked = blocked || (candidate[b][j] && older[j][i]);
        end
        oldest[b][i] = candidate[b][i] && !blocked;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      req_valid[b] = |(oldest[b] & slot_whole);
      req_beat[b]  = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (oldest[b][i]) req_beat[b] = req_beat[b] | {slot_header[i], slot_data[i]};
      end
    end
  end

  always_comb begin
    slot_pop = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (req_valid[b] && req_ready[b]) slot_pop = slot_pop | oldest[b];
    end
  end

  always_comb begin
    slots_freed = '0;
    for (int i = 0; i < SLOTS; i++) slots_freed = slots_freed + COUNT_W'(slot_pop[i]);
  end

  // ---------------------------------------------------------------------------
  // Slot updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy     <= '0;
      slot_valid    <= '0;
      slot_whole    <= '0;
      wb_first_slot <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_pop[i]) begin
          slot_busy[i]  <= 1'b0;
          slot_valid[i] <= 1'b0;
          slot_whole[i] <= 1'b0;
        end
      end
      if (alloc) slot_busy[alloc_slot] <= 1'b1;
      if (commit_valid) begin
        slot_valid[commit_slot] <= 1'b1;
        slot_whole[commit_slot] <= commit_header.last;
        if (!commit_header.last) wb_first_slot <= commit_slot;
        if (commit_header.beat) slot_whole[wb_first_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else if (commit_valid) begin
      for (int j = 0; j < SLOTS; j++) begin
        older[commit_slot][j] <= 1'b0;
        if (j != int'(commit_slot)) older[j][commit_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) slot_data[alloc_slot] <= alloc_data;
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      slot_bank[commit_slot]   <= commit_bank;
      slot_header[commit_slot] <= commit_header[$bits(iv_req_beat_t)-1:BEAT_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Acceptance order notice
  // ---------------------------------------------------------------------------
  // Raised when the last beat of a message is written, one cycle before the
  // message can be offered. A WriteBack therefore takes its place in the order
  // when its second beat arrives, and a late second beat never holds up the
  // bank for other requesters. No other beat of this port comes between the
  // two, so the port's own order is unchanged.
  assign req_enq      = commit_valid && commit_header.last;
  assign req_enq_bank = commit_bank;

endmodule
