// -----------------------------------------------------------------------------
// iv_hash.sv : per-bank hash engine bucket datapath
// -----------------------------------------------------------------------------

module iv_hash
  import iv_pkg::*;
  import iv_hash_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_BANKS  = 8
) (
    input logic           clk,
    input logic           rst_n,
    iv_hash_if.hash hash
);

  // ---------------------------------------------------------------------------
  // Pass register
  // ---------------------------------------------------------------------------
  logic          pass_valid_q;
  iv_hash_pass_t pass_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pass_valid_q <= 1'b0;
    else pass_valid_q <= hash.pass_valid;
  end

  always_ff @(posedge clk) begin
    if (hash.pass_valid) pass_q <= hash.pass;
  end

  // ---------------------------------------------------------------------------
  // H1: compare and decide
  // ---------------------------------------------------------------------------
  iv_hash_mid_t mid;
  logic         mid_valid_q;
  iv_hash_mid_t mid_q;

  iv_hash_decide #(
      .NUM_BANKS(NUM_BANKS)
  ) u_decide (
      .pass(pass_q),
      .mid (mid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) mid_valid_q <= 1'b0;
    else mid_valid_q <= pass_valid_q;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_q) mid_q <= mid;
  end

  // The pointer check cannot turn a new-bucket decision into POISON, so the
  // allocation may start a cycle ahead of the decision.
  assign hash.early_new = mid_valid_q && (mid_q.kind == HASH_NEW_BUCKET);
  assign hash.early_tag = mid_q.tag;

  // ---------------------------------------------------------------------------
  // H2: add, version and pointer range
  // ---------------------------------------------------------------------------
  iv_hash_dec_t dec;
  logic         corrupt;

  iv_hash_update u_update (
      .mid    (mid_q),
      .dec    (dec),
      .corrupt(corrupt)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash.dec_valid <= 1'b0;
      hash.err_valid <= 1'b0;
    end else begin
      hash.dec_valid <= mid_valid_q;
      hash.err_valid <= mid_valid_q && corrupt;
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid_q) begin
      hash.dec            <= dec;
      hash.err.unit       <= ERR_UNIT_BANK + ERR_UNIT_W'(BANK_INDEX);
      hash.err.code       <= ERR_CORRUPT_CHAIN;
      hash.err.addr       <= {mid_q.bucket_line, {LINE_OFF_W{1'b0}}};
      hash.err.info       <= ERR_INFO_W'(dec.depth);
      hash.err.count_only <= 1'b0;
    end
  end

endmodule
