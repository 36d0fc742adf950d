// -----------------------------------------------------------------------------
// iv_ras_inject.sv : corrupts one array write when armed
// -----------------------------------------------------------------------------

module iv_ras_inject
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_WAYS = 16,
    parameter int TAG_W    = 23
) (
    input logic clk,
    input logic rst_n,

    // RAS_INJECT, held by the register unit until done
    input  logic                       arm,
    input  logic [INJECT_TARGET_W-1:0] target,
    input  logic                       double_flip,
    output logic                       done,

    // tag row write at decide, with the stored valid bits of its set
    input  logic                          tag_we,
    // ways are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       WAY_W-1:0]       tag_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    NUM_WAYS-1:0]       tag_valid,
    output logic [tag_row_w(NUM_WAYS, TAG_W)-1:0] tag_flip,

    // state entry write at decide, and the flip of its row written a cycle
    // later
    input  logic                             state_way_we,
    input  logic [     $clog2(NUM_WAYS)-1:0] state_way,
    output logic [NUM_WAYS*STATE_CODE_W-1:0] state_flip,

    // data array write, at the array
    input  logic               data_we,
    output logic [DCODE_W-1:0] data_flip
);

  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int TAG_E_W = tag_entry_w(TAG_W);

  // state bits flipped: pinned, then exclusive as well for a double flip
  localparam int STATE_BIT_PINNED = PIN_INDEX_W;
  localparam int STATE_BIT_EXCLUSIVE = STATE_W - 2;

  // ===========================================================================
  // Arming
  // ===========================================================================
  // The register unit clears ARM a cycle after done, so the bank keeps its own
  // spent flag until ARM falls to corrupt exactly one write.
  logic spent;
  logic armed;
  logic hit_data;
  logic hit_tag;
  logic hit_state;
  logic corrupt;

  assign armed     = arm && !spent;
  assign hit_data  = armed && (target == INJECT_DATA) && data_we;
  assign hit_tag   = armed && (target == INJECT_TAG) && tag_we;
  assign hit_state = armed && (target == INJECT_STATE) && state_way_we;
  assign corrupt   = hit_data || hit_tag || hit_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spent <= 1'b0;
      done  <= 1'b0;
    end else begin
      done <= corrupt;
      if (!arm) spent <= 1'b0;
      else if (corrupt) spent <= 1'b1;
    end
  end

  // ===========================================================================
  // Data: bit 0 of the first code word of the beat, and bit 1 when double
  // ===========================================================================
  always_comb begin
    data_flip = '0;
    if (armed && target == INJECT_DATA) begin
      data_flip[0] = 1'b1;
      data_flip[1] = double_flip;
    end
  end

  // ===========================================================================
  // Tag: lowest bit of one entry of the row
  // ===========================================================================
  // The whole row is rewritten, so the flip lands in the lowest other way that
  // holds a valid line, or in the written way when the set holds no other.
  // Lines already in the set can be reached this way.
  logic [WAY_BITS-1:0] tag_pick;

  always_comb begin
    tag_pick = tag_way[WAY_BITS-1:0];
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (tag_valid[w] && WAY_BITS'(w) != tag_way[WAY_BITS-1:0]) tag_pick = WAY_BITS'(w);
    end
  end

  always_comb begin
    tag_flip = '0;
    if (armed && target == INJECT_TAG) tag_flip[tag_pick*TAG_E_W] = 1'b1;
  end

  // ===========================================================================
  // State: the pinned bit of the written entry, and its exclusive bit
  // ===========================================================================
  // The way is known late at decide, so it is registered as it stands and
  // decoded beside the row write.
  logic                state_armed_q;
  logic                state_double_q;
  logic [WAY_BITS-1:0] state_way_q;

  always_ff @(posedge clk) begin
    if (!rst_n) state_armed_q <= 1'b0;
    else state_armed_q <= armed && target == INJECT_STATE;
  end

  always_ff @(posedge clk) begin
    state_double_q <= double_flip;
    state_way_q    <= state_way;
  end

  always_comb begin
    state_flip = '0;
    if (state_armed_q) begin
      state_flip[state_way_q*STATE_CODE_W+STATE_BIT_PINNED]    = 1'b1;
      state_flip[state_way_q*STATE_CODE_W+STATE_BIT_EXCLUSIVE] = state_double_q;
    end
  end

endmodule
