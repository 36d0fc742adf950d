// -----------------------------------------------------------------------------
// iv_mem_bresp.sv : write responses back to the banks
// -----------------------------------------------------------------------------

module iv_mem_bresp
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // AXI write responses of both masters
    input  logic [1:0]                 bvalid,
    output logic [1:0]                 bready,
    input  logic [1:0][M_AXI_ID_W-1:0] bid,
    input  logic [1:0][           1:0] bresp,

    // write-back completions, never back-pressured
    output logic        [NUM_BANKS-1:0] wb_done_valid,
    output iv_wb_done_t [NUM_BANKS-1:0] wb_done,

    // failed writes
    output logic [1:0]             error_valid,
    output logic [1:0][BANK_W-1:0] error_bank,
    output logic [1:0][  WB_W-1:0] error_wb
);

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [WB_W-1:0]   wb;
    logic              error;
  } b_entry_t;

  // ---------------------------------------------------------------------------
  // Input FIFOs
  // ---------------------------------------------------------------------------
  // When both heads name one bank, master 1 waits a cycle.
  b_entry_t [1:0] head;
  logic     [1:0] head_valid;
  logic     [1:0] head_pop;
  logic     [1:0] push_ready;
  logic     [1:0] head_known;

  for (genvar m = 0; m < 2; m++) begin : g_in
    b_entry_t                          in_entry;
    logic [1:0]                        unused_count;
    logic [M_AXI_ID_W-WB_W-BANK_W-1:0] unused_id;

    assign in_entry.bank  = bid[m][WB_W+:BANK_W];
    assign in_entry.wb    = bid[m][WB_W-1:0];
    assign in_entry.error = bresp[m][1];
    assign unused_id      = bid[m][M_AXI_ID_W-1:WB_W+BANK_W];
    assign bready[m]      = running && push_ready[m];
    assign head_known[m]  = 32'(head[m].bank) < NUM_BANKS;

    iv_fifo #(
        .WIDTH($bits(b_entry_t)),
        .DEPTH(2)
    ) u_in (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(bvalid[m] && running),
        .push_ready(push_ready[m]),
        .push_data (in_entry),
        .pop_valid (head_valid[m]),
        .pop_ready (head_pop[m]),
        .pop_data  (head[m]),
        .count     (unused_count)
    );
  end

  assign head_pop[0] = head_valid[0];
  assign head_pop[1] = head_valid[1] && !(head_valid[0] && head[0].bank == head[1].bank);

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic from_m0;
    logic from_m1;

    assign from_m0 = head_pop[0] && head[0].bank == BANK_W'(b);
    assign from_m1 = head_pop[1] && head[1].bank == BANK_W'(b);

    always_ff @(posedge clk) begin
      if (!rst_n) wb_done_valid[b] <= 1'b0;
      else wb_done_valid[b] <= from_m0 || from_m1;
    end

    always_ff @(posedge clk) begin
      if (from_m0) begin
        wb_done[b].wb    <= head[0].wb;
        wb_done[b].error <= head[0].error;
      end else if (from_m1) begin
        wb_done[b].wb    <= head[1].wb;
        wb_done[b].error <= head[1].error;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        error_valid[m] <= head_pop[m] && head[m].error && head_known[m];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < 2; m++) begin
      error_bank[m] <= head[m].bank;
      error_wb[m]   <= head[m].wb;
    end
  end

endmodule
