// -----------------------------------------------------------------------------
// tb_csr.sv : register unit bench over three builds
// -----------------------------------------------------------------------------

module tb_csr;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_default;
  logic done_small;
  logic done_mid;
  int   errors_default;
  int   errors_small;
  int   errors_mid;
  int   errors;

  tb_csr_run #(
      .NUM_PORTS(16),
      .NUM_BANKS(8),
      .NUM_WAYS (16),
      .NUM_MSHRS(16),
      .NUM_SETS (256),
      .SEED     (11)
  ) u_default (
      .clk   (clk),
      .done  (done_default),
      .errors(errors_default)
  );

  tb_csr_run #(
      .NUM_PORTS(4),
      .NUM_BANKS(2),
      .NUM_WAYS (8),
      .NUM_MSHRS(4),
      .NUM_SETS (16),
      .SEED     (23)
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  tb_csr_run #(
      .NUM_PORTS(8),
      .NUM_BANKS(4),
      .NUM_WAYS (12),
      .NUM_MSHRS(8),
      .NUM_SETS (64),
      .SEED     (37)
  ) u_mid (
      .clk   (clk),
      .done  (done_mid),
      .errors(errors_mid)
  );

  initial begin
    fork
      wait (done_default && done_small && done_mid);
      begin
        #10ms;
        $display("tb_csr: time-out");
      end
    join_any
    errors = errors_default + errors_small + errors_mid;
    if (!(done_default && done_small && done_mid)) errors++;
    if (errors != 0) $error("tb_csr failed");
    else $display("tb_csr passed");
    $finish;
  end

endmodule
