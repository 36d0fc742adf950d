// -----------------------------------------------------------------------------
// tb_fifo.sv : FIFO unit test against a queue model
// -----------------------------------------------------------------------------

module tb_fifo_lane #(
    parameter bit HEAD           = 1'b0,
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
  logic             flush;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] model       [$];
  int               push_bias;
  int               flush_left;
  int               held;
  int               behind;
  logic             first_cycle;
  logic             head_empty;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  if (HEAD) begin : g_head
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
  end else begin : g_plain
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
  end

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
  // Stimulus, phases of filling and draining
  // ---------------------------------------------------------------------------
  // Inputs hold their last values through reset, so a push offered in reset
  // must be dropped. A producer behind a registered ready pushes only while
  // it is asserted, in reset too, because the checker already judges the
  // edge at which reset is released. Only the head FIFO gets flush bursts.
  always @(negedge clk) begin
    if (rst_n) begin
      if ($urandom_range(0, 99) == 0) push_bias = $urandom_range(10, 90);
      if (HEAD && flush_left == 0 && $urandom_range(0, 99) < 2) flush_left = $urandom_range(1, 3);
      flush = (flush_left != 0);
      if (flush_left != 0) flush_left--;
      push_valid = ($urandom_range(0, 99) < push_bias);
      pop_ready  = ($urandom_range(0, 99) >= push_bias);
      push_data  = WIDTH'($urandom);
    end
    if (REGISTER_READY) push_valid = push_valid && push_ready;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The registered ready shows its reset value in the first cycle after reset.
  //
  // A flush cycle empties the head and drops the first entry waiting behind
  // it. The entries left wait one cycle with the head empty. A push in a
  // flush cycle is kept only when an entry was waiting behind the head.
  always @(posedge clk) begin
    first_cycle <= !rst_n;
    if (rst_n) begin
      held = model.size();

      if (int'(count) != held) begin
        $error("count %0d, model holds %0d", count, held);
        errors++;
      end

      if (REGISTER_READY && first_cycle) begin
        if (push_ready != READY_AT_RESET) begin
          $error("push_ready %0b after reset", push_ready);
          errors++;
        end
      end else if (push_ready != (held < DEPTH)) begin
        $error("push_ready %0b with %0d held", push_ready, held);
        errors++;
      end

      if (pop_valid != (held > 0 && !head_empty)) begin
        $error("pop_valid %0b with %0d held", pop_valid, held);
        errors++;
      end
      if (pop_valid && pop_data !== model[0]) begin
        $error("pop_data %h, model head %h", pop_data, model[0]);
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

  typedef struct packed {
    bit head;
    int depth;
    bit register_ready;
    bit ready_at_reset;
  } lane_t;

  localparam int LANES = 10;
  localparam int MIN_TRANSFERS = 1000;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam lane_t LANE[LANES] = '{
      '{head: 1'b0, depth: 1, register_ready: 1'b0, ready_at_reset: 1'b0},
      '{head: 1'b0, depth: 2, register_ready: 1'b0, ready_at_reset: 1'b0},
      '{head: 1'b0, depth: 3, register_ready: 1'b0, ready_at_reset: 1'b0},
      '{head: 1'b0, depth: 8, register_ready: 1'b0, ready_at_reset: 1'b0},
      '{head: 1'b0, depth: 2, register_ready: 1'b1, ready_at_reset: 1'b0},
      '{head: 1'b0, depth: 4, register_ready: 1'b1, ready_at_reset: 1'b1},
      '{head: 1'b1, depth: 1, register_ready: 1'b0, ready_at_reset: 1'b0},
      '{head: 1'b1, depth: 2, register_ready: 1'b0, ready_at_reset: 1'b0},
      '{head: 1'b1, depth: 6, register_ready: 1'b0, ready_at_reset: 1'b0},
      '{head: 1'b1, depth: 9, register_ready: 1'b0, ready_at_reset: 1'b0}
  };
  // verilog_format: on

  logic clk;
  logic rst_n;
  int   errors   [LANES];
  int   transfers[LANES];

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    tb_fifo_lane #(
        .HEAD          (LANE[i].head),
        .DEPTH         (LANE[i].depth),
        .REGISTER_READY(LANE[i].register_ready),
        .READY_AT_RESET(LANE[i].ready_at_reset)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .errors   (errors[i]),
        .transfers(transfers[i])
    );
  end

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
    for (int i = 0; i < LANES; i++) begin
      total_errors += errors[i];
      if (transfers[i] < MIN_TRANSFERS) $error("lane %0d moved only %0d words", i, transfers[i]);
    end
    $display("tb_fifo: %0d errors, transfers %p", total_errors, transfers);
    if (total_errors != 0) $error("tb_fifo failed");
    else $display("tb_fifo passed");
    $finish;
  end

endmodule
