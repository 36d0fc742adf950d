// -----------------------------------------------------------------------------
// tb_fifo.sv : FIFO unit test against a queue model
// -----------------------------------------------------------------------------

module tb_fifo_lane #(
    parameter int DEPTH = 3
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output int   transfers
);

  localparam int WIDTH = 16;
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] model      [$];
  int               push_bias;

  iv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  initial begin
    errors     = 0;
    transfers  = 0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_data  = '0;
    push_bias  = 50;
  end

  // ---------------------------------------------------------------------------
  // Stimulus, phases of filling and draining
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      if ($urandom_range(0, 99) == 0) push_bias = $urandom_range(10, 90);
      push_valid = ($urandom_range(0, 99) < push_bias);
      pop_ready  = ($urandom_range(0, 99) >= push_bias);
      push_data  = WIDTH'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(count) != model.size()) begin
        $error("DEPTH %0d: count %0d, model holds %0d", DEPTH, count, model.size());
        errors++;
      end
      if (push_ready != (model.size() < DEPTH)) begin
        $error("DEPTH %0d: push_ready %0b with %0d held", DEPTH, push_ready, model.size());
        errors++;
      end
      if (pop_valid != (model.size() > 0)) begin
        $error("DEPTH %0d: pop_valid %0b with %0d held", DEPTH, pop_valid, model.size());
        errors++;
      end
      if (pop_valid && pop_ready) begin
        if (pop_data !== model[0]) begin
          $error("DEPTH %0d: popped %h, expected %h", DEPTH, pop_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        transfers++;
      end
      if (push_valid && push_ready) model.push_back(push_data);
    end else begin
      model.delete();
    end
  end

endmodule

module tb_fifo;

  logic clk;
  logic rst_n;
  int   errors   [4];
  int   transfers[4];

  tb_fifo_lane #(
      .DEPTH(1)
  ) u_depth1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[0]),
      .transfers(transfers[0])
  );

  tb_fifo_lane #(
      .DEPTH(2)
  ) u_depth2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[1]),
      .transfers(transfers[1])
  );

  tb_fifo_lane #(
      .DEPTH(3)
  ) u_depth3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[2]),
      .transfers(transfers[2])
  );

  tb_fifo_lane #(
      .DEPTH(8)
  ) u_depth8 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[3]),
      .transfers(transfers[3])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A second reset in mid-traffic checks that the FIFO comes back empty.
  initial begin
    int total_errors;
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4000) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (4000) @(posedge clk);
    total_errors = 0;
    for (int i = 0; i < 4; i++) begin
      total_errors += errors[i];
      if (transfers[i] < 1000) $error("lane %0d moved only %0d words", i, transfers[i]);
    end
    $display("tb_fifo: %0d errors, transfers %0d %0d %0d %0d", total_errors, transfers[0],
             transfers[1], transfers[2], transfers[3]);
    if (total_errors != 0) $error("tb_fifo failed");
    else $display("tb_fifo passed");
    $finish;
  end

endmodule
