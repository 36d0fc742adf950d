// -----------------------------------------------------------------------------
// tb_fifo.sv : FIFO unit test against a queue model
// -----------------------------------------------------------------------------

module tb_fifo_lane #(
    parameter int DEPTH          = 3,
    parameter bit REGISTER_READY = 1'b0,
    parameter bit READY_AT_RESET = 1'b0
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
  logic             first_cycle;

  iv_fifo #(
      .WIDTH         (WIDTH),
      .DEPTH         (DEPTH),
      .REGISTER_READY(REGISTER_READY),
      .READY_AT_RESET(READY_AT_RESET)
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
  // A producer behind a registered ready pushes only while it is asserted.
  always @(negedge clk) begin
    if (rst_n) begin
      if ($urandom_range(0, 99) == 0) push_bias = $urandom_range(10, 90);
      push_valid = ($urandom_range(0, 99) < push_bias);
      if (REGISTER_READY) push_valid = push_valid && push_ready;
      pop_ready = ($urandom_range(0, 99) >= push_bias);
      push_data = WIDTH'($urandom);
    end else begin
      push_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The registered ready shows its reset value in the first cycle after reset.
  always @(posedge clk) begin
    first_cycle <= !rst_n;
    if (rst_n) begin
      if (int'(count) != model.size()) begin
        $error("DEPTH %0d: count %0d, model holds %0d", DEPTH, count, model.size());
        errors++;
      end
      if (REGISTER_READY && first_cycle) begin
        if (push_ready != READY_AT_RESET) begin
          $error("DEPTH %0d: push_ready %0b after reset", DEPTH, push_ready);
          errors++;
        end
      end else if (push_ready != (model.size() < DEPTH)) begin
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

module tb_fifo_head_lane #(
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
  logic             flush;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] model      [$];
  int               push_bias;
  int               flush_left;

  iv_fifo_head #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .flush     (flush),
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
    flush      = 1'b0;
    push_bias  = 50;
    flush_left = 0;
  end

  // ---------------------------------------------------------------------------
  // Stimulus, with short flush bursts
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      if ($urandom_range(0, 99) == 0) push_bias = $urandom_range(10, 90);
      if (flush_left == 0 && $urandom_range(0, 99) < 2) flush_left = $urandom_range(1, 3);
      flush = (flush_left != 0);
      if (flush_left != 0) flush_left--;
      push_valid = ($urandom_range(0, 99) < push_bias);
      pop_ready  = ($urandom_range(0, 99) >= push_bias);
      push_data  = WIDTH'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A flush cycle empties the head and drops the first entry waiting behind
  // it. The entries left wait one cycle with the head empty. A push in a
  // flush cycle is kept only when an entry was waiting behind the head.
  logic head_empty;

  always @(posedge clk) begin
    if (rst_n) begin
      int held;
      int behind;
      held = model.size();
      if (int'(count) != held) begin
        $error("head DEPTH %0d: count %0d, model holds %0d", DEPTH, count, held);
        errors++;
      end
      if (push_ready != (held < DEPTH)) begin
        $error("head DEPTH %0d: push_ready %0b with %0d held", DEPTH, push_ready, held);
        errors++;
      end
      if (pop_valid != (held > 0 && !head_empty)) begin
        $error("head DEPTH %0d: pop_valid %0b with %0d held", DEPTH, pop_valid, held);
        errors++;
      end
      if (pop_valid && pop_data !== model[0]) begin
        $error("head DEPTH %0d: head %h, expected %h", DEPTH, pop_data, model[0]);
        errors++;
      end
      if (flush) begin
        behind = head_empty ? held : ((held > 0) ? held - 1 : 0);
        if (pop_valid && pop_ready) transfers++;
        if (pop_valid) void'(model.pop_front());
        if (behind > 0) void'(model.pop_front());
        if (push_valid && push_ready && behind > 0) model.push_back(push_data);
        head_empty <= 1'b1;
      end else begin
        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          transfers++;
        end
        if (push_valid && push_ready) model.push_back(push_data);
        head_empty <= 1'b0;
      end
    end else begin
      model.delete();
      head_empty <= 1'b0;
    end
  end

endmodule

module tb_fifo;

  logic clk;
  logic rst_n;
  int   errors   [10];
  int   transfers[10];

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

  tb_fifo_lane #(
      .DEPTH         (2),
      .REGISTER_READY(1'b1),
      .READY_AT_RESET(1'b0)
  ) u_ready2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[4]),
      .transfers(transfers[4])
  );

  tb_fifo_lane #(
      .DEPTH         (4),
      .REGISTER_READY(1'b1),
      .READY_AT_RESET(1'b1)
  ) u_ready4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[5]),
      .transfers(transfers[5])
  );

  tb_fifo_head_lane #(
      .DEPTH(1)
  ) u_head1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[6]),
      .transfers(transfers[6])
  );

  tb_fifo_head_lane #(
      .DEPTH(2)
  ) u_head2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[7]),
      .transfers(transfers[7])
  );

  tb_fifo_head_lane #(
      .DEPTH(6)
  ) u_head6 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[8]),
      .transfers(transfers[8])
  );

  tb_fifo_head_lane #(
      .DEPTH(9)
  ) u_head9 (
      .clk      (clk),
      .rst_n    (rst_n),
      .errors   (errors[9]),
      .transfers(transfers[9])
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
    for (int i = 0; i < 10; i++) begin
      total_errors += errors[i];
      if (transfers[i] < 1000) $error("lane %0d moved only %0d words", i, transfers[i]);
    end
    $display("tb_fifo: %0d errors, transfers %p", total_errors, transfers);
    if (total_errors != 0) $error("tb_fifo failed");
    else $display("tb_fifo passed");
    $finish;
  end

endmodule
