// -----------------------------------------------------------------------------
// iv_bank_owners.sv : set groups with lines an L1 may own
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
    // only the low set bits pick the group
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [        $clog2(NUM_SETS)-1:0] b4_state_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_WAYS*STATE_CODE_W-1:0] b4_state_wrow,

    output logic [TURN_GROUPS-1:0] owners
);

  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int GROUP_BITS = (SET_BITS < TURN_GROUP_W) ? SET_BITS : TURN_GROUP_W;
  localparam int GROUPS = 1 << GROUP_BITS;
  localparam int WAY_CNT_W = $clog2(NUM_WAYS + 1);
  localparam int COUNT_W = $clog2(NUM_SETS / GROUPS * NUM_WAYS + 1);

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
  // Exclusive ways per set group
  // ===========================================================================
  // Every state write passes through B4 with the row it replaces read at B3,
  // so the counts follow the logical rows. Injected flips are left out, and a
  // way whose tag is lost keeps its count until its state is written, which
  // only holds the flag up longer.
  logic [WAY_CNT_W-1:0]              replaced;
  logic [ GROUPS-1:0][  COUNT_W-1:0] count;
  logic [ GROUPS-1:0][  COUNT_W-1:0] count_next;
  logic [ GROUPS-1:0]                owned_next;
  logic [GROUP_BITS-1:0]             write_group;

  assign write_group = b4_state_set[GROUP_BITS-1:0];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      count_next[g] = count[g];
      if (b4_state_we && write_group == GROUP_BITS'(g)) begin
        count_next[g] = count[g] + COUNT_W'(exclusive_ways(b4_state_wrow)) - COUNT_W'(replaced);
      end
      owned_next[g] = count_next[g] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replaced <= '0;
      count    <= '0;
    end else begin
      replaced <= exclusive_ways(b3_row);
      count    <= count_next;
    end
  end

  // A bank with fewer sets than turn groups repeats its flags, because a port
  // forms the group from the line's low set bits and one more.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owners <= '0;
    end else begin
      for (int g = 0; g < TURN_GROUPS; g++) owners[g] <= owned_next[g%GROUPS];
    end
  end

endmodule
