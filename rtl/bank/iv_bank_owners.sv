// -----------------------------------------------------------------------------
// iv_bank_owners.sv : count of lines an L1 may own
// -----------------------------------------------------------------------------

module iv_bank_owners
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_WAYS = 16,
    parameter int NUM_SETS = 256
) (
    input logic clk,
    input logic rst_n,

    // the row that a B3 write replaces, and the row written at B4
    input logic [NUM_WAYS*STATE_CODE_W-1:0] b3_row,
    input logic                             b4_state_we,
    input logic [NUM_WAYS*STATE_CODE_W-1:0] b4_state_wrow,

    output logic owners
);

  localparam int WAY_CNT_W = $clog2(NUM_WAYS + 1);
  localparam int COUNT_W = $clog2(NUM_SETS * NUM_WAYS + 1);

  function automatic logic [WAY_CNT_W-1:0] exclusive_ways(logic [NUM_WAYS*STATE_CODE_W-1:0] row);
    logic [WAY_CNT_W-1:0] count;
    // only the exclusive flag is read
    /* verilator lint_off UNUSEDSIGNAL */
    iv_line_state_t       state;
    /* verilator lint_on UNUSEDSIGNAL */
    count = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      state = iv_line_state_t'(row[w*STATE_CODE_W+:STATE_W]);
      count = count + WAY_CNT_W'(state.exclusive);
    end
    return count;
  endfunction

  // ===========================================================================
  // Exclusive ways of the bank
  // ===========================================================================
  // Every state write passes through B4 with the row it replaces read at B3,
  // so the count follows the logical rows. Injected flips are left out, and a
  // way whose tag is lost keeps its count until its state is written, which
  // only holds the flag up longer.
  logic [WAY_CNT_W-1:0] replaced;
  logic [  COUNT_W-1:0] count;
  logic [  COUNT_W-1:0] count_next;

  assign count_next = b4_state_we ? count + COUNT_W'(exclusive_ways(
      b4_state_wrow
  )) - COUNT_W'(replaced) : count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replaced <= '0;
      count    <= '0;
      owners   <= 1'b0;
    end else begin
      replaced <= exclusive_ways(b3_row);
      count    <= count_next;
      owners   <= count_next != '0;
    end
  end

endmodule
