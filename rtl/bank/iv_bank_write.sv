// -----------------------------------------------------------------------------
// iv_bank_write.sv : state, pseudo-LRU and tag row writes at decide
// -----------------------------------------------------------------------------

module iv_bank_write
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int NUM_WAYS  = 16,
    parameter int NUM_SETS  = 256,
    parameter int TAG_W     = 23,
    parameter int PLRU_W    = 15
) (
    input logic clk,
    input logic rst_n,

    input logic [       $clog2(NUM_SETS)-1:0] set,
    // only the tag bits of the line are written, and small builds use the low way bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [            LINE_ADDR_W-1:0] line,
    input logic [                  WAY_W-1:0] flit_way,
    input logic [                  WAY_W-1:0] hit_way,
    /* verilator lint_on UNUSEDSIGNAL */

    // what the decide stage chose
    input logic           is_drain,
    input logic           fix_now,
    input logic           entry_alloc,
    input logic           hit_write,
    input logic           recall,
    input logic           rmw_go,
    input logic           dir_write,
    input iv_line_state_t dir_next,
    input iv_line_state_t applied_state,
    input iv_line_state_t dir_state,
    input logic           plru_touch,
    input logic           rewrite_row,  // store corrected entries as they are

    // sweep step: rewrite or drop the hit way
    input logic           sweep_write,
    input iv_line_state_t sweep_state,
    input logic           sweep_drop,

    // rows after the bypass
    input logic [                     PLRU_W-1:0] plru_bits,
    input logic       [NUM_WAYS*STATE_CODE_W-1:0] code_row,
    input logic [ tag_row_w(NUM_WAYS, TAG_W)-1:0] tag_row,

    // writes decided at B3
    output logic                                   way_write,
    output logic [           $clog2(NUM_WAYS)-1:0] write_way,
    output logic                                   state_we,
    output logic                                   tag_we,
    output logic [           $clog2(NUM_SETS)-1:0] tag_set,
    output logic [ tag_row_w(NUM_WAYS, TAG_W)-1:0] tag_wrow,
    output logic [           $clog2(NUM_WAYS)-1:0] tag_way,
    output logic                                   tag_fill,

    // state row write, merged in B4
    output logic                               b4_state_we,
    output logic [       $clog2(NUM_SETS)-1:0] b4_state_set,
    output logic [  NUM_WAYS*STATE_CODE_W-1:0] b4_state_wrow,
    output logic [                 PLRU_W-1:0] b4_plru_wrow
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int TAG_E_W = tag_entry_w(TAG_W);

  // ===========================================================================
  // Pseudo-LRU
  // ===========================================================================
  logic [WAY_BITS-1:0] plru_way;
  logic [  PLRU_W-1:0] plru_next;

  assign plru_way = is_drain ? flit_way[WAY_BITS-1:0] : hit_way[WAY_BITS-1:0];

  iv_plru_update #(
      .WAYS(NUM_WAYS)
  ) u_touch (
      .bits_in  (plru_bits),
      .touch_way(plru_way),
      .bits_out (plru_next)
  );

  // ===========================================================================
  // State row
  // ===========================================================================
  // A recalled line restarts with no sharers and is marked dirty, so its
  // data reaches memory on eviction. An atomic or a bucket update
  // leaves its line dirty with no copy in any L1.
  iv_line_state_t                   write_state;
  iv_line_state_t                   recall_state;
  iv_line_state_t                   atomic_state;
  logic           [    TAG_E_W-1:0] tag_entry;

  always_comb begin
    recall_state       = '0;
    recall_state.dirty = 1'b1;

    atomic_state           = dir_state;
    atomic_state.sharers   = '0;
    atomic_state.exclusive = 1'b0;
    atomic_state.dirty     = 1'b1;
  end

  always_comb begin
    write_way   = flit_way[WAY_BITS-1:0];
    write_state = '0;
    // a new overflow bucket is dirty from the start
    if (is_drain && entry_alloc) write_state.dirty = 1'b1;
    if (hit_write) begin
      write_way = hit_way[WAY_BITS-1:0];
      if (recall) write_state = recall_state;
      else if (rmw_go) write_state = atomic_state;
      else if (dir_write) write_state = dir_next;
      else write_state = applied_state;
    end
    if (sweep_write) begin
      write_way   = hit_way[WAY_BITS-1:0];
      write_state = sweep_state;
    end
  end

  // A pseudo-LRU touch alone rewrites the row with its ways unchanged.
  assign way_write = hit_write || is_drain || fix_now || sweep_write;
  assign state_we  = way_write || plru_touch || rewrite_row;

  // ---------------------------------------------------------------------------
  // B4 row merge
  // ---------------------------------------------------------------------------
  // The new state is known late in B3 and its way select fans out across the
  // whole row, so the row, the new state and the one-hot way are registered
  // and the check bits and the merge are made in B4.
  logic [ NUM_WAYS*STATE_CODE_W-1:0] b4_base_row;
  logic [              NUM_WAYS-1:0] b4_way_hot;
  iv_line_state_t                    b4_state;
  logic [           STATE_ECC_W-1:0] b4_check;

  always_ff @(posedge clk) begin
    if (!rst_n) b4_state_we <= 1'b0;
    else b4_state_we <= state_we;
  end

  always_ff @(posedge clk) begin
    b4_state_set <= set;
    b4_base_row  <= code_row;
    b4_way_hot   <= way_write ? NUM_WAYS'(1) << write_way : '0;
    b4_state     <= write_state;
    b4_plru_wrow <= plru_touch ? plru_next : plru_bits;
  end

  iv_secded_enc #(
      .DATA_W(STATE_W)
  ) u_state_enc (
      .data (b4_state),
      .check(b4_check)
  );

  always_comb begin
    b4_state_wrow = b4_base_row;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (b4_way_hot[w]) b4_state_wrow[w*STATE_CODE_W+:STATE_CODE_W] = {b4_check, b4_state};
    end
  end

  // ===========================================================================
  // Tag row
  // ===========================================================================
  assign tag_entry = is_drain ?
      {^{1'b1, line[BANK_BITS+SET_BITS+:TAG_W]}, 1'b1, line[BANK_BITS+SET_BITS+:TAG_W]} : '0;
  assign tag_we  = is_drain || fix_now || sweep_drop;
  assign tag_set = set;

  // the lookup's bypass takes the written way and entry apart from the row
  assign tag_way  = sweep_drop ? hit_way[WAY_BITS-1:0] : flit_way[WAY_BITS-1:0];
  assign tag_fill = is_drain && !sweep_drop;

  always_comb begin
    tag_wrow = tag_row;
    tag_wrow[tag_way*TAG_E_W+:TAG_E_W] = sweep_drop ? '0 : tag_entry;
  end

endmodule
