// -----------------------------------------------------------------------------
// tb_ram.sv : RAM wrapper test, behavioural or macro tiling
// -----------------------------------------------------------------------------

module tb_ram_1p_lane #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output int   errors,
    output int   reads
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model         [int];
  logic              check_pending;
  logic [ WIDTH-1:0] check_value;

  iv_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word;
  endfunction

  // Addresses come from a few spread windows so that every macro row sees
  // traffic and reads mostly find written words.
  function automatic logic [ADDR_W-1:0] random_address();
    int window;
    window = $urandom_range(0, 7);
    return ADDR_W'((window * DEPTH) / 8 + $urandom_range(0, 15) % ((DEPTH + 7) / 8));
  endfunction

  initial begin
    errors        = 0;
    reads         = 0;
    en            = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    check_pending = 1'b0;
  end

  always @(negedge clk) begin
    en    = run && ($urandom_range(0, 3) != 0);
    we    = ($urandom_range(0, 1) == 0);
    addr  = random_address();
    wdata = random_word();
  end

  always @(posedge clk) begin
    if (check_pending && rdata !== check_value) begin
      $error("1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, check_value);
      errors++;
    end
    check_pending <= 1'b0;
    if (en && we) model[int'(addr)] = wdata;
    else if (en && model.exists(int'(addr))) begin
      check_pending <= 1'b1;
      check_value   <= model[int'(addr)];
      reads++;
    end
  end

endmodule

module tb_ram_1r1w_lane #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output int   errors,
    output int   reads
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  logic [ WIDTH-1:0] model         [int];
  logic              check_pending;
  logic [ WIDTH-1:0] check_value;

  iv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    int window;
    window = $urandom_range(0, 7);
    return ADDR_W'((window * DEPTH) / 8 + $urandom_range(0, 15) % ((DEPTH + 7) / 8));
  endfunction

  initial begin
    errors        = 0;
    reads         = 0;
    re            = 1'b0;
    we            = 1'b0;
    raddr         = '0;
    waddr         = '0;
    wdata         = '0;
    check_pending = 1'b0;
  end

  // A read of the word being written must return the old word, so reads
  // often hit the write address.
  always @(negedge clk) begin
    re    = run && ($urandom_range(0, 3) != 0);
    we    = run && ($urandom_range(0, 1) == 0);
    waddr = random_address();
    raddr = ($urandom_range(0, 3) == 0) ? waddr : random_address();
    wdata = random_word();
  end

  always @(posedge clk) begin
    if (check_pending && rdata !== check_value) begin
      $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, check_value);
      errors++;
    end
    check_pending <= 1'b0;
    if (re && model.exists(int'(raddr))) begin
      check_pending <= 1'b1;
      check_value   <= model[int'(raddr)];
      reads++;
    end
    if (we) model[int'(waddr)] = wdata;
  end

endmodule

module tb_ram;

  localparam int LANES = 8;

  logic clk;
  logic rst_n;
  logic run;
  int   errors[LANES];
  int   reads [LANES];

  // bank arrays at the default size, and one small array kept in flops
  tb_ram_1p_lane #(
      .WIDTH(288),
      .DEPTH(8192)
  ) u_data (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[0]),
      .reads (reads[0])
  );

  tb_ram_1p_lane #(
      .WIDTH(400),
      .DEPTH(256)
  ) u_tag (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[1]),
      .reads (reads[1])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(544),
      .DEPTH(256)
  ) u_state (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[2]),
      .reads (reads[2])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(512),
      .DEPTH(16)
  ) u_fill (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[3]),
      .reads (reads[3])
  );

  tb_ram_1p_lane #(
      .WIDTH(200),
      .DEPTH(32)
  ) u_layout_tag (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[4]),
      .reads (reads[4])
  );

  tb_ram_1r1w_lane #(
      .WIDTH(15),
      .DEPTH(16)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[5]),
      .reads (reads[5])
  );

  // depths that do not fill their index range, as the replay buffer and a
  // data array of twelve ways have
  tb_ram_1r1w_lane #(
      .WIDTH(300),
      .DEPTH(24)
  ) u_replay (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[6]),
      .reads (reads[6])
  );

  tb_ram_1p_lane #(
      .WIDTH(288),
      .DEPTH(384)
  ) u_twelve_ways (
      .clk   (clk),
      .rst_n (rst_n),
      .run   (run),
      .errors(errors[7]),
      .reads (reads[7])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int total;
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;
    repeat (5000) @(posedge clk);
    run <= 1'b0;
    repeat (2) @(posedge clk);
    total = 0;
    for (int i = 0; i < LANES; i++) begin
      total += errors[i];
      if (reads[i] < 500) begin
        $error("lane %0d checked only %0d reads", i, reads[i]);
        total++;
      end
    end
    $display("tb_ram: reads %0d %0d %0d %0d %0d %0d %0d %0d, %0d errors", reads[0], reads[1],
             reads[2], reads[3], reads[4], reads[5], reads[6], reads[7], total);
    if (total != 0) $error("tb_ram failed");
    else $display("tb_ram passed");
    $finish;
  end

endmodule
