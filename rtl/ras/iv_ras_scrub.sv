// -----------------------------------------------------------------------------
// iv_ras_scrub.sv : scrub queue and in-place rewrite of corrected lines
// -----------------------------------------------------------------------------

module iv_ras_scrub
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int DEPTH      = 4,
    parameter int HOLD_STEPS = 32
) (
    input logic clk,
    input logic rst_n,

    // data-array read that corrected a single-bit error
    input  logic                   corrected_valid,
    input  logic [LINE_ADDR_W-1:0] corrected_line,
    input  logic [      WAY_W-1:0] corrected_way,
    output logic                   dropped,

    // scrub step to the issue stage
    output logic                   step_valid,
    output logic [LINE_ADDR_W-1:0] step_line,
    output logic [      WAY_W-1:0] step_way,
    input  logic                   step_take,

    // outcome at decide
    input logic              step_go,
    input logic              step_drop,
    input logic              step_retry,
    input logic [MSHR_W-1:0] step_entry,
    input logic [ SET_W-1:0] step_set,

    // decoded read data, two and three cycles after decide
    input logic [        BEAT_W-1:0] read_data,
    input logic [WORDS_PER_BEAT-1:0] read_double,

    // rewrite in the slots reserved at issue
    output logic               late_we,
    output logic [  SET_W-1:0] late_set,
    output logic [  WAY_W-1:0] late_way,
    output logic               late_beat,
    output logic [DCODE_W-1:0] late_code,
    output logic               done_valid,
    output logic [ MSHR_W-1:0] done_entry
);

  localparam int SLOT_W = $clog2(DEPTH);
  localparam int HOLD_W = $clog2(HOLD_STEPS + 1);

  // ===========================================================================
  // Queue
  // ===========================================================================
  logic [      DEPTH-1:0] slot_valid;
  logic [LINE_ADDR_W-1:0] slot_line  [DEPTH];
  logic [      WAY_W-1:0] slot_way   [DEPTH];
  logic [     SLOT_W-1:0] turn;
  logic [     SLOT_W-1:0] pick;
  logic                   any_valid;
  logic [     SLOT_W-1:0] free_slot;
  logic                   free_any;
  logic                   duplicate;

  // corrected read, registered off the decoder
  logic                   found_valid;
  logic [LINE_ADDR_W-1:0] found_line;
  logic [      WAY_W-1:0] found_way;

  always_ff @(posedge clk) begin
    if (!rst_n) found_valid <= 1'b0;
    else found_valid <= corrected_valid;
  end

  always_ff @(posedge clk) begin
    found_line <= corrected_line;
    found_way  <= corrected_way;
  end

  // step in flight, from issue to its rewrite
  logic                   busy;
  logic                   writing;
  logic [     SLOT_W-1:0] busy_slot;
  logic [LINE_ADDR_W-1:0] busy_line;
  logic [      WAY_W-1:0] busy_way;
  logic [     HOLD_W-1:0] hold;

  // first valid slot at or after the turn pointer
  always_comb begin
    pick      = turn;
    any_valid = 1'b0;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      if (slot_valid[SLOT_W'(turn+SLOT_W'(k))]) begin
        pick      = SLOT_W'(turn + SLOT_W'(k));
        any_valid = 1'b1;
      end
    end
  end

  always_comb begin
    free_slot = '0;
    free_any  = 1'b0;
    duplicate = writing && busy_line == found_line;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      if (!slot_valid[k]) begin
        free_slot = SLOT_W'(k);
        free_any  = 1'b1;
      end
    end
    for (int k = 0; k < DEPTH; k++) begin
      if (slot_valid[k] && slot_line[k] == found_line) duplicate = 1'b1;
    end
  end

  assign step_valid = any_valid && !busy && hold == '0;
  assign step_line  = slot_line[pick];
  assign step_way   = slot_way[pick];
  assign dropped    = found_valid && !duplicate && !free_any;

  // ===========================================================================
  // Queue and step control
  // ===========================================================================
  // A step that finds its line locked or no entry to spare stays queued and
  // waits HOLD_STEPS cycles, so a busy line never takes every issue slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      turn       <= '0;
      busy       <= 1'b0;
      writing    <= 1'b0;
      busy_slot  <= '0;
      hold       <= '0;
    end else begin
      if (hold != '0) hold <= hold - 1'b1;

      if (found_valid && !duplicate && free_any) slot_valid[free_slot] <= 1'b1;

      if (step_take) begin
        busy      <= 1'b1;
        busy_slot <= pick;
      end

      if (step_go || step_drop) slot_valid[busy_slot] <= 1'b0;
      if (step_go) writing <= 1'b1;
      if (step_drop || step_retry) busy <= 1'b0;
      if (step_go || step_drop || step_retry) turn <= SLOT_W'(busy_slot + 1'b1);
      if (step_retry) hold <= HOLD_W'(HOLD_STEPS);

      if (done_valid) begin
        busy    <= 1'b0;
        writing <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (found_valid && !duplicate && free_any) begin
      slot_line[free_slot] <= found_line;
      slot_way[free_slot]  <= found_way;
    end
    if (step_take) begin
      busy_line <= step_line;
      busy_way  <= step_way;
    end
  end

  // ===========================================================================
  // Read capture and rewrite
  // ===========================================================================
  // Cycle k after decide is stage[k]. The beats return at 2 and 3 and are
  // written back at 7 and 8, the data slots of a bucket rewrite.
  localparam int STAGES = 7;

  logic [    STAGES:1] stage;
  logic [  MSHR_W-1:0] write_entry;
  logic [  BEAT_W-1:0] beat_data   [2];
  logic [WORDS_PER_BEAT-1:0] beat_double[2];

  always_ff @(posedge clk) begin
    if (!rst_n) stage <= '0;
    else stage <= {stage[STAGES-1:1], step_go};
  end

  always_ff @(posedge clk) begin
    if (step_go) begin
      write_entry <= step_entry;
      late_set    <= step_set;
      late_way    <= busy_way;
    end
    if (stage[2]) begin
      beat_data[0]   <= read_data;
      beat_double[0] <= read_double;
    end
    if (stage[3]) begin
      beat_data[1]   <= read_data;
      beat_double[1] <= read_double;
    end
  end

  // Words that were uncorrectable are written back with the poison pattern,
  // so they stay poisoned.
  logic [         BEAT_W-1:0] write_data;
  logic [ WORDS_PER_BEAT-1:0] write_double;
  logic [        DCODE_W-1:0] code;

  assign write_data   = stage[7] ? beat_data[1] : beat_data[0];
  assign write_double = stage[7] ? beat_double[1] : beat_double[0];

  iv_secded_beat_enc #(
      .WORDS (WORDS_PER_BEAT),
      .WORD_W(WORD_W)
  ) u_beat_enc (
      .data  (write_data),
      .poison(write_double),
      .code  (code)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_we    <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      late_we    <= stage[6] || stage[7];
      done_valid <= stage[7];
    end
  end

  always_ff @(posedge clk) begin
    late_beat  <= stage[7];
    late_code  <= code;
    done_entry <= write_entry;
  end

endmodule
