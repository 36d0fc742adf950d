// -----------------------------------------------------------------------------
// tb_hash_alloc.sv : overflow allocation bench over five banks
// -----------------------------------------------------------------------------

module tb_hash_alloc;

  localparam int NUM_RUNS = 5;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic [NUM_RUNS-1:0] done;
  int                  run_errors[NUM_RUNS];
  int                  errors;
  int                  cycles;

  tb_hash_alloc_run #(
      .BANK_INDEX(0),
      .NUM_BANKS (2),
      .SEED      (3)
  ) u_two_low (
      .clk   (clk),
      .done  (done[0]),
      .errors(run_errors[0])
  );

  tb_hash_alloc_run #(
      .BANK_INDEX(1),
      .NUM_BANKS (2),
      .SEED      (5)
  ) u_two_high (
      .clk   (clk),
      .done  (done[1]),
      .errors(run_errors[1])
  );

  tb_hash_alloc_run #(
      .BANK_INDEX(2),
      .NUM_BANKS (4),
      .SEED      (7)
  ) u_four (
      .clk   (clk),
      .done  (done[2]),
      .errors(run_errors[2])
  );

  tb_hash_alloc_run #(
      .BANK_INDEX(0),
      .NUM_BANKS (8),
      .SEED      (11)
  ) u_eight_low (
      .clk   (clk),
      .done  (done[3]),
      .errors(run_errors[3])
  );

  tb_hash_alloc_run #(
      .BANK_INDEX(5),
      .NUM_BANKS (8),
      .SEED      (13)
  ) u_eight_mid (
      .clk   (clk),
      .done  (done[4]),
      .errors(run_errors[4])
  );

  // cycle watchdog
  initial begin
    cycles = 0;
    while (done !== '1 && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    errors = 0;
    foreach (run_errors[i]) errors += run_errors[i];
    if (done !== '1) begin
      $display("tb_hash_alloc: time-out after %0d cycles", cycles);
      errors++;
    end
    if (errors != 0) $error("tb_hash_alloc failed with %0d errors", errors);
    else $display("tb_hash_alloc passed");
    $finish;
  end

endmodule
