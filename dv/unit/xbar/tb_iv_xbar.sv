// -----------------------------------------------------------------------------
// tb_iv_xbar.sv : random self-checking testbench for iv_xbar
// -----------------------------------------------------------------------------

module tb_iv_xbar;
  import iv_pkg::*;

  parameter int NUM_PORTS = 4;
  parameter int NUM_BANKS = 2;
  parameter int CYCLES = 20000;

  localparam int NUM_SRCS = NUM_PORTS + 1;
  localparam int IO_INDEX = NUM_PORTS;
  localparam int IO_MSGS = 8;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int DRAIN_CYCLES = 2000;

  typedef struct {
    iv_req_beat_t beat[2];
    logic         two;
    int           offer_cycle;
  } req_msg_t;

  typedef struct {
    iv_rsp_beat_t beat[2];
    logic         two;
  } rsp_msg_t;

  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    iv_snoop_e              kind;
  } snp_expect_t;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle;
  int   errors;
  logic traffic_on;

  always #5 clk = !clk;

  iv_port_xbar_if #(.NUM_BANKS(NUM_BANKS)) src[NUM_SRCS] ();
  iv_bank_xbar_if bank[NUM_BANKS] ();

  iv_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS),
      .IO_MSGS  (IO_MSGS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .src  (src),
      .bank (bank)
  );

  // ===========================================================================
  // Flat copies of the interfaces for the bench's loops
  // ===========================================================================
  logic             [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_valid;
  iv_req_beat_t     [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_beat;
  logic             [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_ready;
  logic             [ NUM_SRCS-1:0]                req_enq;
  logic             [ NUM_SRCS-1:0][   BANK_W-1:0] req_enq_bank;
  logic             [ NUM_SRCS-1:0]                rsp_valid;
  iv_rsp_beat_t     [ NUM_SRCS-1:0]                rsp_beat;
  logic             [ NUM_SRCS-1:0]                rsp_ready;
  logic             [ NUM_SRCS-1:0][NUM_BANKS-1:0] delivered;
  logic             [ NUM_SRCS-1:0]                snp_valid;
  iv_snp_msg_t      [ NUM_SRCS-1:0]                snp;
  logic             [ NUM_SRCS-1:0]                snp_ready;
  logic             [ NUM_SRCS-1:0]                snpr_valid;
  iv_snp_rsp_beat_t [ NUM_SRCS-1:0]                snpr_beat;
  logic             [ NUM_SRCS-1:0]                snpr_ready;

  logic             [NUM_BANKS-1:0]                bank_req_valid;
  iv_req_beat_t     [NUM_BANKS-1:0]                bank_req_beat;
  logic             [NUM_BANKS-1:0]                bank_req_ready;
  logic             [NUM_BANKS-1:0]                bank_rsp_valid;
  iv_rsp_beat_t     [NUM_BANKS-1:0]                bank_rsp_beat;
  logic             [NUM_BANKS-1:0]                bank_rsp_ready;
  logic             [NUM_BANKS-1:0][MAX_PORTS-1:0] bank_delivered;
  logic             [NUM_BANKS-1:0]                bank_snp_valid;
  iv_snp_req_t      [NUM_BANKS-1:0]                bank_snp_req;
  logic             [NUM_BANKS-1:0]                bank_snp_ready;
  logic             [NUM_BANKS-1:0]                bank_snpr_valid;
  iv_snp_rsp_beat_t [NUM_BANKS-1:0]                bank_snpr_beat;
  logic             [NUM_BANKS-1:0]                bank_snpr_ready;

  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_src
    assign src[s].req_valid    = req_valid[s];
    assign src[s].req_beat     = req_beat[s];
    assign req_ready[s]        = src[s].req_ready;
    assign src[s].req_enq      = req_enq[s];
    assign src[s].req_enq_bank = req_enq_bank[s];
    assign rsp_valid[s]        = src[s].rsp_valid;
    assign rsp_beat[s]         = src[s].rsp_beat;
    assign src[s].rsp_ready    = rsp_ready[s];
    assign src[s].delivered    = delivered[s];
    assign snp_valid[s]        = src[s].snp_valid;
    assign snp[s]              = src[s].snp;
    assign src[s].snp_ready    = snp_ready[s];
    assign src[s].snpr_valid   = snpr_valid[s];
    assign src[s].snpr_beat    = snpr_beat[s];
    assign snpr_ready[s]       = src[s].snpr_ready;
    // the hash order paths are exercised at the top level
    assign src[s].clear        = '0;
    assign src[s].read_banks   = '0;
    assign src[s].busy_groups  = '0;
    assign src[s].pin_banks    = '0;
    assign src[s].update_banks = '0;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_req_valid[b]  = bank[b].req_valid;
    assign bank_req_beat[b]   = bank[b].req_beat;
    assign bank[b].req_ready  = bank_req_ready[b];
    assign bank[b].rsp_valid  = bank_rsp_valid[b];
    assign bank[b].rsp_beat   = bank_rsp_beat[b];
    assign bank_rsp_ready[b]  = bank[b].rsp_ready;
    assign bank_delivered[b]  = bank[b].delivered;
    assign bank[b].snp_valid  = bank_snp_valid[b];
    assign bank[b].snp_req    = bank_snp_req[b];
    assign bank_snp_ready[b]  = bank[b].snp_ready;
    assign bank_snpr_valid[b] = bank[b].snpr_valid;
    assign bank_snpr_beat[b]  = bank[b].snpr_beat;
    assign bank[b].snpr_ready = bank_snpr_ready[b];
    assign bank[b].settle_valid = 1'b0;
    assign bank[b].settle_port  = '0;
    assign bank[b].settle_id    = '0;
    assign bank[b].done_valid   = 1'b0;
    assign bank[b].done_port    = '0;
    assign bank[b].done_id      = '0;
    assign bank[b].owners       = '0;
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [SRC_W-1:0] src_id(int index);
    return (index == IO_INDEX) ? SRC_IO : SRC_W'(index);
  endfunction

  function automatic int dst_index(logic [SRC_W-1:0] id);
    return (id == SRC_IO) ? IO_INDEX : int'(id);
  endfunction

  function automatic logic [BEAT_W-1:0] random_data();
    logic [BEAT_W-1:0] data;
    for (int w = 0; w < BEAT_W / 32; w++) data[w*32+:32] = $urandom;
    return data;
  endfunction

  function automatic logic chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ===========================================================================
  // Bench state
  // ===========================================================================
  // Knobs are drawn per run so one seed sweeps load and backpressure.
  int req_rate, bank_ready_rate, rsp_rate, port_ready_rate, snp_rate, snpr_rate;

  req_msg_t                      req_queue        [ NUM_SRCS] [NUM_BANKS] [$];
  int                            req_beat_idx     [ NUM_SRCS] [NUM_BANKS];
  int                            credits_used     [ NUM_SRCS];
  int                            io_msgs          [NUM_BANKS];
  logic             [  ID_W-1:0] next_id          [ NUM_SRCS];
  req_msg_t                      req_expect       [NUM_BANKS] [        $];
  int                            bank_beat_idx    [NUM_BANKS];

  rsp_msg_t                      rsp_current      [NUM_BANKS];
  logic                          rsp_active       [NUM_BANKS];
  int                            rsp_beat_idx     [NUM_BANKS];
  iv_rsp_beat_t                  rsp_expect       [ NUM_SRCS] [NUM_BANKS] [$];
  logic                          rsp_in_message   [ NUM_SRCS];
  logic             [BANK_W-1:0] rsp_message_bank [ NUM_SRCS];

  snp_expect_t                   snp_expect       [NUM_PORTS] [NUM_BANKS] [$];
  iv_snp_rsp_beat_t              snpr_current     [NUM_PORTS] [        2];
  logic                          snpr_active      [NUM_PORTS];
  int                            snpr_beat_idx    [NUM_PORTS];
  logic                          snpr_two         [NUM_PORTS];
  iv_snp_rsp_beat_t              snpr_expect      [NUM_BANKS] [NUM_PORTS] [$];
  logic                          snpr_in_message  [NUM_BANKS];
  logic             [PORT_W-1:0] snpr_message_port[NUM_BANKS];

  int count_req, count_rsp, count_snp, count_snpr, count_two;
  logic first_after_reset;

  // ===========================================================================
  // Stimulus and checks, one clocked process
  // ===========================================================================
  // A reset clears the requesters and banks along with the crossbar, as the
  // block's reset does.
  task automatic clear_state();
    for (int s = 0; s < NUM_SRCS; s++) begin
      credits_used[s]   = 0;
      rsp_in_message[s] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        req_queue[s][b].delete();
        req_beat_idx[s][b] = 0;
        rsp_expect[s][b].delete();
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      io_msgs[b]         = 0;
      bank_beat_idx[b]   = 0;
      rsp_active[b]      = 1'b0;
      rsp_beat_idx[b]    = 0;
      snpr_in_message[b] = 1'b0;
      req_expect[b].delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        snp_expect[p][b].delete();
        snpr_expect[b][p].delete();
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      snpr_active[p]   = 1'b0;
      snpr_beat_idx[p] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_state();
      first_after_reset = 1'b1;
      req_valid       <= '0;
      req_beat        <= '0;
      req_enq         <= '0;
      req_enq_bank    <= '0;
      rsp_ready       <= '0;
      delivered       <= '0;
      snp_ready       <= '0;
      snpr_valid      <= '0;
      snpr_beat       <= '0;
      bank_req_ready  <= '0;
      bank_rsp_valid  <= '0;
      bank_rsp_beat   <= '0;
      bank_snp_valid  <= '0;
      bank_snp_req    <= '0;
      bank_snpr_ready <= '0;
    end else begin
      logic drain;
      drain = !traffic_on;

      // -----------------------------------------------------------------------
      // Observe the cycle that ends at this edge
      // -----------------------------------------------------------------------
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (bank_delivered[b][p] !== delivered[p][b])
            fail($sformatf("delivered[%0d] at bank %0d", p, b));
        end
        for (int p = NUM_PORTS; p < MAX_PORTS; p++) begin
          if (bank_delivered[b][p] !== 1'b0)
            fail($sformatf("unused delivered[%0d] at bank %0d", p, b));
        end
      end

      // requests taken from the requesters
      for (int s = 0; s < NUM_SRCS; s++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (req_valid[s][b] && req_ready[s][b]) begin
            credits_used[s]--;
            if (req_queue[s][b][0].two && req_beat_idx[s][b] == 0) begin
              req_beat_idx[s][b] = 1;
            end else begin
              void'(req_queue[s][b].pop_front());
              req_beat_idx[s][b] = 0;
              if (s == IO_INDEX) io_msgs[b]--;
            end
          end
        end
      end

      // requests reaching the banks, in enqueue order
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_req_valid[b] && bank_req_ready[b]) begin
          if (req_expect[b].size() == 0) begin
            fail($sformatf("bank %0d got a request nobody enqueued", b));
          end else begin
            if (bank_req_beat[b] !== req_expect[b][0].beat[bank_beat_idx[b]])
              fail($sformatf(
                   "bank %0d got src %0d id %0d beat %0d, expected src %0d id %0d beat %0d",
                   b,
                   bank_req_beat[b].src,
                   bank_req_beat[b].id,
                   bank_req_beat[b].beat,
                   req_expect[b][0].beat[0].src,
                   req_expect[b][0].beat[0].id,
                   bank_beat_idx[b]
                   ));
            if (req_expect[b][0].two && bank_beat_idx[b] == 0) begin
              bank_beat_idx[b] = 1;
            end else begin
              void'(req_expect[b].pop_front());
              bank_beat_idx[b] = 0;
              count_req++;
            end
          end
        end
      end

      // responses leaving the banks
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_rsp_valid[b] && bank_rsp_ready[b]) begin
          rsp_expect[dst_index(bank_rsp_beat[b].dst)][b].push_back(bank_rsp_beat[b]);
          if (rsp_beat_idx[b] == 0 && rsp_current[b].two) begin
            rsp_beat_idx[b] = 1;
          end else begin
            rsp_active[b]   = 1'b0;
            rsp_beat_idx[b] = 0;
          end
        end
      end

      // responses reaching the requesters
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (rsp_valid[s] && rsp_ready[s]) begin
          int b;
          b = int'(rsp_beat[s].bank);
          if (dst_index(rsp_beat[s].dst) != s)
            fail($sformatf("response for %0d reached %0d", rsp_beat[s].dst, s));
          if (rsp_in_message[s] && rsp_message_bank[s] != rsp_beat[s].bank)
            fail($sformatf("response beats to %0d interleaved", s));
          if (b >= NUM_BANKS || rsp_expect[s][b].size() == 0) begin
            fail($sformatf("unexpected response at %0d", s));
          end else begin
            if (rsp_beat[s] !== rsp_expect[s][b][0])
              fail($sformatf("response at %0d from bank %0d changed or reordered", s, b));
            void'(rsp_expect[s][b].pop_front());
          end
          rsp_in_message[s]   = !rsp_beat[s].last;
          rsp_message_bank[s] = rsp_beat[s].bank;
          if (rsp_beat[s].last) count_rsp++;
        end
      end

      // snoops reaching the ports
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (snp_valid[p] && snp_ready[p]) begin
          int b;
          b = int'(snp[p].bank);
          if (b >= NUM_BANKS || snp_expect[p][b].size() == 0) begin
            fail($sformatf("port %0d got a snoop it was not a target of", p));
          end else begin
            if (snp[p].line !== snp_expect[p][b][0].line || snp[p].kind !== snp_expect[p][b][0].kind)
              fail($sformatf("port %0d got the wrong snoop from bank %0d", p, b));
            void'(snp_expect[p][b].pop_front());
            count_snp++;
          end
        end
      end
      if (snp_valid[IO_INDEX]) fail("the host port got a snoop");

      // snoop requests completing at the banks
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_snp_valid[b] && bank_snp_ready[b]) bank_snp_valid[b] <= 1'b0;
      end

      // snoop answers leaving the ports
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (snpr_valid[p] && snpr_ready[p]) begin
          snpr_expect[int'(snpr_beat[p].line[BANK_BITS-1:0])][p].push_back(snpr_beat[p]);
          if (snpr_two[p] && snpr_beat_idx[p] == 0) begin
            snpr_beat_idx[p] = 1;
          end else begin
            snpr_active[p]   = 1'b0;
            snpr_beat_idx[p] = 0;
          end
        end
      end

      // snoop answers reaching the banks
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_snpr_valid[b] && bank_snpr_ready[b]) begin
          int p;
          p = int'(bank_snpr_beat[b].port);
          if (bank_snpr_beat[b].line[BANK_BITS-1:0] != BANK_BITS'(b))
            fail($sformatf("answer for another bank at %0d", b));
          if (snpr_in_message[b] && snpr_message_port[b] != bank_snpr_beat[b].port)
            fail($sformatf("answer beats to bank %0d interleaved", b));
          if (p >= NUM_PORTS || snpr_expect[b][p].size() == 0) begin
            fail($sformatf("unexpected answer at bank %0d", b));
          end else begin
            if (bank_snpr_beat[b] !== snpr_expect[b][p][0])
              fail($sformatf("answer at bank %0d from port %0d changed", b, p));
            void'(snpr_expect[b][p].pop_front());
          end
          snpr_in_message[b]   = !bank_snpr_beat[b].last;
          snpr_message_port[b] = bank_snpr_beat[b].port;
          if (bank_snpr_beat[b].last) count_snpr++;
        end
      end

      // -----------------------------------------------------------------------
      // Drive the next cycle
      // -----------------------------------------------------------------------
      // new requests, lowest requester first within the cycle
      for (int s = 0; s < NUM_SRCS; s++) begin
        logic enq;
        enq = 1'b0;
        if (!drain && (first_after_reset || chance(req_rate))) begin
          int       b;
          logic     two;
          int       need;
          req_msg_t msg;
          b    = $urandom % NUM_BANKS;
          two  = chance(25);
          need = two ? 2 : 1;
          if ((s != IO_INDEX && credits_used[s] + need <= REQ_CREDITS) ||
              (s == IO_INDEX && io_msgs[b] < IO_MSGS)) begin
            for (int k = 0; k < 2; k++) begin
              msg.beat[k] = '0;
              msg.beat[k].src = src_id(s);
              msg.beat[k].id = next_id[s];
              msg.beat[k].opcode = two ? ((s == IO_INDEX) ? OP_IO_WRITE : OP_WRITE_BACK) :
                                   ((s == IO_INDEX) ? OP_IO_READ : OP_PROBE);
              msg.beat[k].line = {$urandom, $urandom};
              msg.beat[k].line[BANK_BITS-1:0] = BANK_BITS'(b);
              msg.beat[k].beat = k[0];
              msg.beat[k].last = !two || k == 1;
              msg.beat[k].data = random_data();
            end
            msg.two         = two;
            msg.offer_cycle = cycle + 1 + ($urandom % 2);
            next_id[s]++;
            credits_used[s] += need;
            if (s == IO_INDEX) io_msgs[b]++;
            req_queue[s][b].push_back(msg);
            req_expect[b].push_back(msg);
            if (two) count_two++;
            enq = 1'b1;
            req_enq_bank[s] <= BANK_W'(b);
          end
        end
        req_enq[s] <= enq;
      end

      // oldest message per bank, once its offer lag has passed
      for (int s = 0; s < NUM_SRCS; s++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (req_queue[s][b].size() != 0 && req_queue[s][b][0].offer_cycle <= cycle + 1) begin
            req_valid[s][b] <= 1'b1;
            req_beat[s][b]  <= req_queue[s][b][0].beat[req_beat_idx[s][b]];
          end else begin
            req_valid[s][b] <= 1'b0;
          end
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_req_ready[b]  <= drain || chance(bank_ready_rate);
        bank_snpr_ready[b] <= drain || chance(bank_ready_rate);
      end

      // bank responses
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!rsp_active[b] && !drain && chance(rsp_rate)) begin
          int d;
          d = $urandom % NUM_SRCS;
          rsp_current[b].two = chance(40);
          for (int k = 0; k < 2; k++) begin
            rsp_current[b].beat[k]        = '0;
            rsp_current[b].beat[k].dst    = src_id(d);
            rsp_current[b].beat[k].bank   = BANK_W'(b);
            rsp_current[b].beat[k].id     = ID_W'($urandom);
            rsp_current[b].beat[k].result = RES_OK;
            rsp_current[b].beat[k].beat   = k[0];
            rsp_current[b].beat[k].last   = !rsp_current[b].two || k == 1;
            rsp_current[b].beat[k].data   = random_data();
          end
          rsp_current[b].beat[1].id = rsp_current[b].beat[0].id;
          rsp_active[b] = 1'b1;
          rsp_beat_idx[b] = 0;
        end
        bank_rsp_valid[b] <= rsp_active[b];
        bank_rsp_beat[b]  <= rsp_current[b].beat[rsp_beat_idx[b]];
      end

      for (int s = 0; s < NUM_SRCS; s++) rsp_ready[s] <= drain || chance(port_ready_rate);
      first_after_reset = 1'b0;

      // delivery notices
      for (int s = 0; s < NUM_SRCS; s++) begin
        for (int b = 0; b < NUM_BANKS; b++) delivered[s][b] <= chance(10);
      end

      // snoop multicasts, held until the crossbar completes them
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!(bank_snp_valid[b] && !bank_snp_ready[b]) && !drain && chance(snp_rate)) begin
          iv_snp_req_t request;
          request                     = '0;
          request.line                = {$urandom, $urandom};
          request.line[BANK_BITS-1:0] = BANK_BITS'(b);
          request.kind                = iv_snoop_e'($urandom % 2);
          request.targets             = MAX_PORTS'($urandom) & MAX_PORTS'((33'd1 << NUM_PORTS) - 1);
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (request.targets[p])
              snp_expect[p][b].push_back('{line: request.line, kind: request.kind});
          end
          bank_snp_valid[b] <= 1'b1;
          bank_snp_req[b]   <= request;
        end
      end

      for (int s = 0; s < NUM_SRCS; s++) snp_ready[s] <= drain || chance(port_ready_rate);

      // snoop answers from the engine ports
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!snpr_active[p] && !drain && chance(snpr_rate)) begin
          iv_mesi_e state;
          state = iv_mesi_e'($urandom % 4);
          snpr_two[p] = state == MESI_M;
          for (int k = 0; k < 2; k++) begin
            snpr_current[p][k]       = '0;
            snpr_current[p][k].port  = PORT_W'(p);
            snpr_current[p][k].line  = {$urandom, $urandom};
            snpr_current[p][k].state = state;
            snpr_current[p][k].beat  = k[0];
            snpr_current[p][k].last  = !snpr_two[p] || k == 1;
            snpr_current[p][k].data  = random_data();
          end
          snpr_current[p][1].line = snpr_current[p][0].line;
          snpr_active[p] = 1'b1;
          snpr_beat_idx[p] = 0;
        end
        snpr_valid[p] <= snpr_active[p];
        snpr_beat[p]  <= snpr_current[p][snpr_beat_idx[p]];
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle           = 0;
    errors          = 0;
    req_rate        = 10 + $urandom % 60;
    bank_ready_rate = 20 + $urandom % 80;
    rsp_rate        = 10 + $urandom % 60;
    port_ready_rate = 20 + $urandom % 80;
    snp_rate        = 5 + $urandom % 30;
    snpr_rate       = 5 + $urandom % 30;
    for (int s = 0; s < NUM_SRCS; s++) begin
      credits_used[s] = 0;
      next_id[s]      = '0;
      for (int b = 0; b < NUM_BANKS; b++) req_beat_idx[s][b] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      io_msgs[b]       = 0;
      bank_beat_idx[b] = 0;
      rsp_active[b]    = 1'b0;
      rsp_beat_idx[b]  = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      snpr_active[p]   = 1'b0;
      snpr_beat_idx[p] = 0;
    end
    count_req  = 0;
    count_rsp  = 0;
    count_snp  = 0;
    count_snpr = 0;
    count_two  = 0;
    $display(
        "tb_iv_xbar: %0d ports, %0d banks, rates req %0d bank %0d rsp %0d port %0d snp %0d snpr %0d",
        NUM_PORTS, NUM_BANKS, req_rate, bank_ready_rate, rsp_rate, port_ready_rate, snp_rate,
        snpr_rate);

    traffic_on = 1'b1;
    rst_n      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);

    // reset in mid-traffic, then traffic again from the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    traffic_on = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    // everything sent must have arrived
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (req_expect[b].size() != 0)
        fail($sformatf("%0d requests never reached bank %0d", req_expect[b].size(), b));
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (rsp_expect[s][b].size() != 0)
          fail($sformatf("responses from bank %0d never reached %0d", b, s));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (snp_expect[p][b].size() != 0)
          fail($sformatf("snoops from bank %0d never reached port %0d", b, p));
        if (snpr_expect[b][p].size() != 0)
          fail($sformatf("answers from port %0d never reached bank %0d", p, b));
      end
      if (bank_snp_valid[b]) fail($sformatf("snoop of bank %0d never completed", b));
    end
    if (count_req == 0 || count_two == 0 || count_rsp == 0 || count_snp == 0 || count_snpr == 0)
      fail("a channel carried no traffic");

    $display("tb_iv_xbar: %0d requests (%0d two-beat), %0d responses, %0d snoops, %0d answers",
             count_req, count_two, count_rsp, count_snp, count_snpr);
    if (errors == 0) $display("tb_iv_xbar: 1 passed, 0 failed");
    else $display("tb_iv_xbar: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
