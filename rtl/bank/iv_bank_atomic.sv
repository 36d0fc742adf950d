// -----------------------------------------------------------------------------
// iv_bank_atomic.sv : 64-bit atomic read-modify-write of one beat
// -----------------------------------------------------------------------------

module iv_bank_atomic
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int BANK_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // launch at decide
    input logic                      launch,
    // only the atomic's fields of the request are used
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_req_beat_t              launch_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [ SET_W-1:0] launch_set,
    input logic         [ WAY_W-1:0] launch_way,
    input logic         [MSHR_W-1:0] launch_entry,

    // its beat, read at issue plus 4
    input logic                      rmw_valid,
    input logic [        BEAT_W-1:0] rmw_data,
    input logic [WORDS_PER_BEAT-1:0] rmw_double,

    // answer at issue plus 7, rewrite of the beat at issue plus 8
    output logic                rsp_push,
    output iv_rsp_beat_t        rsp_beat,
    output logic                late_we,
    output logic [   SET_W-1:0] late_set,
    output logic [   WAY_W-1:0] late_way,
    output logic                late_beat,
    output logic [ DCODE_W-1:0] late_code,
    output logic                done_valid,
    output logic [  MSHR_W-1:0] done_entry
);

  localparam int HALF_W = WORD_W / 2;

  typedef struct packed {
    logic [SRC_W-1:0]        src;
    logic [ID_W-1:0]         id;
    iv_atomic_e              op;
    logic [WORD_W-1:0]       operand;
    logic [WORD_W-1:0]       compare;
    logic                    beat;
    logic [WORD_INDEX_W-1:0] word;
    logic [SET_W-1:0]        set;
    logic [WAY_W-1:0]        way;
    logic [MSHR_W-1:0]       entry;
  } context_t;

  // ===========================================================================
  // Context to the read return
  // ===========================================================================
  context_t launch_ctx;
  logic     s4_valid;
  context_t s4_ctx;
  logic     s5_valid;
  context_t s5_ctx;

  always_comb begin
    launch_ctx         = '0;
    launch_ctx.src     = launch_req.src;
    launch_ctx.id      = launch_req.id;
    launch_ctx.op      = launch_req.atomic_op;
    launch_ctx.operand = launch_req.data[AREQ_OPERAND_LSB+:WORD_W];
    launch_ctx.compare = launch_req.data[AREQ_COMPARE_LSB+:WORD_W];
    launch_ctx.beat    = launch_req.offset[LINE_OFF_W-1];
    launch_ctx.word    = launch_req.offset[WORD_OFF_W+:WORD_INDEX_W];
    launch_ctx.set     = launch_set;
    launch_ctx.way     = launch_way;
    launch_ctx.entry   = launch_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s4_valid <= launch;
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_ctx <= launch_ctx;
    s5_ctx <= s4_ctx;
  end

  // ===========================================================================
  // A1: old word
  // ===========================================================================
  logic                      a1_valid;
  context_t                  a1_ctx;
  logic [        BEAT_W-1:0] a1_beat;
  logic [WORDS_PER_BEAT-1:0] a1_double;
  logic [        WORD_W-1:0] a1_old;
  logic                      a1_poisoned;

  always_ff @(posedge clk) begin
    if (!rst_n) a1_valid <= 1'b0;
    else a1_valid <= s5_valid && rmw_valid;
  end

  always_ff @(posedge clk) begin
    a1_ctx      <= s5_ctx;
    a1_beat     <= rmw_data;
    a1_double   <= rmw_double;
    a1_old      <= rmw_data[s5_ctx.word*WORD_W+:WORD_W];
    a1_poisoned <= rmw_double[s5_ctx.word];
  end

  // ===========================================================================
  // A2: operation
  // ===========================================================================
  logic [WORD_W-1:0] sum;

  // the same split add as the upsert, so the 64-bit add fits the cycle
  iv_add_split #(
      .WIDTH(WORD_W)
  ) u_add (
      .a  (a1_old),
      .b  (a1_ctx.operand),
      .sum(sum)
  );

  logic              signed_less;
  logic              unsigned_less;
  logic              equal;
  logic [WORD_W-1:0] result;
  logic              store;

  // The compares are split into halves like the add: the upper halves decide
  // unless they are equal, and the sign only changes the upper compare.
  logic high_less_u;
  logic high_less_s;
  logic high_equal;
  logic low_less;

  assign high_less_u = a1_old[WORD_W-1:HALF_W] < a1_ctx.operand[WORD_W-1:HALF_W];
  assign high_less_s = $signed(a1_old[WORD_W-1:HALF_W]) < $signed(a1_ctx.operand[WORD_W-1:HALF_W]);
  assign high_equal  = a1_old[WORD_W-1:HALF_W] == a1_ctx.operand[WORD_W-1:HALF_W];
  assign low_less    = a1_old[HALF_W-1:0] < a1_ctx.operand[HALF_W-1:0];

  assign signed_less   = high_less_s || (high_equal && low_less);
  assign unsigned_less = high_less_u || (high_equal && low_less);
  assign equal         = (a1_old == a1_ctx.compare);

  always_comb begin
    unique case (a1_ctx.op)
      AOP_ADD:  result = sum;
      AOP_AND:  result = a1_old & a1_ctx.operand;
      AOP_OR:   result = a1_old | a1_ctx.operand;
      AOP_XOR:  result = a1_old ^ a1_ctx.operand;
      AOP_SWAP: result = a1_ctx.operand;
      AOP_CAS:  result = equal ? a1_ctx.operand : a1_old;
      AOP_SMIN: result = signed_less ? a1_old : a1_ctx.operand;
      AOP_SMAX: result = signed_less ? a1_ctx.operand : a1_old;
      AOP_UMIN: result = unsigned_less ? a1_old : a1_ctx.operand;
      AOP_UMAX: result = unsigned_less ? a1_ctx.operand : a1_old;
      default:  result = a1_old;
    endcase
  end

  // A poisoned word is neither answered nor written, and a failed compare
  // leaves the word as it was.
  assign store = !a1_poisoned && !(a1_ctx.op == AOP_CAS && !equal);

  logic                      a2_valid;
  // the operands are spent by this stage
  /* verilator lint_off UNUSEDSIGNAL */
  context_t                  a2_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        BEAT_W-1:0] a2_beat;
  logic [WORDS_PER_BEAT-1:0] a2_poison;
  logic [        WORD_W-1:0] a2_old;
  logic                      a2_poisoned;
  logic                      a2_store;

  always_ff @(posedge clk) begin
    if (!rst_n) a2_valid <= 1'b0;
    else a2_valid <= a1_valid;
  end

  always_ff @(posedge clk) begin
    a2_ctx      <= a1_ctx;
    a2_old      <= a1_old;
    a2_poisoned <= a1_poisoned;
    a2_store    <= store;
    a2_poison   <= a1_double;
    a2_beat     <= a1_beat;
    a2_beat[a1_ctx.word*WORD_W+:WORD_W] <= result;
  end

  // ===========================================================================
  // A3: answer and encode
  // ===========================================================================
  always_comb begin
    rsp_push            = a2_valid;
    rsp_beat            = '0;
    rsp_beat.dst        = a2_ctx.src;
    rsp_beat.bank       = BANK_W'(BANK_INDEX);
    rsp_beat.id         = a2_ctx.id;
    rsp_beat.opcode     = OP_ATOMIC;
    rsp_beat.result     = a2_poisoned ? RES_POISON : RES_OK;
    rsp_beat.state      = MESI_I;
    rsp_beat.pin_status = PIN_STATUS_NONE;
    rsp_beat.last       = 1'b1;
    rsp_beat.data       = a2_poisoned ? '0 : BEAT_W'(a2_old);
  end

  // The array has no write mask, so the beat is written whole. Words that
  // were poisoned keep the poison pattern.
  logic [DCODE_W-1:0] code;

  iv_secded_beat_enc #(
      .WORDS (WORDS_PER_BEAT),
      .WORD_W(WORD_W)
  ) u_beat_enc (
      .data  (a2_beat),
      .poison(a2_poison),
      .code  (code)
  );

  logic a3_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a3_valid <= 1'b0;
      late_we  <= 1'b0;
    end else begin
      a3_valid <= a2_valid;
      late_we  <= a2_valid && a2_store;
    end
  end

  always_ff @(posedge clk) begin
    late_code  <= code;
    late_set   <= a2_ctx.set;
    late_way   <= a2_ctx.way;
    late_beat  <= a2_ctx.beat;
    done_entry <= a2_ctx.entry;
  end

  assign done_valid = a3_valid;

endmodule
