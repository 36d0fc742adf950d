// -----------------------------------------------------------------------------
// tb_err_queue.sv : error queue bench, every event counted
// -----------------------------------------------------------------------------

module tb_err_queue;
  import iv_pkg::*;

  localparam int SOURCES = 5;
  localparam int DEPTH = 2;
  localparam int CODES = 19;
  localparam logic [ERR_UNIT_W-1:0] UNIT = 5'd26;
  localparam int ROUNDS = 60;

  logic                         clk;
  logic                         rst_n;
  logic          [SOURCES-1:0]  event_valid;
  iv_err_event_t [SOURCES-1:0]  event_in;
  logic                         err_valid;
  iv_err_event_t                err_event;
  logic          [SOURCES-1:0]  dropped;

  iv_err_event_t                queued        [SOURCES][$];
  int                           raised        [CODES+1];
  int                           counted       [CODES+1];
  int                           lost          [CODES+1];
  int                           count_only    [CODES+1];
  int                           sequence_num  [SOURCES];
  int                           errors;
  int                           total_lost;
  bit                           busy;

  iv_err_queue #(
      .SOURCES(SOURCES),
      .DEPTH  (DEPTH),
      .UNIT   (UNIT)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(event_valid),
      .event_in   (event_in),
      .err_valid  (err_valid),
      .err_event  (err_event),
      .dropped    (dropped)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Each source raises codes of its own pair, so a code can meet several
  // full queues at once only through the shared pair of sources 3 and 4.
  function automatic iv_err_code_e code_of(int source);
    int base;
    base = (source >= 3) ? 14 : 8 + 2 * source;
    return iv_err_code_e'(base + $urandom_range(0, 1));
  endfunction

  always @(negedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      event_valid[s] = rst_n && busy && ($urandom_range(0, 99) < 70);
      event_in[s] = '0;
      event_in[s].unit = UNIT;
      event_in[s].code = code_of(s);
      event_in[s].addr = ADDR_W'($urandom);
      event_in[s].info = ERR_INFO_W'({s[3:0], sequence_num[s][11:0]});
      event_in[s].count_only = 1'($urandom);
    end
  end

  // ===========================================================================
  // Model and checks
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (event_valid[s]) begin
          raised[event_in[s].code]++;
          sequence_num[s]++;
          if (dropped[s]) begin
            lost[event_in[s].code]++;
          end else begin
            queued[s].push_back(event_in[s]);
            queued[s][$].count_only = 1'b0;
          end
        end
      end
      if (err_valid) begin
        counted[err_event.code]++;
        if (err_event.count_only) begin
          count_only[err_event.code]++;
          if (err_event.unit != UNIT || err_event.addr != '0) begin
            $error("count-only event of code %0d with unit %0d address %h", err_event.code,
                   err_event.unit, err_event.addr);
            errors++;
          end
        end else begin
          int source;
          source = int'(err_event.info[15:12]);
          if (source >= SOURCES || queued[source].size() == 0) begin
            $error("event %p matches no queued event", err_event);
            errors++;
          end else if (err_event !== queued[source][0]) begin
            $error("source %0d: event %p, expected %p", source, err_event, queued[source][0]);
            errors++;
            void'(queued[source].pop_front());
          end else begin
            void'(queued[source].pop_front());
          end
        end
      end
    end
  end

  // ===========================================================================
  // Bursts, each followed by a drain
  // ===========================================================================
  initial begin
    errors = 0;
    busy   = 1'b0;
    rst_n  = 1'b0;
    for (int s = 0; s < SOURCES; s++) sequence_num[s] = 0;
    for (int n = 0; n <= CODES; n++) begin
      raised[n]     = 0;
      counted[n]    = 0;
      lost[n]       = 0;
      count_only[n] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int round = 0; round < ROUNDS; round++) begin
      busy <= 1'b1;
      repeat ($urandom_range(5, 60)) @(posedge clk);
      busy <= 1'b0;
      repeat (400) @(posedge clk);
    end
    total_lost = 0;
    for (int n = 1; n <= CODES; n++) begin
      total_lost += lost[n];
      if (counted[n] != raised[n] || count_only[n] != lost[n]) begin
        $error("code %0d: %0d raised, %0d counted, %0d dropped, %0d count-only", n, raised[n],
               counted[n], lost[n], count_only[n]);
        errors++;
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (queued[s].size() != 0) begin
        $error("source %0d: %0d events never left", s, queued[s].size());
        errors++;
      end
    end
    if (total_lost == 0) begin
      $error("no queue was ever full");
      errors++;
    end
    $display("tb_err_queue: %0d errors, %0d events dropped from queues", errors, total_lost);
    if (errors != 0) $error("tb_err_queue failed");
    else $display("tb_err_queue passed");
    $finish;
  end

endmodule
