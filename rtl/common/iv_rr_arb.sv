// -----------------------------------------------------------------------------
// iv_rr_arb.sv : round-robin arbiter
// -----------------------------------------------------------------------------

module iv_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    output logic [N-1:0] grant,
    input  logic         advance
);

  // mask[i] set: requester i is still ahead of the pointer in this round
  logic [N-1:0] mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [N-1:0] next_mask;

  assign masked_req = req & mask;

  // ---------------------------------------------------------------------------
  // Lowest requester at or after the pointer, else lowest overall
  // ---------------------------------------------------------------------------
  always_comb begin
    logic seen_masked;
    logic seen_plain;
    seen_masked  = 1'b0;
    seen_plain   = 1'b0;
    masked_grant = '0;
    plain_grant  = '0;
    for (int i = 0; i < N; i++) begin
      masked_grant[i] = masked_req[i] && !seen_masked;
      plain_grant[i]  = req[i] && !seen_plain;
      seen_masked     = seen_masked || masked_req[i];
      seen_plain      = seen_plain || req[i];
    end
  end

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // ---------------------------------------------------------------------------
  // Pointer moves just past the grant
  // ---------------------------------------------------------------------------
  always_comb begin
    logic below;
    below = 1'b0;
    for (int i = 0; i < N; i++) begin
      next_mask[i] = below;
      below        = below || grant[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) mask <= '1;
    else if (advance && (|req)) mask <= next_mask;
  end

endmodule
