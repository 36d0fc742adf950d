// -----------------------------------------------------------------------------
// iv_bank_lookup.sv : B1 read and B2 tag compare with bypass
// -----------------------------------------------------------------------------

module iv_bank_lookup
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

    // stage B1
    input logic                                     b1_valid,
    input bank_flit_t                               b1_flit,
    input logic       [NUM_WAYS*(STATE_CODE_W)-1:0] b1_state_row,
    input logic       [                 PLRU_W-1:0] b1_plru_row,

    // stage B2, straight from the tag array
    input logic [tag_row_w(NUM_WAYS, TAG_W)-1:0] b2_tag_row,

    // row writes, for the bypass
    input logic                                   b3_tag_we,
    input logic [           $clog2(NUM_SETS)-1:0] b3_tag_set,
    input logic [ tag_row_w(NUM_WAYS, TAG_W)-1:0] b3_tag_wrow,
    // the way the B3 tag write changes, and whether it writes the B3 flit's
    // line there or empties it
    input logic [            $clog2(NUM_WAYS)-1:0] b3_tag_way,
    input logic                                   b3_tag_fill,
    input logic                                   b4_state_we,
    input logic [           $clog2(NUM_SETS)-1:0] b4_state_set,
    input logic     [NUM_WAYS*(STATE_CODE_W)-1:0] b4_state_wrow,
    input logic [                     PLRU_W-1:0] b4_plru_wrow,

    // stage B2, for parking-space accounting and the decodes registered
    // ahead of decide
    output logic              b2_valid,
    output bank_flit_t        b2_flit,
    output logic              b2_new,
    output logic [ SET_W-1:0] b2_flit_set,
    output logic              b2_fill_read,
    output logic [MSHR_W-1:0] b2_fill_entry,

    // stage B3
    output logic                                     b3_valid,
    output bank_flit_t                               b3_flit,
    output logic   [ tag_row_w(NUM_WAYS, TAG_W)-1:0] b3_tag_row,
    output logic       [NUM_WAYS*(STATE_CODE_W)-1:0] b3_state_code,
    output logic       [                 PLRU_W-1:0] b3_plru,
    output logic                                     b3_same_set,
    output logic       [               NUM_WAYS-1:0] b3_tag_valid,
    output logic       [               NUM_WAYS-1:0] b3_tag_error,
    output logic       [               NUM_WAYS-1:0] b3_state_single,
    output logic       [               NUM_WAYS-1:0] b3_state_double,
    output logic                                     b3_hit,
    output logic       [                  WAY_W-1:0] b3_hit_way
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int TAG_E_W = tag_entry_w(TAG_W);
  localparam int TAG_ROW_W = tag_row_w(NUM_WAYS, TAG_W);
  localparam int ST_ROW_W = NUM_WAYS * STATE_CODE_W;

  // ---------------------------------------------------------------------------
  // B1 to B2
  // ---------------------------------------------------------------------------
  logic       [ ST_ROW_W-1:0] b2_state_raw;
  logic       [   PLRU_W-1:0] b2_plru_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b2_valid <= 1'b0;
      b2_flit  <= '0;
    end else begin
      b2_valid <= b1_valid;
      b2_flit  <= b1_flit;
    end
  end

  always_ff @(posedge clk) begin
    b2_state_raw <= b1_state_row;
    b2_plru_raw  <= b1_plru_row;
  end

  assign b2_new        = b2_valid && b2_flit.new_slot;
  assign b2_flit_set   = b2_flit.set;
  assign b2_fill_read  = b2_valid && (b2_flit.op == BOP_DRAIN || b2_flit.op == BOP_SNPWR);
  assign b2_fill_entry = b2_flit.entry;

  // ---------------------------------------------------------------------------
  // Write history for the bypass
  // ---------------------------------------------------------------------------
  logic                 b4_tag_we;
  logic [ SET_BITS-1:0] b4_tag_set;
  logic [TAG_ROW_W-1:0] b4_tag_wrow;
  logic                 b5_state_we;
  logic [ SET_BITS-1:0] b5_state_set;
  logic [ ST_ROW_W-1:0] b5_state_wrow;
  logic [   PLRU_W-1:0] b5_plru_wrow;
  logic                 b6_state_we;
  logic [ SET_BITS-1:0] b6_state_set;
  logic [ ST_ROW_W-1:0] b6_state_wrow;
  logic [   PLRU_W-1:0] b6_plru_wrow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b4_tag_we   <= 1'b0;
      b5_state_we <= 1'b0;
      b6_state_we <= 1'b0;
    end else begin
      b4_tag_we   <= b3_tag_we;
      b5_state_we <= b4_state_we;
      b6_state_we <= b5_state_we;
    end
  end

  always_ff @(posedge clk) begin
    b4_tag_set    <= b3_tag_set;
    b4_tag_wrow   <= b3_tag_wrow;
    b5_state_set  <= b4_state_set;
    b5_state_wrow <= b4_state_wrow;
    b5_plru_wrow  <= b4_plru_wrow;
    b6_state_set  <= b5_state_set;
    b6_state_wrow <= b5_state_wrow;
    b6_plru_wrow  <= b5_plru_wrow;
  end

  // ---------------------------------------------------------------------------
  // B2 bypass
  // ---------------------------------------------------------------------------
  // The tag array registers its port, so both the read of this row and the
  // tag writes of the flits now in B3 and B4 reach it a cycle late, and those
  // writes are newer than the row. The state row was read two cycles ago and
  // its writes land two cycles after decide, so those of the flits now in B4,
  // B5 and B6 are newer. The state write of the flit in B3 is taken at B3,
  // with the set comparison made here so that it stays off the decide path.
  logic [ SET_BITS-1:0] b2_set;
  logic [TAG_ROW_W-1:0] early_row;
  logic                 b3_tag_bypass;
  logic [TAG_ROW_W-1:0] tag_row;
  logic [ ST_ROW_W-1:0] state_row;
  logic [   PLRU_W-1:0] plru_row;

  assign b2_set = b2_flit.set[SET_BITS-1:0];

  always_comb begin
    early_row = b2_tag_row;
    if (b4_tag_we && b4_tag_set == b2_set) early_row = b4_tag_wrow;

    state_row = b2_state_raw;
    plru_row  = b2_plru_raw;
    if (b6_state_we && b6_state_set == b2_set) begin
      state_row = b6_state_wrow;
      plru_row  = b6_plru_wrow;
    end
    if (b5_state_we && b5_state_set == b2_set) begin
      state_row = b5_state_wrow;
      plru_row  = b5_plru_wrow;
    end
    if (b4_state_we && b4_state_set == b2_set) begin
      state_row = b4_state_wrow;
      plru_row  = b4_plru_wrow;
    end
  end

  assign b3_tag_bypass = b3_tag_we && b3_tag_set == b2_set;
  assign tag_row       = b3_tag_bypass ? b3_tag_wrow : early_row;

  // ---------------------------------------------------------------------------
  // Tag compare and parity
  // ---------------------------------------------------------------------------
  // The B3 tag write is known late in its cycle, so both candidate rows are
  // checked and the bypass picks between the results. The written row is the
  // B3 row with one entry changed, and that entry holds the B3 flit's line or
  // nothing, with good parity either way. So the other entries are checked
  // from the B3 row register, and the written one needs only a compare of
  // two flit lines.
  logic [   TAG_W-1:0] line_tag;
  logic [NUM_WAYS-1:0] early_valid;
  logic [NUM_WAYS-1:0] early_error;
  logic [NUM_WAYS-1:0] early_match;
  logic [NUM_WAYS-1:0] late_valid;
  logic [NUM_WAYS-1:0] late_error;
  logic [NUM_WAYS-1:0] late_match;
  logic [   WAY_W-1:0] early_way;
  logic [   WAY_W-1:0] late_way;
  logic [NUM_WAYS-1:0] way_valid;
  logic [NUM_WAYS-1:0] way_error;
  logic                match_any;
  logic [   WAY_W-1:0] match_way;

  assign line_tag = b2_flit.line[BANK_BITS+SET_BITS+:TAG_W];

  // the B3 flit's line, as a written entry holds it
  logic written_same;

  assign written_same = (b3_flit.line[BANK_BITS+SET_BITS+:TAG_W] == line_tag);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_tag
    logic [TAG_E_W-1:0] early_entry;
    logic [TAG_E_W-1:0] late_entry;
    logic               early_ok;
    logic               late_ok;
    logic               late_written;

    assign early_entry    = early_row[w*TAG_E_W+:TAG_E_W];
    assign early_ok       = (^early_entry) == 1'b0;
    assign early_error[w] = !early_ok;
    assign early_valid[w] = early_ok && early_entry[TAG_W];
    assign early_match[w] = early_valid[w] && (early_entry[TAG_W-1:0] == line_tag);

    assign late_entry     = b3_tag_row[w*TAG_E_W+:TAG_E_W];
    assign late_ok        = (^late_entry) == 1'b0;
    assign late_written   = (b3_tag_way == WAY_BITS'(w));
    assign late_error[w]  = !late_written && !late_ok;
    assign late_valid[w]  = late_written ? b3_tag_fill : (late_ok && late_entry[TAG_W]);
    assign late_match[w]  = late_written ? (b3_tag_fill && written_same) :
        (late_ok && late_entry[TAG_W] && (late_entry[TAG_W-1:0] == line_tag));
  end

  always_comb begin
    early_way = '0;
    late_way  = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (early_match[w]) early_way = early_way | WAY_W'(w);
      if (late_match[w]) late_way = late_way | WAY_W'(w);
    end
  end

  assign way_valid = b3_tag_bypass ? late_valid : early_valid;
  assign way_error = b3_tag_bypass ? late_error : early_error;
  assign match_any = b3_tag_bypass ? (|late_match) : (|early_match);
  assign match_way = b3_tag_bypass ? late_way : early_way;

  // ---------------------------------------------------------------------------
  // State check
  // ---------------------------------------------------------------------------
  logic [NUM_WAYS-1:0] state_single;
  logic [NUM_WAYS-1:0] state_double;
  logic [ST_ROW_W-1:0] state_fixed;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_state
    logic [STATE_W-1:0] corrected;

    iv_secded_dec #(
        .DATA_W(STATE_W)
    ) u_dec (
        .data_in     (state_row[w*STATE_CODE_W+:STATE_W]),
        .check_in    (state_row[w*STATE_CODE_W+STATE_W+:STATE_ECC_W]),
        .data_out    (corrected),
        .single_error(state_single[w]),
        .double_error(state_double[w])
    );

    // A corrected entry is re-encoded, so a flipped check bit is repaired
    // too when the row is written. An uncorrectable entry keeps its stored
    // check bits, so it stays uncorrectable.
    logic [STATE_ECC_W-1:0] check;

    iv_secded_enc #(
        .DATA_W(STATE_W)
    ) u_enc (
        .data (corrected),
        .check(check)
    );

    assign state_fixed[w*STATE_CODE_W+:STATE_CODE_W] = {
      state_double[w] ? state_row[w*STATE_CODE_W+STATE_W+:STATE_ECC_W] : check, corrected
    };
  end

  // ---------------------------------------------------------------------------
  // B2 to B3
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b3_valid <= 1'b0;
      b3_flit  <= '0;
    end else begin
      b3_valid <= b2_valid;
      b3_flit  <= b2_flit;
    end
  end

  always_ff @(posedge clk) begin
    b3_tag_row      <= tag_row;
    b3_state_code   <= state_fixed;
    b3_plru         <= plru_row;
    b3_same_set     <= b3_flit.set[SET_BITS-1:0] == b2_set;
    b3_tag_valid    <= way_valid;
    b3_tag_error    <= way_error;
    b3_state_single <= state_single;
    b3_state_double <= state_double;
    b3_hit          <= match_any;
    b3_hit_way      <= match_way;
  end

endmodule
