// -----------------------------------------------------------------------------
// tb_plru.sv : tree pseudo-LRU pick and update test
// -----------------------------------------------------------------------------

module tb_plru_lane #(
    parameter int WAYS = 8
) (
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int LEVELS = $clog2(WAYS);
  localparam int RANDOM_CASES = 20000;

  logic [  WAYS-2:0] bits_in;
  logic [  WAYS-1:0] candidates;
  logic [  WAYS-1:0] victim;
  logic              any;
  logic [LEVELS-1:0] touch_way;
  logic [  WAYS-2:0] bits_out;

  iv_plru_pick #(
      .WAYS(WAYS)
  ) u_pick (
      .bits_in   (bits_in),
      .candidates(candidates),
      .victim    (victim),
      .any       (any)
  );

  iv_plru_update #(
      .WAYS(WAYS)
  ) u_update (
      .bits_in  (bits_in),
      .touch_way(touch_way),
      .bits_out (bits_out)
  );

  // ---------------------------------------------------------------------------
  // Reference walk
  // ---------------------------------------------------------------------------
  // Descend from the root over [low, low + span). Each node takes the half
  // its bit names, unless that half holds no candidate.
  function automatic int reference_pick(logic [WAYS-2:0] bits, logic [WAYS-1:0] cand);
    int   node;
    int   low;
    int   span;
    logic left_has;
    logic right_has;
    node = 0;
    low  = 0;
    span = WAYS;
    if (cand == '0) return -1;
    while (span > 1) begin
      left_has  = 1'b0;
      right_has = 1'b0;
      for (int w = low; w < low + span / 2; w++) left_has |= cand[w];
      for (int w = low + span / 2; w < low + span; w++) right_has |= cand[w];
      if ((bits[node] && right_has) || !left_has) begin
        low  = low + span / 2;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
      span = span / 2;
    end
    return low;
  endfunction

  function automatic logic [WAYS-2:0] reference_touch(logic [WAYS-2:0] bits, int way);
    int node;
    int low;
    int span;
    node = 0;
    low  = 0;
    span = WAYS;
    while (span > 1) begin
      if (way >= low + span / 2) begin
        bits[node] = 1'b0;
        low        = low + span / 2;
        node       = 2 * node + 2;
      end else begin
        bits[node] = 1'b1;
        node       = 2 * node + 1;
      end
      span = span / 2;
    end
    return bits;
  endfunction

  task automatic check_case(logic [WAYS-2:0] bits, logic [WAYS-1:0] cand);
    int expected;
    int tree_way;
    bits_in    = bits;
    candidates = cand;
    touch_way  = LEVELS'($urandom_range(0, WAYS - 1));
    #1;
    expected = reference_pick(bits, cand);
    tree_way = reference_pick(bits, '1);
    if (any !== (cand != '0)) begin
      $error("WAYS %0d: any %0b for candidates %b", WAYS, any, cand);
      errors++;
    end
    if (expected < 0) begin
      if (victim !== '0) begin
        $error("WAYS %0d: victim %b with no candidate", WAYS, victim);
        errors++;
      end
    end else begin
      if (victim !== (WAYS'(1) << expected)) begin
        $error("WAYS %0d: bits %b candidates %b victim %b, expected way %0d", WAYS, bits, cand,
               victim, expected);
        errors++;
      end
      if (cand[tree_way] && !victim[tree_way]) begin
        $error("WAYS %0d: tree way %0d is a candidate but not chosen", WAYS, tree_way);
        errors++;
      end
    end
    if (bits_out !== reference_touch(bits, int'(touch_way))) begin
      $error("WAYS %0d: touch %0d of %b gave %b", WAYS, touch_way, bits, bits_out);
      errors++;
    end
    if (reference_pick(bits_out, '1) == int'(touch_way)) begin
      $error("WAYS %0d: touched way %0d is still the tree's victim", WAYS, touch_way);
      errors++;
    end
  endtask

  initial begin
    int cases;
    errors = 0;
    done   = 1'b0;
    cases  = 0;
    wait (start);
    if (WAYS <= 8) begin
      for (int b = 0; b < (1 << (WAYS - 1)); b++) begin
        for (int c = 0; c < (1 << WAYS); c++) begin
          check_case((WAYS - 1)'(b), WAYS'(c));
          cases++;
        end
      end
    end else begin
      for (int i = 0; i < RANDOM_CASES; i++) begin
        logic [WAYS-1:0] cand;
        cand = WAYS'($urandom);
        // sparse masks, like sets with most ways pinned
        if (i % 3 == 0) cand = cand & WAYS'($urandom) & WAYS'($urandom);
        check_case((WAYS - 1)'($urandom), cand);
        cases++;
      end
    end
    $display("tb_plru WAYS %0d: %0d cases, %0d errors", WAYS, cases, errors);
    done = 1'b1;
  end

endmodule

module tb_plru;

  logic start;
  logic done  [4];
  int   errors[4];

  tb_plru_lane #(
      .WAYS(2)
  ) u_ways2 (
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_plru_lane #(
      .WAYS(4)
  ) u_ways4 (
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_plru_lane #(
      .WAYS(8)
  ) u_ways8 (
      .start (start),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_plru_lane #(
      .WAYS(16)
  ) u_ways16 (
      .start (start),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    start = 1'b0;
    #10 start = 1'b1;
    wait (done[0] && done[1] && done[2] && done[3]);
    if (errors[0] + errors[1] + errors[2] + errors[3] != 0) $error("tb_plru failed");
    else $display("tb_plru passed");
    $finish;
  end

endmodule
