// -----------------------------------------------------------------------------
// tb_age_matrix.sv : age matrix and round-robin arbiter test
// -----------------------------------------------------------------------------

module tb_age_matrix;

  localparam int N = 8;
  localparam int CYCLES = 20000;

  logic         clk;
  logic         rst_n;
  logic [N-1:0] alloc;
  logic [N-1:0] free;
  logic [N-1:0] req;
  logic [N-1:0] oldest;
  logic [N-1:0] blocked;
  logic [N-1:0] rr_req;
  logic [N-1:0] rr_grant;
  logic         rr_advance;

  iv_age_matrix #(
      .N(N)
  ) u_age (
      .clk   (clk),
      .rst_n (rst_n),
      .alloc (alloc),
      .free  (free),
      .req    (req),
      .oldest (oldest),
      .blocked(blocked)
  );

  iv_rr_arb #(
      .N(N)
  ) u_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rr_req),
      .grant  (rr_grant),
      .advance(rr_advance)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  logic   [N-1:0] valid;
  longint         stamp      [N];
  longint         cycle;
  int             last_grant;
  int             errors;
  int             age_checks;
  int             rr_checks;

  function automatic logic [N-1:0] expected_oldest(logic [N-1:0] requests);
    int best;
    best = -1;
    for (int i = 0; i < N; i++) begin
      if (requests[i] && (best < 0 || stamp[i] < stamp[best])) best = i;
    end
    return (best < 0) ? '0 : N'(1) << best;
  endfunction

  // every valid entry with an older requester
  function automatic logic [N-1:0] expected_blocked(logic [N-1:0] requests);
    logic [N-1:0] result;
    result = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (valid[i] && requests[j] && j != i && stamp[j] < stamp[i]) result[i] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests);
    for (int k = 1; k <= N; k++) begin
      int i;
      i = (last_grant + k) % N;
      if (requests[i]) return N'(1) << i;
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  initial begin
    errors     = 0;
    age_checks = 0;
    rr_checks  = 0;
    valid      = '0;
    cycle      = 0;
    last_grant = N - 1;
    alloc      = '0;
    free       = '0;
    req        = '0;
    rr_req     = '0;
    rr_advance = 1'b0;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int t = 0; t < CYCLES; t++) begin
      @(negedge clk);
      free  = valid & N'($urandom) & N'($urandom);
      alloc = ~valid & N'($urandom) & N'($urandom);
      // now and then an entry leaves and is reallocated in one cycle
      if ($urandom_range(0, 19) == 0) alloc = alloc | (free & N'($urandom));
      req        = valid & N'($urandom);
      rr_req     = N'($urandom) & N'($urandom);
      rr_advance = $urandom_range(0, 3) != 0;
      #1;
      if (oldest !== expected_oldest(req)) begin
        $error("age: req %b oldest %b, expected %b", req, oldest, expected_oldest(req));
        errors++;
      end
      if ((blocked & valid) !== expected_blocked(req)) begin
        $error("age: req %b blocked %b, expected %b", req, blocked & valid, expected_blocked(req));
        errors++;
      end
      if (req != '0) age_checks++;
      if (rr_grant !== expected_grant(rr_req)) begin
        $error("rr: req %b grant %b, expected %b", rr_req, rr_grant, expected_grant(rr_req));
        errors++;
      end
      if (rr_req != '0) rr_checks++;

      // model update at the clock edge
      @(posedge clk);
      cycle++;
      for (int i = 0; i < N; i++) begin
        if (alloc[i]) begin
          valid[i] = 1'b1;
          stamp[i] = cycle * N + i;
        end else if (free[i]) begin
          valid[i] = 1'b0;
        end
      end
      if (rr_advance && rr_req != '0) begin
        for (int i = 0; i < N; i++) if (rr_grant[i]) last_grant = i;
      end
    end

    $display("tb_age_matrix: %0d age checks, %0d arbiter checks, %0d errors", age_checks,
             rr_checks, errors);
    if (errors != 0) $error("tb_age_matrix failed");
    else $display("tb_age_matrix passed");
    $finish;
  end

endmodule
