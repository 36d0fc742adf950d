// -----------------------------------------------------------------------------
// iv_mem_rdata.sv : read data routing into the bank fill buffers
// -----------------------------------------------------------------------------

module iv_mem_rdata
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // AXI read data of both masters
    input  logic [NUM_MEM_MASTERS-1:0]                 rvalid,
    output logic [NUM_MEM_MASTERS-1:0]                 rready,
    input  logic [NUM_MEM_MASTERS-1:0][M_AXI_ID_W-1:0] rid,
    input  logic [NUM_MEM_MASTERS-1:0][    BEAT_W-1:0] rdata,
    input  logic [NUM_MEM_MASTERS-1:0][           1:0] rresp,
    input  logic [NUM_MEM_MASTERS-1:0]                 rlast,

    // fill beats, never back-pressured
    output logic          [NUM_BANKS-1:0] fill_valid,
    output iv_fill_beat_t [NUM_BANKS-1:0] fill,

    // one report per failed line read
    output logic [NUM_MEM_MASTERS-1:0]             error_valid,
    output logic [NUM_MEM_MASTERS-1:0][BANK_W-1:0] error_bank,
    output logic [NUM_MEM_MASTERS-1:0][MSHR_W-1:0] error_entry,

    output logic [31:0] stall_count
);

  typedef struct packed {
    logic [M_AXI_ID_W-1:0] id;
    logic                  error;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } r_beat_t;

  localparam int R_BEAT_W = $bits(r_beat_t);
  localparam int FILL_W = $bits(iv_fill_beat_t);
  localparam int IN_DEPTH = 2;
  localparam int HOLD_DEPTH = 2;
  localparam int IDS = MAX_BANKS * MAX_MSHRS;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Each master lands in a two-entry FIFO, so rready is a flop output.
  // Master 0 drains every cycle and never stalls. Master 1 stalls only when
  // the bank it targets has both hold slots busy.
  r_beat_t [NUM_MEM_MASTERS-1:0]             head;
  logic    [NUM_MEM_MASTERS-1:0]             head_valid;
  logic    [NUM_MEM_MASTERS-1:0]             head_pop;
  logic    [NUM_MEM_MASTERS-1:0]             push_ready;
  logic    [NUM_MEM_MASTERS-1:0][BANK_W-1:0] head_bank;

  for (genvar m = 0; m < NUM_MEM_MASTERS; m++) begin : g_in
    r_beat_t                          in_beat;
    logic    [$clog2(IN_DEPTH+1)-1:0] unused_count;

    assign in_beat.id    = rid[m];
    assign in_beat.error = rresp[m][1];
    assign in_beat.last  = rlast[m];
    assign in_beat.data  = rdata[m];
    assign rready[m]     = running && push_ready[m];
    assign head_bank[m]  = head[m].id[MSHR_W+:BANK_W];

    iv_fifo #(
        .WIDTH(R_BEAT_W),
        .DEPTH(IN_DEPTH)
    ) u_in (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rvalid[m] && running),
        .push_ready(push_ready[m]),
        .push_data (in_beat),
        .pop_valid (head_valid[m]),
        .pop_ready (head_pop[m]),
        .pop_data  (head[m]),
        .count     (unused_count)
    );
  end

  // ---------------------------------------------------------------------------
  // Stall counter
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) stall_count <= '0;
    else stall_count <= stall_count + 32'(rvalid[0] && !rready[0]) + 32'(rvalid[1] && !rready[1]);
  end

  // ---------------------------------------------------------------------------
  // Per-bank routing
  // ---------------------------------------------------------------------------
  // A bank takes master 0 first, then its hold FIFO, then master 1 directly.
  // Master 1 goes through the hold FIFO whenever it is not empty, so the two
  // beats of a burst never swap.
  iv_fill_beat_t [NUM_MEM_MASTERS-1:0] head_fill;
  logic [NUM_BANKS-1:0] m0_hit;
  logic [NUM_BANKS-1:0] m1_hit;
  logic [NUM_BANKS-1:0] m1_direct;
  logic [NUM_BANKS-1:0] hold_push;
  logic [NUM_BANKS-1:0] hold_push_ready;

  for (genvar m = 0; m < NUM_MEM_MASTERS; m++) begin : g_head
    assign head_fill[m].entry = head[m].id[MSHR_W-1:0];
    assign head_fill[m].beat  = head[m].last;
    assign head_fill[m].error = head[m].error;
    assign head_fill[m].data  = head[m].data;
  end

  assign head_pop[0] = head_valid[0];
  // A beat whose ID names no bank of this build is dropped, so it cannot
  // block the channel.
  assign head_pop[1] = head_valid[1] && ((|(m1_direct | hold_push)) || (32'(head_bank[1]) >= NUM_BANKS));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic                                     hold_valid;
    logic                                     hold_pop;
    iv_fill_beat_t                            hold_head;
    logic          [$clog2(HOLD_DEPTH+1)-1:0] unused_count;

    // IDs name banks 0 to 7, so a bank number past NUM_BANKS matches nothing.
    assign m0_hit[b]    = head_valid[0] && head_bank[0] == BANK_W'(b);
    assign m1_hit[b]    = head_valid[1] && head_bank[1] == BANK_W'(b);
    assign m1_direct[b] = m1_hit[b] && !m0_hit[b] && !hold_valid;
    assign hold_push[b] = m1_hit[b] && !m1_direct[b] && hold_push_ready[b];
    assign hold_pop     = hold_valid && !m0_hit[b];

    iv_fifo #(
        .WIDTH(FILL_W),
        .DEPTH(HOLD_DEPTH)
    ) u_hold (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(hold_push[b]),
        .push_ready(hold_push_ready[b]),
        .push_data (head_fill[1]),
        .pop_valid (hold_valid),
        .pop_ready (hold_pop),
        .pop_data  (hold_head),
        .count     (unused_count)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) fill_valid[b] <= 1'b0;
      else fill_valid[b] <= m0_hit[b] || hold_valid || m1_direct[b];
    end

    always_ff @(posedge clk) begin
      if (m0_hit[b]) fill[b] <= head_fill[0];
      else if (hold_valid) fill[b] <= hold_head;
      else if (m1_direct[b]) fill[b] <= head_fill[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Error reports, one per line
  // ---------------------------------------------------------------------------
  // A failed first beat is reported and marks its ID, so a failed second
  // beat of the same burst adds no second report.
  logic [IDS-1:0] first_failed;
  logic [NUM_MEM_MASTERS-1:0][$clog2(IDS)-1:0] head_id;

  for (genvar m = 0; m < NUM_MEM_MASTERS; m++) begin : g_id
    assign head_id[m] = head[m].id[$clog2(IDS)-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_failed <= '0;
    end else begin
      for (int m = 0; m < NUM_MEM_MASTERS; m++) begin
        if (head_pop[m]) begin
          if (!head[m].last) first_failed[head_id[m]] <= head[m].error;
          else first_failed[head_id[m]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid <= '0;
    end else begin
      for (int m = 0; m < NUM_MEM_MASTERS; m++) begin
        error_valid[m] <= head_pop[m] && head[m].error && !(head[m].last && first_failed[head_id[m]]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < NUM_MEM_MASTERS; m++) begin
      error_bank[m]  <= head_bank[m];
      error_entry[m] <= head[m].id[MSHR_W-1:0];
    end
  end

endmodule
