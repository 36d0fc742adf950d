// -----------------------------------------------------------------------------
// iv_age_matrix.sv : age matrix, oldest requester select
// -----------------------------------------------------------------------------

module iv_age_matrix #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] alloc,
    input  logic [N-1:0] free,
    input  logic [N-1:0] req,
    output logic [N-1:0] oldest,
    output logic [N-1:0] blocked
);

  // older[i][j] set: entry i entered before entry j
  logic [N-1:0][N-1:0] older;
  logic [N-1:0][N-1:0] older_next;

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  // Entries allocated in the same cycle are ordered by index, lowest oldest.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i == j) older_next[i][j] = 1'b0;
        else if (alloc[i]) older_next[i][j] = alloc[j] && (i < j);
        else if (alloc[j]) older_next[i][j] = 1'b1;
        else if (free[i]) older_next[i][j] = 1'b0;
        else older_next[i][j] = older[i][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) older <= '0;
    else older <= older_next;
  end

  // ---------------------------------------------------------------------------
  // Oldest requester
  // ---------------------------------------------------------------------------
  // An entry is blocked by any older requester, whether it requests or not.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      blocked[i] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (j != i) blocked[i] = blocked[i] || (req[j] && older[j][i]);
      end
    end
  end

  assign oldest = req & ~blocked;

endmodule
