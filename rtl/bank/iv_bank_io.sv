// -----------------------------------------------------------------------------
// iv_bank_io.sv : host write classification and strobe merge
// -----------------------------------------------------------------------------

module iv_bank_io
  import iv_pkg::*;
  import iv_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // issued flit, for the strobe of a second beat one stage behind its first
    input logic                  b1_valid,
    input logic [BEAT_BYTES-1:0] b1_strobe,

    // flit in B3, a host write's first beat and then its second
    input  logic                  b3_valid,
    input  logic [BEAT_BYTES-1:0] b3_strobe,
    input  logic [    BEAT_W-1:0] b3_data,
    output logic                  full_line,

    // merge launch at decide
    input logic              launch,
    input logic [ SET_W-1:0] launch_set,
    input logic [ WAY_W-1:0] launch_way,
    input logic [MSHR_W-1:0] launch_entry,

    // old line from the data array, beat 0 then beat 1
    input logic                      rmw_valid,
    input logic                      rmw_beat,
    input logic [        BEAT_W-1:0] rmw_data,
    input logic [WORDS_PER_BEAT-1:0] rmw_double,

    // merged beats back into the array
    output logic               late_we,
    output logic [  SET_W-1:0] late_set,
    output logic [  WAY_W-1:0] late_way,
    output logic               late_beat,
    output logic [DCODE_W-1:0] late_code,
    output logic               done_valid,
    output logic [ MSHR_W-1:0] done_entry
);

  localparam int WORD_BYTES = WORD_W / 8;

  // ===========================================================================
  // Full-line test
  // ===========================================================================
  // The second beat of a host write issues in the cycle after its first, so
  // its strobe is one stage behind when the first beat is decided.
  logic [BEAT_BYTES-1:0] b2_strobe;

  always_ff @(posedge clk) begin
    if (!rst_n) b2_strobe <= '0;
    else if (b1_valid) b2_strobe <= b1_strobe;
    else b2_strobe <= '0;
  end

  assign full_line = b3_valid && (&b3_strobe) && (&b2_strobe);

  // ===========================================================================
  // Write context
  // ===========================================================================
  // The first beat's data and strobe are taken at launch, the second beat's
  // a cycle later from the follower in B3. Launches are at least two cycles
  // apart, so the S5 context still holds both beats when beat 1 returns.
  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [MSHR_W-1:0] entry;
  } context_t;

  logic                                          s4_valid;
  logic                                          s5_valid;
  context_t                                      s4_ctx;
  context_t                                      s5_ctx;
  logic     [        BEAT_W-1:0]                 s4_data;
  logic     [    BEAT_BYTES-1:0]                 s4_strobe;
  logic     [BEATS_PER_LINE-1:0][    BEAT_W-1:0] s5_data;
  logic     [BEATS_PER_LINE-1:0][BEAT_BYTES-1:0] s5_strobe;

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
    s4_ctx    <= '{set: launch_set, way: launch_way, entry: launch_entry};
    s4_data   <= b3_data;
    s4_strobe <= b3_strobe;
    if (s4_valid) begin
      s5_ctx       <= s4_ctx;
      s5_data[0]   <= s4_data;
      s5_strobe[0] <= s4_strobe;
      s5_data[1]   <= b3_data;
      s5_strobe[1] <= b3_strobe;
    end
  end

  // ===========================================================================
  // R: old beat
  // ===========================================================================
  logic                          r_valid;
  context_t                      r_ctx;
  logic                          r_beat;
  logic     [        BEAT_W-1:0] r_old;
  logic     [WORDS_PER_BEAT-1:0] r_double;
  logic     [        BEAT_W-1:0] r_new;
  logic     [    BEAT_BYTES-1:0] r_strobe;
  logic                          r_take;

  assign r_take = rmw_valid && (rmw_beat ? (r_valid && !r_beat) : s5_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid <= 1'b0;
    else r_valid <= r_take;
  end

  always_ff @(posedge clk) begin
    r_ctx    <= s5_ctx;
    r_beat   <= rmw_beat;
    r_old    <= rmw_data;
    r_double <= rmw_double;
    r_new    <= s5_data[rmw_beat];
    r_strobe <= s5_strobe[rmw_beat];
  end

  // ===========================================================================
  // M: byte merge
  // ===========================================================================
  // A word written whole loses its poison. A poisoned word written in part
  // keeps it, whatever its bytes now hold.
  logic [        BEAT_W-1:0] merged;
  logic [WORDS_PER_BEAT-1:0] keep_poison;

  for (genvar i = 0; i < BEAT_BYTES; i++) begin : g_byte
    assign merged[i*8+:8] = r_strobe[i] ? r_new[i*8+:8] : r_old[i*8+:8];
  end

  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_word
    assign keep_poison[w] = r_double[w] && !(&r_strobe[w*WORD_BYTES+:WORD_BYTES]);
  end

  logic                          m_valid;
  context_t                      m_ctx;
  logic                          m_beat;
  logic     [        BEAT_W-1:0] m_data;
  logic     [WORDS_PER_BEAT-1:0] m_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) m_valid <= 1'b0;
    else m_valid <= r_valid;
  end

  always_ff @(posedge clk) begin
    m_ctx    <= r_ctx;
    m_beat   <= r_beat;
    m_data   <= merged;
    m_poison <= keep_poison;
  end

  // ===========================================================================
  // E: encode and write
  // ===========================================================================
  logic [DCODE_W-1:0] code;

  iv_secded_beat_enc #(
      .WORDS (WORDS_PER_BEAT),
      .WORD_W(WORD_W)
  ) u_beat_enc (
      .data  (m_data),
      .poison(m_poison),
      .code  (code)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) late_we <= 1'b0;
    else late_we <= m_valid;
  end

  always_ff @(posedge clk) begin
    late_code  <= code;
    late_beat  <= m_beat;
    late_set   <= m_ctx.set;
    late_way   <= m_ctx.way;
    done_entry <= m_ctx.entry;
  end

  // the entry is released with the second beat's write
  assign done_valid = late_we && late_beat;

endmodule
