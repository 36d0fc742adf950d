// -----------------------------------------------------------------------------
// tb_iv_bank.sv : self-checking bank testbench with L1 and memory models
// -----------------------------------------------------------------------------

module tb_iv_bank
  import iv_pkg::*;
#(
    parameter int NUM_PORTS  = 4,
    parameter int NUM_BANKS  = 2,
    parameter int NUM_WAYS   = 8,
    parameter int NUM_MSHRS  = 4,
    parameter int NUM_SETS   = 16,
    parameter int BANK_INDEX = 0
);

  // ===========================================================================
  // Test settings
  // ===========================================================================
  localparam int NUM_LINES = 48;  // lines under test, spread over few sets
  localparam int MAX_OUT = 4;  // outstanding requests per port
  localparam int TIMEOUT = 20000;
  // bank share of the read hit budget: input queue and B0 to B6
  localparam int HIT_LATENCY_MAX = 8;

  int cycles_stim;
  int error_count;
  int fill_error_pct;
  int prefetch_pct;

  // prefetch stimulus, driven at the end of the file
  logic                   pf_valid_q;
  logic [LINE_ADDR_W-1:0] pf_line_q;
  bit                     pf_read_open     [MAX_MSHRS];
  int                     count_pf_offered;
  int                     count_pf_taken;
  int                     count_pf_reads;
  int                     count_promotes;
  int pin_pct;
  int hot_sets;

  typedef logic [2*BEAT_W-1:0] line_data_t;

  // ===========================================================================
  // Clock, reset and the unit under test
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  iv_cfg_if cfg ();
  iv_bank_xbar_if xbar ();
  iv_bank_mem_if mem ();
  iv_err_if err ();
  iv_bump_if bump ();
  iv_maint_if maint ();

  logic init_done;

  iv_bank #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_BANKS (NUM_BANKS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_MSHRS (NUM_MSHRS),
      .NUM_SETS  (NUM_SETS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .cfg      (cfg),
      .xbar     (xbar),
      .mem      (mem),
      .bump     (bump),
      .maint    (maint),
      .err      (err)
  );

  iv_desc_t [NUM_TABLES-1:0] desc;
  assign cfg.desc        = desc;
  logic [MAX_PORTS-1:0][PIN_COUNT_W-1:0] quota;
  assign cfg.quota       = quota;
  assign cfg.pf_enable   = 1'b0;
  assign cfg.pf_distance = '0;
  logic [NUM_TABLES-1:0] ovf_reset;
  assign cfg.ovf_reset   = ovf_reset;
  assign cfg.req_class   = '0;

  logic [NUM_CLASSES-1:0][MAX_WAYS-1:0] part_mask;
  assign cfg.part_mask = part_mask;

  // sweeps from the directed tests; injection is armed by the RAS tests and
  // cleared on done, as the register unit does
  logic                   sweep_start_q;
  logic [            1:0] sweep_op_q;
  logic [LINE_ADDR_W-1:0] sweep_range_q[4];
  logic                   inject_arm_q;
  logic [            1:0] inject_target_q;
  logic                   inject_double_q;

  assign maint.sweep_start   = sweep_start_q;
  assign maint.sweep_op      = sweep_op_q;
  assign maint.range0_lo     = sweep_range_q[0];
  assign maint.range0_hi     = sweep_range_q[1];
  assign maint.range1_lo     = sweep_range_q[2];
  assign maint.range1_hi     = sweep_range_q[3];
  assign maint.inject_arm    = inject_arm_q;
  assign maint.inject_target = inject_target_q;
  assign maint.inject_double = inject_double_q;

  // no register access to the bump pointers
  assign bump.write_lo = 1'b0;
  assign bump.write_hi = 1'b0;
  assign bump.write_table = '0;
  assign bump.write_data = '0;
  assign bump.read_table = '0;

  // ===========================================================================
  // Lines under test
  // ===========================================================================
  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int BANK_BITS = $clog2(NUM_BANKS);

  logic       [LINE_ADDR_W-1:0] line_addr     [NUM_LINES];
  line_data_t                   ref_data      [NUM_LINES];  // coherent value
  logic                         ref_poison    [NUM_LINES];  // last fill of the line failed
  line_data_t                   backing       [NUM_LINES];  // memory contents
  logic                         backing_poison[NUM_LINES];
  bit                           fill_poison   [NUM_LINES];  // every fill of the line fails
  bit                           ref_lost      [NUM_LINES];  // value lost to a tag error

  function automatic int line_index(logic [LINE_ADDR_W-1:0] line);
    for (int i = 0; i < NUM_LINES; i++) if (line_addr[i] == line) return i;
    return -1;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < 2 * BEAT_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // ===========================================================================
  // L1 models
  // ===========================================================================
  iv_mesi_e     l1_state        [NUM_PORTS] [NUM_LINES];
  line_data_t   l1_data         [NUM_PORTS] [NUM_LINES];
  bit           l1_busy         [NUM_PORTS] [NUM_LINES];
  bit           wb_pending      [NUM_PORTS] [NUM_LINES];
  line_data_t   wb_copy         [NUM_PORTS] [NUM_LINES];

  bit           id_used         [NUM_PORTS] [  NUM_IDS];
  int           id_line         [NUM_PORTS] [  NUM_IDS];
  iv_opcode_e   id_op           [NUM_PORTS] [  NUM_IDS];
  int           id_start        [NUM_PORTS] [  NUM_IDS];
  int           id_accept       [NUM_PORTS] [  NUM_IDS];
  int           id_first        [NUM_PORTS] [  NUM_IDS];
  int           outstanding     [NUM_PORTS];
  iv_result_e   id_result       [NUM_PORTS] [  NUM_IDS];  // hash and atomic answers
  logic [95:0]  id_payload      [NUM_PORTS] [  NUM_IDS];
  logic [63:0]  id_new_word     [NUM_PORTS] [  NUM_IDS];  // an atomic's stored value
  int           id_offset       [NUM_PORTS] [  NUM_IDS];

  int           count_sent      [NUM_PORTS];
  int           count_done      [NUM_PORTS];
  int           count_error_rsp;
  int           max_latency;
  int           last_latency;
  bit           stim_on;
  int           hit_latency_min;
  int           now;

  iv_req_beat_t req_queue       [        $];

  // pin model, section Pins below
  int           pin_count       [NUM_LINES];
  int           engine_pins     [NUM_PORTS];
  int           unpin_open      [NUM_LINES];
  int           fetched         [NUM_LINES];
  int           entries_lost;
  bit           id_flag         [NUM_PORTS] [  NUM_IDS];
  int           id_pin_line     [NUM_PORTS] [  NUM_IDS];
  int           ref_hit_line;

  // snoops to each port, processed after a random delay
  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    iv_snoop_e              kind;
    int                     due;
  } snoop_t;

  snoop_t           snoop_queue [NUM_PORTS] [$];
  iv_snp_rsp_beat_t answer_queue[        $];

  function automatic void check(bit condition, string message);
    if (!condition) begin
      error_count++;
      $error("%0t: %s", $time, message);
    end
  endfunction

  // single writer or many readers on one line
  function automatic void check_exclusive(int lidx, string where);
    int writers;
    int readers;
    writers = 0;
    readers = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (l1_state[p][lidx] == MESI_E || l1_state[p][lidx] == MESI_M) writers++;
      else if (l1_state[p][lidx] == MESI_S) readers++;
    end
    check(writers <= 1 && !(writers == 1 && readers > 0), $sformatf(
          "%s: line %0d has %0d writers and %0d readers", where, lidx, writers, readers));
  endfunction

  function automatic int free_id(int port);
    for (int i = 0; i < NUM_IDS; i++) if (!id_used[port][i]) return i;
    return -1;
  endfunction

  // Build one request message and queue it for the crossbar.
  task automatic send(int port, int lidx, iv_opcode_e op, bit flag = 1'b0);
    iv_req_beat_t beat;
    int           id;
    id = free_id(port);
    id_used[port][id]  = 1'b1;
    id_line[port][id]  = lidx;
    id_op[port][id]    = op;
    id_start[port][id] = now;
    id_flag[port][id]  = flag;
    outstanding[port]++;
    count_sent[port]++;
    if (lidx >= 0) l1_busy[port][lidx] = 1'b1;
    if (op == OP_UNPIN) unpin_open[lidx]++;

    beat        = '0;
    beat.src    = SRC_W'(port);
    beat.id     = ID_W'(id);
    beat.opcode = op;
    beat.line   = (lidx >= 0) ? line_addr[lidx] : line_addr[0];
    beat.pin    = flag;
    beat.last   = 1'b1;
    if (op == OP_WRITE_BACK) begin
      beat.last = 1'b0;
      beat.data = wb_copy[port][lidx][BEAT_W-1:0];
      req_queue.push_back(beat);
      beat.beat = 1'b1;
      beat.last = 1'b1;
      beat.data = wb_copy[port][lidx][2*BEAT_W-1:BEAT_W];
    end
    req_queue.push_back(beat);
  endtask

  // Pick a line and an action for one port.
  task automatic engine_step(int port);
    int lidx;
    int roll;
    if (outstanding[port] >= MAX_OUT) return;
    if (($urandom % 100) >= 30) return;

    lidx = $urandom % NUM_LINES;
    if (l1_busy[port][lidx] || wb_pending[port][lidx]) return;
    if (hash_line(lidx)) begin
      hash_step(port, lidx);
      return;
    end
    roll = $urandom % 100;

    if (($urandom % 1000) < pin_pct * 10) begin
      send(port, lidx, (roll < 55) ? OP_PIN : OP_UNPIN);
      return;
    end

    unique case (l1_state[port][lidx])
      MESI_I:  send(port, lidx, (roll < 60) ? OP_READ_SHARED : OP_READ_UNIQUE, ($urandom % 8) == 0);
      MESI_S: begin
        if (roll < 35) send(port, lidx, OP_UPGRADE);
        else if (roll < 65) begin
          l1_state[port][lidx] = MESI_I;
          send(port, lidx, OP_EVICT);
        end else if (roll < 75) l1_state[port][lidx] = MESI_I;
      end
      MESI_E: begin
        if (roll < 40) begin
          l1_state[port][lidx] = MESI_M;
          l1_data[port][lidx]  = random_line();
          ref_data[lidx]       = l1_data[port][lidx];
          ref_poison[lidx]     = 1'b0;
        end else if (roll < 70) begin
          l1_state[port][lidx] = MESI_I;
          send(port, lidx, OP_EVICT);
        end else if (roll < 80) l1_state[port][lidx] = MESI_I;
      end
      MESI_M: begin
        if (roll < 40) begin
          l1_data[port][lidx] = random_line();
          ref_data[lidx]      = l1_data[port][lidx];
        end else if (roll < 80) begin
          wb_copy[port][lidx]    = l1_data[port][lidx];
          wb_pending[port][lidx] = 1'b1;
          l1_state[port][lidx]   = MESI_I;
          send(port, lidx, OP_WRITE_BACK);
        end
      end
      default: ;
    endcase
  endtask

  // Apply one snoop and queue its answer.
  task automatic answer_snoop(int port, snoop_t snoop);
    int               lidx;
    iv_snp_rsp_beat_t beat;
    iv_mesi_e         held;
    line_data_t       data;
    lidx = line_index(snoop.line);
    check(lidx >= 0, "snoop to an unknown line");
    if (lidx < 0) return;

    if (wb_pending[port][lidx]) begin
      // the write-back buffer answers with the line until the acknowledge
      held = MESI_M;
      data = wb_copy[port][lidx];
    end else begin
      held = l1_state[port][lidx];
      data = l1_data[port][lidx];
      if (snoop.kind == SNP_INVALIDATE) l1_state[port][lidx] = MESI_I;
      else if (held != MESI_I) l1_state[port][lidx] = MESI_S;
    end

    beat       = '0;
    beat.port  = PORT_W'(port);
    beat.line  = snoop.line;
    beat.state = held;
    beat.last  = (held != MESI_M);
    if (held == MESI_M) begin
      beat.data = data[BEAT_W-1:0];
      answer_queue.push_back(beat);
      beat.beat = 1'b1;
      beat.last = 1'b1;
      beat.data = data[2*BEAT_W-1:BEAT_W];
    end
    answer_queue.push_back(beat);
  endtask

  // ===========================================================================
  // Crossbar model
  // ===========================================================================
  iv_rsp_beat_t                 rsp_first;
  bit                           rsp_have_first;
  logic         [MAX_PORTS-1:0] delivered_q;
  int                           rsp_ready_pct;

  assign xbar.delivered = delivered_q;
  assign xbar.snp_ready = 1'b1;
  // Every hash operation is clear to take effect. The order between the
  // banks is the ports' and is exercised at the top level.
  assign xbar.clear     = '1;

  // Queue heads are driven on the falling edge, so the bench and the bank
  // see the same values at the rising edge.
  always @(negedge clk) begin
    xbar.req_valid  = (req_queue.size() != 0);
    xbar.req_beat   = (req_queue.size() != 0) ? req_queue[0] : '0;
    xbar.snpr_valid = (answer_queue.size() != 0);
    xbar.snpr_beat  = (answer_queue.size() != 0) ? answer_queue[0] : '0;
  end

  logic rsp_ready_q;
  assign xbar.rsp_ready = rsp_ready_q;

  task automatic finish_response(iv_rsp_beat_t first, iv_rsp_beat_t last, int beats);
    int         port;
    int         id;
    int         lidx;
    iv_opcode_e op;
    line_data_t data;
    if (last.dst == SRC_IO) begin
      finish_host(first, last, beats);
      return;
    end
    port = int'(last.dst);
    id   = int'(last.id);
    check(port < NUM_PORTS && id_used[port][id], $sformatf(
          "response to port %0d id %0d with no request", port, id));
    if (!(port < NUM_PORTS && id_used[port][id])) return;
    lidx = id_line[port][id];
    op   = id_op[port][id];
    data = {last.data, first.data};
    check(last.opcode == op, $sformatf("port %0d id %0d opcode mismatch", port, id));
    check(last.bank == BANK_W'(BANK_INDEX), "response from the wrong bank");
    if (now - id_start[port][id] > max_latency) max_latency = now - id_start[port][id];
    last_latency = id_first[port][id] - id_accept[port][id];

    if (op == OP_PIN || op == OP_UNPIN) begin
      check_pin_answer(port, lidx, op, beats, last);
      if (last.result != RES_OK) count_error_rsp++;
      l1_busy[port][lidx] = 1'b0;
    end else if (op == OP_PROBE || op == OP_ATOMIC || op == OP_INSERT || op == OP_UPSERT_ADD ||
                 op == OP_DELETE) begin
      check(beats == 1 && last.last, $sformatf("port %0d id %0d: %0d beats", port, id, beats));
      check(last.result == id_result[port][id], $sformatf(
            "port %0d id %0d op %0d line %0d: result %0d, expected %0d", port, id, op, lidx,
            last.result, id_result[port][id]));
      check(last.data == BEAT_W'(id_payload[port][id]), $sformatf(
            "port %0d id %0d op %0d line %0d: data %h, expected %h", port, id, op, lidx,
            last.data[95:0], id_payload[port][id]));
      check(last.state == MESI_I && last.poison == '0, "hash or atomic answer with a state");
      check_probe_pin(port, id, op, last);
      if (op == OP_INSERT || op == OP_UPSERT_ADD || op == OP_DELETE) begin
        if (id_added[port][id] >= 0) begin
          ref_data[id_added[port][id]]   = id_added_image[port][id];
          ref_poison[id_added[port][id]] = 1'b0;
          atomic_pending[id_added[port][id]]--;
        end
        if (id_changed[port][id] >= 0) begin
          ref_data[id_changed[port][id]] = id_image[port][id];
          atomic_pending[id_changed[port][id]]--;
          for (int q = 0; q < NUM_PORTS; q++) begin
            check(l1_state[q][id_changed[port][id]] == MESI_I, $sformatf(
                  "bucket %0d rewritten with a copy at port %0d", id_changed[port][id], q));
          end
        end
      end
      if (op == OP_ATOMIC) begin
        // a fill in flight resets the line's reference, so the stored word
        // lands in it only at the answer
        if (id_result[port][id] == RES_OK) begin
          ref_data[lidx][id_offset[port][id]*8+:64] = id_new_word[port][id];
        end
        atomic_pending[lidx]--;
        for (int q = 0; q < NUM_PORTS; q++) begin
          check(l1_state[q][lidx] == MESI_I && !wb_pending[q][lidx], $sformatf(
                "atomic on line %0d left a copy at port %0d", lidx, q));
        end
      end
      l1_busy[port][lidx] = 1'b0;
    end else begin
      check(last.result == RES_OK, $sformatf("port %0d line %0d result %0d", port, lidx, last.result
            ));
      unique case (op)
        OP_READ_SHARED, OP_READ_UNIQUE: begin
          check(beats == 2, "read answered without data");
          check(
              op == OP_READ_SHARED ? (last.state == MESI_S || last.state == MESI_E) :
                last.state == MESI_E,
              $sformatf("read of line %0d granted %0d", lidx, last.state));
          if (host_mixed(lidx)) begin
            check_mixed_read(port, lidx, first, last);
          end else if (word_poison[lidx] != '0) begin
            check({last.poison, first.poison} == word_poison[lidx], $sformatf(
                  "line %0d read with poison %b, expected %b", lidx, {last.poison, first.poison},
                  word_poison[lidx]));
            for (int w = 0; w < 2 * WORDS_PER_BEAT; w++) begin
              if (!word_poison[lidx][w]) begin
                check(data[w*64+:64] == ref_data[lidx][w*64+:64], $sformatf(
                      "line %0d word %0d read stale data next to a poisoned word", lidx, w));
              end
            end
          end else if (ref_poison[lidx]) begin
            check(first.poison != '0 && last.poison != '0, "poisoned line read clean");
          end else begin
            check(first.poison == '0 && last.poison == '0, "clean line read poisoned");
            check(data == ref_data[lidx], $sformatf("port %0d line %0d read stale data", port, lidx
                  ));
          end
          check_read_pin(port, id, lidx, op, last);
          l1_state[port][lidx] = last.state;
          l1_data[port][lidx]  = data;
        end
        OP_UPGRADE: begin
          check(last.state == MESI_E, "upgrade not granted E");
          if (beats == 2) begin
            if (!ref_poison[lidx]) check(data == ref_data[lidx], "upgrade read stale data");
            l1_data[port][lidx] = data;
          end else begin
            check(l1_state[port][lidx] == MESI_S, $sformatf(
                  "port %0d line %0d upgrade without data from state %0d",
                  port,
                  lidx,
                  l1_state[port][lidx]
                  ));
            check(l1_data[port][lidx] == ref_data[lidx] || ref_poison[lidx],
                  "upgrade kept a stale copy");
          end
          l1_state[port][lidx] = MESI_E;
        end
        OP_WRITE_BACK: begin
          check(beats == 1, "write-back ack has data");
          check(last.pin_status == PIN_STATUS_NONE, "write-back ack with a pin status");
          wb_pending[port][lidx] = 1'b0;
        end
        OP_EVICT: check(beats == 1, "evict ack has data");
        default:  check(1'b0, "unexpected opcode");
      endcase
      check_exclusive(lidx, "grant");
      l1_busy[port][lidx] = 1'b0;
    end
    id_used[port][id] = 1'b0;
    outstanding[port]--;
    count_done[port]++;
    // a port gives no delivery notice for a hash answer
    if (!(op inside {OP_PROBE, OP_INSERT, OP_UPSERT_ADD, OP_DELETE})) delivered_q[port] <= 1'b1;
  endtask

  // first cycle with init_done high after each reset
  int init_cycle;
  bit init_seen;

  always @(posedge clk) begin
    if (!rst_n) init_seen <= 1'b0;
    else if (init_done && !init_seen) begin
      init_seen  <= 1'b1;
      init_cycle <= now;
    end
  end

  // cycle watchdog: a hang anywhere ends the run as a failure
  localparam int WATCHDOG_CYCLES = 200000;

  always @(posedge clk) begin
    if (now == WATCHDOG_CYCLES) begin
      $error("tb_iv_bank: cycle watchdog fired at cycle %0d", now);
      $finish;
    end
  end

  always @(posedge clk) begin
    now <= now + 1;
    delivered_q <= '0;
    if (!rst_n) begin
      rsp_have_first <= 1'b0;
      rsp_ready_q    <= 1'b0;
    end else begin
      rsp_ready_q <= (($urandom % 100) < rsp_ready_pct);

      // requests
      if (xbar.req_valid && xbar.req_ready) begin
        if (xbar.req_beat.src < NUM_PORTS) begin
          id_accept[xbar.req_beat.src][xbar.req_beat.id] = now;
          id_first[xbar.req_beat.src][xbar.req_beat.id]  = -1;
        end
        void'(req_queue.pop_front());
      end
      if (xbar.rsp_valid && xbar.rsp_beat.dst < NUM_PORTS) begin
        if (id_first[xbar.rsp_beat.dst][xbar.rsp_beat.id] < 0) begin
          id_first[xbar.rsp_beat.dst][xbar.rsp_beat.id] = now;
        end
      end

      // responses
      if (xbar.rsp_valid && xbar.rsp_ready) begin
        if (!xbar.rsp_beat.last) begin
          check(!rsp_have_first, "response beats interleaved");
          rsp_first = xbar.rsp_beat;
          rsp_have_first <= 1'b1;
        end else if (rsp_have_first) begin
          check(rsp_first.dst == xbar.rsp_beat.dst && rsp_first.id == xbar.rsp_beat.id,
                "second beat belongs to another response");
          check(xbar.rsp_beat.beat == 1'b1, "second beat numbered 0");
          finish_response(rsp_first, xbar.rsp_beat, 2);
          rsp_have_first <= 1'b0;
        end else begin
          finish_response(xbar.rsp_beat, xbar.rsp_beat, 1);
        end
      end

      // snoops
      if (xbar.snp_valid && xbar.snp_ready) begin
        for (int p = 0; p < MAX_PORTS; p++) begin
          if (xbar.snp_req.targets[p]) begin
            snoop_t snoop;
            check(p < NUM_PORTS, "snoop to a missing port");
            snoop.line = xbar.snp_req.line;
            snoop.kind = xbar.snp_req.kind;
            snoop.due  = now + 1 + ($urandom % 12);
            if (p < NUM_PORTS) snoop_queue[p].push_back(snoop);
          end
        end
      end
      if (xbar.snpr_valid && xbar.snpr_ready) void'(answer_queue.pop_front());
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (snoop_queue[p].size() != 0 && snoop_queue[p][0].due <= now) begin
          answer_snoop(p, snoop_queue[p].pop_front());
        end
      end

      // engines
      if (stim_on && now < cycles_stim) begin
        for (int p = 0; p < NUM_PORTS; p++) engine_step(p);
        host_step();
      end
      for (int l = 0; l < NUM_LINES; l++) check_exclusive(l, "cycle");
    end
  end

  // ===========================================================================
  // Memory model
  // ===========================================================================
  // Reads see memory as of their acceptance, writes land at their response,
  // so a read of a line with a write still open would return stale data.
  typedef struct {
    int            due;
    iv_fill_beat_t beat;
  } fill_t;

  typedef struct {
    int              due;
    logic [WB_W-1:0] wb;
    int              lidx;
    line_data_t      data;
    logic            poison;
  } write_t;

  bit         wb_hold;
  bit         rd_hold;
  fill_t      fill_queue       [         $];
  write_t     write_queue      [         $];
  line_data_t wb_collect       [WB_ENTRIES];
  logic       wb_collect_poison[WB_ENTRIES];
  bit         wb_open          [ NUM_LINES];
  logic       rd_ready_q;
  logic       wb_ready_q;
  int         count_reads;
  int         count_writes;
  bit         wb_second_due;

  assign mem.rd_ready = rd_ready_q;
  assign mem.wb_ready = wb_ready_q;


  logic          fill_valid_q;
  iv_fill_beat_t fill_q;
  logic          wb_done_valid_q;
  iv_wb_done_t   wb_done_q;

  assign mem.fill_valid    = fill_valid_q;
  assign mem.fill          = fill_q;
  assign mem.wb_done_valid = wb_done_valid_q;
  assign mem.wb_done       = wb_done_q;

  always @(posedge clk) begin
    fill_valid_q    <= 1'b0;
    wb_done_valid_q <= 1'b0;
    if (!rst_n) begin
      rd_ready_q <= 1'b0;
      wb_ready_q <= 1'b0;
      wb_second_due = 1'b0;
    end else begin
      rd_ready_q <= (($urandom % 100) < 70) && !rd_hold;
      wb_ready_q <= ($urandom % 100) < 70;

      if (mem.rd_valid && mem.rd_ready) begin
        int lidx;
        int due;
        fill_t f;
        bit bad;
        lidx = line_index(mem.rd_req.line);
        check(lidx >= 0, "read of an unknown line");
        if (lidx >= 0) begin
          fetched[lidx]++;
          check(pin_count[lidx] == 0 || unpin_open[lidx] != 0, $sformatf(
                "pinned line %0d fetched from memory", lidx));
          check(!wb_open[lidx], $sformatf("line %0d read while its write-back is open", lidx));
          count_reads++;
          reads_of[lidx]++;
          due          = now + 10 + ($urandom % 40);
          // directed tests compute their answers ahead, so they see no
          // injected read errors
          bad          = !directed && ($urandom % 100) < fill_error_pct;
          f.due        = due;
          f.beat.entry = mem.rd_req.entry;
          // memory keeps the poison of a line written back poisoned
          f.beat.error = bad || fill_poison[lidx] || backing_poison[lidx];
          f.beat.beat  = 1'b0;
          f.beat.data  = backing[lidx][BEAT_W-1:0];
          fill_queue.push_back(f);
          f.beat.beat = 1'b1;
          f.beat.data = backing[lidx][2*BEAT_W-1:BEAT_W];
          fill_queue.push_back(f);
          // The cache holds no copy while it fetches, so memory must already
          // hold the coherent value. A lost or corrupt write-back shows here.
          if (ref_lost[lidx]) begin
            ref_data[lidx] = backing[lidx];
            ref_lost[lidx] = 1'b0;
          end else if (!poison_known(lidx)) begin
            check(host_value_ok(lidx, backing[lidx]),
                  $sformatf("line %0d fetched from memory differs from its coherent value",
                            lidx));
          end
          ref_poison[lidx] = bad || backing_poison[lidx] || fill_poison[lidx];
          host_fill(lidx);
        end
      end

      // fills leave one beat per cycle once due, in order of request
      if (fill_queue.size() != 0 && fill_queue[0].due <= now) begin
        fill_valid_q <= 1'b1;
        fill_q       <= fill_queue[0].beat;
        void'(fill_queue.pop_front());
      end

      // a line's second beat follows its first at once
      if (wb_second_due)
        check(mem.wb_valid && mem.wb_beat.beat, "write-back beats not back to back");
      wb_second_due = mem.wb_valid && mem.wb_ready && !mem.wb_beat.last;

      if (mem.wb_valid && mem.wb_ready) begin
        if (!mem.wb_beat.last) begin
          wb_collect[mem.wb_beat.wb][BEAT_W-1:0] = mem.wb_beat.data;
          wb_collect_poison[mem.wb_beat.wb] = mem.wb_beat.poison;
        end else begin
          write_t w;
          int lidx;
          lidx = line_index(mem.wb_beat.line);
          check(lidx >= 0, "write-back of an unknown line");
          check(mem.wb_beat.beat == 1'b1, "write-back beats out of order");
          if (lidx >= 0) begin
            check(!wb_open[lidx], $sformatf("two write-backs of line %0d open", lidx));
            wb_open[lidx] = 1'b1;
            w.due = now + 5 + ($urandom % 30);
            w.wb = mem.wb_beat.wb;
            w.lidx = lidx;
            w.data = {mem.wb_beat.data, wb_collect[mem.wb_beat.wb][BEAT_W-1:0]};
            w.poison = mem.wb_beat.poison || wb_collect_poison[mem.wb_beat.wb];
            if (!w.poison && !poison_known(lidx) && !l1_holds_modified(lidx)) begin
              check(host_value_ok(lidx, w.data),
                    $sformatf("line %0d written back with other than its coherent value", lidx));
            end
            write_queue.push_back(w);
            count_writes++;
          end
        end
      end

      if (write_queue.size() != 0 && write_queue[0].due <= now && !wb_hold) begin
        backing[write_queue[0].lidx] = write_queue[0].data;
        backing_poison[write_queue[0].lidx] = write_queue[0].poison;
        wb_open[write_queue[0].lidx] = 1'b0;
        wb_done_valid_q <= 1'b1;
        wb_done_q.wb    <= write_queue[0].wb;
        wb_done_q.error <= 1'b0;
        void'(write_queue.pop_front());
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================
  int count_err_events;
  int count_state_uncorr;
  int count_state_corr;
  bit state_err_expected;
  bit state_corr_expected;

  function automatic bit l1_holds_modified(int lidx);
    for (int p = 0; p < NUM_PORTS; p++) if (l1_state[p][lidx] == MESI_M) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit poison_known(int lidx);
    return ref_poison[lidx] || backing_poison[lidx] || fill_poison[lidx] || host_poison_known(lidx);
  endfunction

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      count_err_events++;
      if (hash_errors_expected && err.event_data.code == ERR_CORRUPT_CHAIN) begin
        count_corrupt++;
      end else if (err.event_data.code == ERR_DATA_UNCORR &&
                   line_index(err.event_data.addr[ADDR_W-1:LINE_OFF_W]) >= 0 &&
                   poison_known(line_index(err.event_data.addr[ADDR_W-1:LINE_OFF_W]))) begin
        // a line known to be poisoned, read again, or an eviction of a
        // poisoned L2 copy whose L1 owner has since written it
        count_uncorr++;
      end else if (err.event_data.code == ERR_UNPIN_UNPINNED ||
                   err.event_data.code == ERR_QUOTA_UNDERFLOW) begin
        pin_event_check(err.event_data);
      end else if (pinned_events_expected && err.event_data.code == ERR_PINNED_IN_SWEEP) begin
        count_pinned_events++;
      end else if (err.event_data.code == ERR_PINNED_IN_SWEEP &&
                   traffic_pinned_event(err.event_data)) begin
        // checked against the pin model
      end else if (state_err_expected && err.event_data.code == ERR_STATE_UNCORR) begin
        count_state_uncorr++;
      end else if (state_corr_expected && err.event_data.code == ERR_STATE_CORRECTED) begin
        count_state_corr++;
      end else if (ras_expected) begin
        count_code[err.event_data.code]++;
      end else if (flip_pct > 0 && err.event_data.code == ERR_DATA_CORRECTED) begin
        count_flip_corrected++;
      end else if (fill_error_pct == 0) begin
        check(1'b0, $sformatf(
              "unexpected error event %0d at %h", err.event_data.code, err.event_data.addr));
      end else begin
        check(err.event_data.code == ERR_DATA_UNCORR, $sformatf(
              "error event %0d with only fill errors injected", err.event_data.code));
      end
    end
  end

  // ===========================================================================
  // Event counts inside the bank, to show what the run covered
  // ===========================================================================
  int cov_downgrade;
  int cov_invalidate;
  int cov_m_data;
  int cov_snoop_write;
  int cov_drain;
  int cov_park_lock;
  int cov_park_way;
  int cov_park_res;
  logic [WAY_W-1:0] last_drain_way;
  int cov_next;
  int cov_revisit;
  int cov_rewrite;
  int cov_bucket_write;
  int cov_walk_fill;
  int cov_walk_snoop;
  int cov_atomic_write;
  int cov_new_bucket;
  int cov_table_full;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.dir_if.job_valid && dut.dir_if.job_ready) begin
        if (dut.dir_if.job.kind == SNP_DOWNGRADE) cov_downgrade++;
        else cov_invalidate++;
      end
      if (dut.dir_if.done_valid && dut.dir_if.done.dirty) cov_m_data++;
      if (dut.u_decide.snpwr_done) cov_snoop_write++;
      if (dut.u_decide.drain_done) begin
        cov_drain++;
        last_drain_way = dut.u_decide.b3_flit.way;
      end
      if (dut.u_hash.hash_if.dec_valid) begin
        if (dut.u_hash.hash_if.dec.kind == iv_hash_pkg::HASH_NEXT) cov_next++;
        if (dut.u_hash.hash_if.dec.kind == iv_hash_pkg::HASH_REVISIT) cov_revisit++;
      end
      if (dut.u_hash.dec_retry) cov_rewrite++;
      if (dut.u_hash.late_we && !dut.u_hash.late_beat) cov_bucket_write++;
      if (dut.u_atomic.late_we) cov_atomic_write++;
      if (xbar.rsp_valid && xbar.rsp_ready && xbar.rsp_beat.result == RES_TABLE_FULL) begin
        cov_table_full++;
      end
      if (dut.u_decide.cmd.valid && dut.u_decide.cmd.alloc && dut.b3_flit.walk.hashing) begin
        if (dut.u_decide.cmd.kind == iv_bank_pkg::KIND_FILL) cov_walk_fill++;
        else if (dut.u_decide.cmd.kind == iv_bank_pkg::KIND_ALLOC) cov_new_bucket++;
        else if (dut.u_decide.cmd.kind == iv_bank_pkg::KIND_COHERENT) cov_walk_snoop++;
      end
      if (dut.u_decide.cmd.push) begin
        case (dut.u_decide.cmd.to_list.kind)
          iv_bank_pkg::LIST_LOCK: cov_park_lock++;
          iv_bank_pkg::LIST_WAY:  cov_park_way++;
          default:                cov_park_res++;
        endcase
      end
    end
  end

  // ===========================================================================
  // Hang report
  // ===========================================================================
  task automatic dump_state();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (id_used[p][i]) begin
          $display("open: port %0d id %0d op %0d line %0d (%h) since %0d", p, i, id_op[p][i],
                   id_line[p][i], line_addr[id_line[p][i]<0?0 : id_line[p][i]], id_start[p][i]);
        end
      end
    end
    for (int e = 0; e < NUM_MSHRS; e++) begin
      $display(
          "entry %0d: valid %0d locked %0d busy %0d kind %0d line %h set %0d way %0d fill %0d armed %0d jobp %0d joba %0d drained %0d",
          e, dut.u_mshr.valid[e], dut.u_mshr.locked[e], dut.u_mshr.busy[e], dut.u_mshr.kind[e],
          dut.u_mshr.line[e], dut.u_mshr.set[e], dut.u_mshr.way[e], dut.u_mshr.fill_beats[e],
          dut.u_mshr.job_armed[e], dut.u_mshr.job_pending[e], dut.u_mshr.job_active[e],
          dut.u_mshr.drain_issued[e]);
    end
    for (int l = 0; l < 2 * NUM_MSHRS + 2; l++) begin
      $display("list %0d: filled %0d head %0d inflight %0d", l, dut.u_mshr.u_lists.filled[l],
               dut.u_mshr.u_lists.head[l], dut.u_mshr.u_lists.inflight[l]);
    end
    $display("res_armed %0d rp_valid %0d rb_free %0d", dut.u_mshr.u_lists.res_armed,
             dut.u_mshr.u_lists.rp_valid, dut.u_mshr.u_lists.rb_free);
  endtask

  // ===========================================================================
  // Reset under traffic
  // ===========================================================================
  // Writes that memory accepted complete there. Everything else in flight is
  // lost with the bank and the L1s, so every line reads as memory holds it.
  task automatic reset_models();
    while (write_queue.size() != 0) begin
      backing[write_queue[0].lidx]        = write_queue[0].data;
      backing_poison[write_queue[0].lidx] = write_queue[0].poison;
      void'(write_queue.pop_front());
    end
    req_queue.delete();
    answer_queue.delete();
    fill_queue.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      snoop_queue[p].delete();
      outstanding[p] = 0;
      for (int i = 0; i < NUM_IDS; i++) id_used[p][i] = 1'b0;
    end
    host_reset();
    for (int i = 0; i < NUM_LINES; i++) begin
      ref_data[i]       = backing[i];
      ref_poison[i]     = backing_poison[i];
      ref_lost[i]       = 1'b0;
      wb_open[i]        = 1'b0;
      atomic_pending[i] = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        l1_state[p][i]   = MESI_I;
        l1_busy[p][i]    = 1'b0;
        wb_pending[p][i] = 1'b0;
      end
    end
  endtask

  // A request waits at the bank while the init sweep runs and must be taken
  // in the first cycle that init_done is high.
  task automatic first_cycle_access(int port, int lidx);
    int id;
    id = free_id(port);
    send(port, lidx, OP_READ_SHARED);
    wait (init_done);
    check(dut.u_queues.in_count == 0, "request taken during init");
    wait_idle(port, lidx);
    $display("tb_iv_bank: init done at %0d, first request taken at %0d", init_cycle,
             id_accept[port][id]);
    check(id_accept[port][id] == init_cycle, "request not taken in the first cycle after init");
  endtask

  // ===========================================================================
  // Correctable line state
  // ===========================================================================
  // One state bit of a line held by one port is flipped in the array. The next
  // request must log one corrected state error and find the holder unchanged.
  task automatic state_single_error(int holder, int port, int lidx, int way);
    int set;
    int base;
    int corrected_before;
    set  = lidx % hot_sets;
    base = way * STATE_CODE_W;
    check(l1_state[holder][lidx] != MESI_I, "single state error test: line not held");
    dut.u_arrays.u_state_ram.g_array.mem[set][base+2] ^= 1'b1;
    state_corr_expected = 1'b1;
    send(port, lidx, OP_READ_SHARED);
    wait_idle(port, lidx);
    repeat (20) @(posedge clk);
    $display("tb_iv_bank: single state error, %0d events", count_state_corr);
    check(count_state_corr >= 1, "corrected state error not logged");
    check(l1_state[holder][lidx] != MESI_I, "line with a corrected state lost its holder");

    // the request's own state write stores the corrected state, so a second
    // access finds nothing to correct
    corrected_before = count_state_corr;
    send(port, lidx, OP_READ_SHARED);
    wait_idle(port, lidx);
    repeat (20) @(posedge clk);
    state_corr_expected = 1'b0;
    check(count_state_corr == corrected_before, "corrected state was not written back");
  endtask

  // ===========================================================================
  // Uncorrectable line state
  // ===========================================================================
  // Two state bits of a line held by one port are flipped in the array. The
  // next request must recall the line from every port, log the error, answer
  // with the line's data and leave the line dirty.
  task automatic state_error(int holder, int port, int lidx, int way);
    int set;
    int base;
    set  = lidx % hot_sets;
    base = way * STATE_CODE_W;
    check(l1_state[holder][lidx] != MESI_I, "state error test: line not held");
    dut.u_arrays.u_state_ram.g_array.mem[set][base+2] ^= 1'b1;
    dut.u_arrays.u_state_ram.g_array.mem[set][base+9] ^= 1'b1;
    state_err_expected = 1'b1;
    send(port, lidx, OP_READ_SHARED);
    wait_idle(port, lidx);
    repeat (20) @(posedge clk);
    state_err_expected = 1'b0;
    $display("tb_iv_bank: state error, %0d events, holder now %0d, dirty %0d", count_state_uncorr,
             l1_state[holder][lidx], dut.u_arrays.u_state_ram.g_array.mem[set][base+STATE_W-1]);
    check(count_state_uncorr == 1, "uncorrectable state not logged once");
    check(l1_state[holder][lidx] == MESI_I, "line with a bad state not recalled");
    check(dut.u_arrays.u_state_ram.g_array.mem[set][base+STATE_W-1] == 1'b1,
          "recalled line not dirty");
  endtask

  // ===========================================================================
  // Bucket and atomic reference
  // ===========================================================================
  // Written from the bucket layout and the atomic operations of the interface
  // specification, sections 4.2, 8.3 and 8.4, on the lines' coherent values.
  localparam int TABLE_ID = 3;
  localparam logic [LINE_ADDR_W-1:0] OVF_BASE = LINE_ADDR_W'(4);
  localparam logic [LINE_ADDR_W-1:0] OVF_LINES = LINE_ADDR_W'(1 << 20);

  bit directed;
  int count_corrupt;
  int count_uncorr;
  bit hash_errors_expected;

  function automatic logic [39:0] bucket_next(line_data_t bucket);
    return bucket[39:0];
  endfunction

  function automatic line_data_t make_bucket(logic [39:0] next, logic [31:0] version,
                                             logic [2:0] occupancy);
    line_data_t bucket;
    bucket = random_line();
    bucket[39:0] = next;
    bucket[95:64] = version;
    bucket[98:96] = occupancy;
    return bucket;
  endfunction

  // key and payload of slot i
  function automatic line_data_t set_slot(line_data_t bucket, int i, bit key16,
                                          logic [127:0] key, logic [63:0] payload);
    int start;
    start = key16 ? 16 + 24 * i : 16 + 16 * i;
    if (key16) begin
      bucket[start*8+:128]      = key;
      bucket[(start+16)*8+:64] = payload;
    end else begin
      bucket[start*8+:64]     = key[63:0];
      bucket[(start+8)*8+:64] = payload;
    end
    return bucket;
  endfunction

  // the line as the requests already sent leave it
  function automatic line_data_t line_view(int lidx);
    return (atomic_pending[lidx] != 0) ? atomic_shadow[lidx] : ref_data[lidx];
  endfunction

  // One hash operation applied to the chain in order: its result, payload
  // and version, and the one bucket it rewrites.
  // Overflow lines of the allocation table in this bank, in the order the
  // bump pointer hands them out (interface specification, section 8.6).
  localparam int ALLOC_TABLE = 5;
  localparam int ALLOC_FIRST = 44;
  localparam int ALLOC_COUNT = 4;
  int model_next_alloc;

  task automatic ref_hash(iv_opcode_e op, int head, logic [127:0] key, bit key16, int limit,
                          logic [63:0] value, output iv_result_e result,
                          output logic [95:0] payload, output bit corrupt, output int changed,
                          output line_data_t image, input int table_id, output int added,
                          output line_data_t added_image);
    int          lidx;
    line_data_t  bucket;
    logic [39:0] next;
    logic [LINE_ADDR_W-1:0] next_line;
    int          start;
    int          key_bytes;
    bit          equal;
    int          free_lidx;
    int          free_slot;
    lidx      = head;
    result    = RES_MISS;
    payload   = '0;
    corrupt   = 1'b0;
    changed   = -1;
    image     = '0;
    free_lidx = -1;
    free_slot = 0;
    added     = -1;
    added_image = '0;
    key_bytes = key16 ? 16 : 8;
    for (int depth = 0; depth < limit; depth++) begin
      bucket = line_view(lidx);
      if (ref_poison[lidx]) begin
        result = RES_POISON;
        return;
      end
      for (int i = 0; i < (key16 ? 2 : 3); i++) begin
        start = key16 ? 16 + 24 * i : 16 + 16 * i;
        equal = key16 ? (bucket[start*8+:128] == key) : (bucket[start*8+:64] == key[63:0]);
        if (bucket[96+i] && equal) begin
          payload = {bucket[95:64], bucket[(start+key_bytes)*8+:64]};
          unique case (op)
            OP_INSERT: result = RES_EXISTS;
            OP_UPSERT_ADD: begin
              result = RES_HIT;
              bucket[(start+key_bytes)*8+:64] = bucket[(start+key_bytes)*8+:64] + value;
              bucket[95:64] = bucket[95:64] + 32'd1;
              payload = {bucket[95:64], bucket[(start+key_bytes)*8+:64]};
              changed = lidx;
              image = bucket;
            end
            OP_DELETE: begin
              result = RES_HIT;
              bucket[96+i] = 1'b0;
              bucket[95:64] = bucket[95:64] + 32'd1;
              payload[95:64] = bucket[95:64];
              changed = lidx;
              image = bucket;
            end
            default: result = RES_HIT;
          endcase
          ref_hit_line = lidx;
          return;
        end
        if (!bucket[96+i] && free_lidx < 0) begin
          free_lidx = lidx;
          free_slot = i;
        end
      end
      next = bucket_next(bucket);
      next_line = next[39:6];
      if (next == '0 || depth == limit - 1) begin
        if (op == OP_PROBE || op == OP_DELETE) return;
        if (free_lidx < 0) begin
          // a new overflow bucket when the chain is below its limit
          if (depth == limit - 1) begin
            result = RES_CHAIN_LIMIT;
            return;
          end
          check(table_id == ALLOC_TABLE, "new overflow bucket outside the allocation table");
          if (model_next_alloc >= ALLOC_FIRST + ALLOC_COUNT) begin
            result = RES_TABLE_FULL;
            return;
          end
          added = model_next_alloc;
          model_next_alloc += 1;
          added_image = '0;
          added_image[95:64] = 32'd1;
          added_image[96] = 1'b1;
          if (key16) added_image[16*8+:128] = key;
          else added_image[16*8+:64] = key[63:0];
          added_image[(16+key_bytes)*8+:64] = value;
          bucket[39:0] = {line_addr[added], 6'd0};
          bucket[95:64] = bucket[95:64] + 32'd1;
          result  = RES_INSERTED;
          payload = {32'd1, value};
          changed = lidx;
          image   = bucket;
          return;
        end
        bucket = line_view(free_lidx);
        start = key16 ? 16 + 24 * free_slot : 16 + 16 * free_slot;
        if (key16) bucket[start*8+:128] = key;
        else bucket[start*8+:64] = key[63:0];
        bucket[(start+key_bytes)*8+:64] = value;
        bucket[96+free_slot] = 1'b1;
        bucket[95:64] = bucket[95:64] + 32'd1;
        result  = RES_INSERTED;
        payload = {bucket[95:64], value};
        changed = free_lidx;
        image   = bucket;
        return;
      end
      if (next[5:0] != '0 || next_line[BANK_BITS-1:0] != BANK_BITS'(BANK_INDEX) ||
          next_line < OVF_BASE || next_line - OVF_BASE >= OVF_LINES) begin
        result  = RES_POISON;
        corrupt = 1'b1;
        return;
      end
      lidx = line_index(next_line);
      check(lidx >= 0, "reference walk left the lines under test");
      if (lidx < 0) return;
    end
  endtask

  task automatic ref_probe(int head, logic [127:0] key, bit key16, int limit,
                           output iv_result_e result, output logic [95:0] payload,
                           output bit corrupt);
    int         changed;
    line_data_t image;
    int         added;
    line_data_t added_image;
    ref_hash(OP_PROBE, head, key, key16, limit, '0, result, payload, corrupt, changed, image,
             TABLE_ID, added, added_image);
  endtask

  int         id_changed   [NUM_PORTS] [NUM_IDS];
  line_data_t id_image     [NUM_PORTS] [NUM_IDS];
  int         id_added     [NUM_PORTS] [NUM_IDS];
  line_data_t id_added_image[NUM_PORTS] [NUM_IDS];

  task automatic hash_update(int port, iv_opcode_e op, int head, logic [127:0] key, bit key16,
                             int limit, logic [63:0] value, int table_id = TABLE_ID);
    iv_req_beat_t beat;
    iv_result_e   result;
    logic [95:0]  payload;
    bit           corrupt;
    int           changed;
    line_data_t   image;
    int           added;
    line_data_t   added_image;
    int           id;
    ref_hash(op, head, key, key16, limit, value, result, payload, corrupt, changed, image,
             table_id, added, added_image);
    if (corrupt) probe_corrupt_expected++;
    id = free_id(port);
    id_changed[port][id] = changed;
    id_image[port][id]   = image;
    id_added[port][id]   = added;
    id_added_image[port][id] = added_image;
    if (added >= 0) begin
      if (atomic_pending[added] == 0) atomic_shadow[added] = ref_data[added];
      atomic_pending[added]++;
      atomic_shadow[added] = added_image;
    end
    if (changed >= 0) begin
      if (atomic_pending[changed] == 0) atomic_shadow[changed] = ref_data[changed];
      atomic_pending[changed]++;
      atomic_shadow[changed] = image;
    end
    beat                = '0;
    beat.opcode         = op;
    beat.line           = line_addr[head];
    beat.table_id       = TABLE_W'(table_id);
    beat.key16          = key16;
    beat.chain_limit_m1 = 2'(limit - 1);
    beat.data[127:0]    = key;
    beat.data[191:128]  = value;
    send_expect(port, head, beat, result, payload);
  endtask

  function automatic logic [63:0] atomic_new(iv_atomic_e op, logic [63:0] old,
                                             logic [63:0] operand, logic [63:0] compare);
    unique case (op)
      AOP_ADD:  return old + operand;
      AOP_AND:  return old & operand;
      AOP_OR:   return old | operand;
      AOP_XOR:  return old ^ operand;
      AOP_SWAP: return operand;
      AOP_CAS:  return (old == compare) ? operand : old;
      AOP_SMIN: return ($signed(old) <= $signed(operand)) ? old : operand;
      AOP_SMAX: return ($signed(old) >= $signed(operand)) ? old : operand;
      AOP_UMIN: return (old <= operand) ? old : operand;
      default:  return (old >= operand) ? old : operand;
    endcase
  endfunction

  // Queue one hash or atomic request with its expected answer.
  task automatic send_expect(int port, int lidx, iv_req_beat_t beat, iv_result_e result,
                             logic [95:0] payload);
    int id;
    id = free_id(port);
    id_used[port][id]    = 1'b1;
    id_line[port][id]    = lidx;
    id_op[port][id]      = beat.opcode;
    id_start[port][id]   = now;
    id_result[port][id]  = result;
    id_pin_line[port][id] = -1;
    id_payload[port][id] = payload;
    outstanding[port]++;
    count_sent[port]++;
    l1_busy[port][lidx]  = 1'b1;
    beat.src  = SRC_W'(port);
    beat.id   = ID_W'(id);
    beat.last = 1'b1;
    req_queue.push_back(beat);
  endtask

  int probe_corrupt_expected;

  task automatic probe(int port, int head, logic [127:0] key, bit key16, int limit);
    iv_req_beat_t beat;
    iv_result_e   result;
    logic [95:0]  payload;
    bit           corrupt;
    ref_probe(head, key, key16, limit, result, payload, corrupt);
    if (corrupt) probe_corrupt_expected++;
    beat                = '0;
    beat.opcode         = OP_PROBE;
    beat.line           = line_addr[head];
    beat.table_id       = TABLE_W'(TABLE_ID);
    beat.key16          = key16;
    beat.chain_limit_m1 = 2'(limit - 1);
    beat.data[127:0]    = key;
    beat.data[191:128]  = 64'hDEAD_BEEF_0000_0000;
    send_expect(port, head, beat, result, payload);
  endtask

  line_data_t atomic_shadow [NUM_LINES];
  int         atomic_pending[NUM_LINES];

  task automatic atomic(int port, int lidx, int word, iv_atomic_e op, logic [63:0] operand,
                        logic [63:0] compare);
    iv_req_beat_t beat;
    logic [63:0]  old;
    logic [63:0]  stored;
    int           offset;
    int           id;
    offset = word * 8;
    if (atomic_pending[lidx] == 0) atomic_shadow[lidx] = ref_data[lidx];
    atomic_pending[lidx]++;
    old    = atomic_shadow[lidx][offset*8+:64];
    stored = atomic_new(op, old, operand, compare);
    id     = free_id(port);
    id_offset[port][id]   = offset;
    id_new_word[port][id] = stored;
    beat             = '0;
    beat.opcode      = OP_ATOMIC;
    beat.line        = line_addr[lidx];
    beat.offset      = LINE_OFF_W'(offset);
    beat.atomic_op   = op;
    beat.data[63:0]  = operand;
    beat.data[127:64] = compare;
    if (ref_poison[lidx]) begin
      send_expect(port, lidx, beat, RES_POISON, '0);
    end else begin
      send_expect(port, lidx, beat, RES_OK, 96'(old));
      atomic_shadow[lidx][offset*8+:64] = stored;
    end
  endtask

  task automatic wait_all();
    bit idle;
    for (int t = 0; t < 4000; t++) begin
      @(posedge clk);
      idle = (req_queue.size() == 0) && (answer_queue.size() == 0) && host_idle();
      for (int p = 0; p < NUM_PORTS; p++) idle = idle && (outstanding[p] == 0);
      if (idle) return;
    end
    dump_state();
    $fatal(1, "tb_iv_bank: directed hash and atomic requests not answered");
  endtask

  // ===========================================================================
  // Bucket passes
  // ===========================================================================
  // Lines from 8 up hold a chain of three buckets, a 16-byte-key bucket, a
  // bucket whose NEXT leaves the bank, a poisoned bucket and a bucket that an
  // L1 holds modified.
  localparam int HEAD = 8;
  localparam int SECOND = 12;
  localparam int THIRD = 16;
  localparam int WIDE = 20;
  localparam int CORRUPT = 24;
  localparam int POISONED = 28;
  localparam int OWNED = 32;

  function automatic logic [39:0] addr_of(int lidx);
    return {line_addr[lidx], 6'd0};
  endfunction

  task automatic hash_tests();
    line_data_t b;
    logic [127:0] key16_a;
    int latency;
    desc[TABLE_ID]                = '0;
    desc[TABLE_ID].enable         = 1'b1;
    desc[TABLE_ID].chain_limit_m1 = 2'd3;
    desc[TABLE_ID].ovf_base_line  = OVF_BASE;
    desc[TABLE_ID].ovf_lines      = OVF_LINES;
    hash_errors_expected          = 1'b1;

    b = make_bucket(addr_of(SECOND), 32'd5, 3'b111);
    b = set_slot(b, 0, 0, 128'h11, 64'hA0);
    b = set_slot(b, 1, 0, 128'h12, 64'hA1);
    b = set_slot(b, 2, 0, 128'h13, 64'hA2);
    backing[HEAD] = b;
    b = make_bucket(addr_of(THIRD), 32'hFFFF_FFFF, 3'b010);
    b = set_slot(b, 0, 0, 128'h21, 64'hB0);
    b = set_slot(b, 1, 0, 128'h22, 64'hB1);
    backing[SECOND] = b;
    b = make_bucket(40'd0, 32'd9, 3'b101);
    b = set_slot(b, 0, 0, 128'h31, 64'hC0);
    b = set_slot(b, 2, 0, 128'h33, 64'hC2);
    backing[THIRD] = b;
    key16_a = 128'h0102_0304_0506_0708_090A_0B0C_0D0E_0F10;
    b = make_bucket(40'd0, 32'd3, 3'b110);
    b = set_slot(b, 1, 1, key16_a, 64'hD1);
    b = set_slot(b, 0, 1, {64'd0, key16_a[63:0]}, 64'hD0);
    backing[WIDE] = b;
    b = make_bucket(addr_of(THIRD) ^ 40'h40, 32'd1, 3'b001);
    b = set_slot(b, 0, 0, 128'h51, 64'hE0);
    backing[CORRUPT] = b;
    b = make_bucket(40'd0, 32'd2, 3'b001);
    b = set_slot(b, 0, 0, 128'h61, 64'hF0);
    backing[POISONED] = b;
    fill_poison[POISONED] = 1'b1;
    for (int i = HEAD; i <= OWNED; i++) begin
      ref_data[i]   = backing[i];
      ref_poison[i] = fill_poison[i];
    end

    // head miss, then a resident hit timed alone
    probe(0, HEAD, 128'h12, 0, 4);
    wait_all();
    repeat (20) @(posedge clk);
    probe(1, HEAD, 128'h13, 0, 4);
    wait_all();
    latency = last_latency;
    $display("tb_iv_bank: resident probe hit, answer %0d cycles after acceptance", latency);
    check(latency <= HIT_LATENCY_MAX + 4, "resident probe hit over budget");

    // chain walks, with second and third buckets filled on the way
    probe(2, HEAD, 128'h22, 0, 4);
    probe(3, HEAD, 128'h21, 0, 4);
    probe(0, HEAD, 128'h33, 0, 4);
    probe(1, HEAD, 128'h31, 0, 2);
    probe(2, HEAD, 128'h99, 0, 4);
    probe(3, HEAD, 128'h33, 0, 3);
    wait_all();
    for (int n = 0; n < 12; n++) probe(n % NUM_PORTS, HEAD, 128'(8'h11 + n), 0, 1 + n % 4);
    wait_all();

    // 16-byte keys, a corrupt pointer and a poisoned bucket
    probe(0, WIDE, key16_a, 1, 1);
    probe(1, WIDE, {64'd0, key16_a[63:0]}, 1, 1);
    probe(2, WIDE, {64'd1, key16_a[63:0]}, 1, 1);
    probe(3, CORRUPT, 128'h77, 0, 4);
    probe(0, CORRUPT, 128'h51, 0, 4);
    probe(1, POISONED, 128'h61, 0, 4);
    wait_all();

    // a bucket modified in an L1 is downgraded and read from its answer
    send(2, OWNED, OP_READ_SHARED);
    wait_all();
    check(l1_state[2][OWNED] == MESI_E, "bucket not granted E to its only reader");
    b = make_bucket(40'd0, 32'd77, 3'b100);
    b = set_slot(b, 2, 0, 128'h71, 64'h7171);
    l1_state[2][OWNED] = MESI_M;
    l1_data[2][OWNED]  = b;
    ref_data[OWNED]    = b;
    probe(0, OWNED, 128'h71, 0, 1);
    wait_all();
    check(l1_state[2][OWNED] == MESI_S, "owner of a probed bucket not downgraded");
    repeat (30) @(posedge clk);
    $display("tb_iv_bank: probes done, %0d corrupt pointers and %0d uncorrectable words logged",
             count_corrupt, count_uncorr);
    check(count_corrupt == probe_corrupt_expected, "corrupt chain pointers not logged once each");
    check(count_uncorr == 1, "poisoned bucket not logged once");
  endtask

  // ===========================================================================
  // Hash updates
  // ===========================================================================
  // They run on the chain of the probe tests after it, so the chain is
  // resident, partly resident after evictions, or held by an L1.
  task automatic update_tests();
    logic [127:0] key16_a;
    line_data_t   b;
    key16_a = 128'h0102_0304_0506_0708_090A_0B0C_0D0E_0F10;
    hash_errors_expected = 1'b1;

    // found keys in the head and the third bucket, then deletes
    hash_update(0, OP_UPSERT_ADD, HEAD, 128'h12, 0, 4, 64'h10);
    wait_all();
    hash_update(1, OP_UPSERT_ADD, HEAD, 128'h33, 0, 4, 64'hFFFF_FFFF_FFFF_FFFF);
    wait_all();
    hash_update(2, OP_DELETE, HEAD, 128'h11, 0, 4, '0);
    wait_all();
    probe(3, HEAD, 128'h11, 0, 4);
    hash_update(0, OP_DELETE, HEAD, 128'h11, 0, 4, '0);
    hash_update(1, OP_INSERT, HEAD, 128'h12, 0, 4, 64'h5);
    wait_all();

    // inserts fill the first free slot in walk order, one after a revisit
    hash_update(2, OP_INSERT, HEAD, 128'h44, 0, 4, 64'h444);
    wait_all();
    hash_update(3, OP_INSERT, HEAD, 128'h45, 0, 4, 64'h445);
    wait_all();
    hash_update(0, OP_UPSERT_ADD, HEAD, 128'h46, 0, 4, 64'h446);
    wait_all();
    hash_update(1, OP_INSERT, HEAD, 128'h47, 0, 4, 64'h447);
    wait_all();
    hash_update(2, OP_INSERT, HEAD, 128'h48, 0, 3, 64'h448);
    hash_update(3, OP_UPSERT_ADD, HEAD, 128'h49, 0, 1, 64'h449);
    hash_update(0, OP_DELETE, HEAD, 128'h4A, 0, 4, '0);
    wait_all();

    // back to back on one key, with probes between
    for (int n = 0; n < 8; n++) begin
      hash_update(n % NUM_PORTS, OP_UPSERT_ADD, HEAD, 128'h46, 0, 4, 64'(n + 1));
      if (n % 3 == 0) probe((n + 1) % NUM_PORTS, HEAD, 128'h46, 0, 4);
    end
    wait_all();

    // 16-byte keys, copies held by L1s, a poisoned bucket and a corrupt chain
    hash_update(1, OP_UPSERT_ADD, WIDE, key16_a, 1, 1, 64'h3);
    hash_update(2, OP_DELETE, WIDE, {64'd0, key16_a[63:0]}, 1, 1, '0);
    wait_all();
    hash_update(3, OP_INSERT, WIDE, {64'd5, key16_a[63:0]}, 1, 1, 64'h55);
    wait_all();
    send(1, OWNED, OP_READ_SHARED);
    wait_all();
    hash_update(1, OP_UPSERT_ADD, OWNED, 128'h71, 0, 1, 64'h1);
    wait_all();
    hash_update(2, OP_INSERT, POISONED, 128'h62, 0, 4, 64'h1);
    hash_update(3, OP_INSERT, CORRUPT, 128'h52, 0, 4, 64'h1);
    wait_all();
    hash_update(0, OP_UPSERT_ADD, CORRUPT, 128'h51, 0, 4, 64'h1);
    wait_all();
    // a chain not yet cached, then one whose second bucket an L1 shares
    b = make_bucket(addr_of(45), 32'd1, 3'b111);
    b = set_slot(b, 0, 0, 128'h81, 64'h1);
    b = set_slot(b, 1, 0, 128'h82, 64'h2);
    b = set_slot(b, 2, 0, 128'h83, 64'h3);
    backing[44] = b;
    b = make_bucket(40'd0, 32'd1, 3'b001);
    b = set_slot(b, 0, 0, 128'h84, 64'h4);
    backing[45] = b;
    ref_data[44] = backing[44];
    ref_data[45] = backing[45];
    hash_update(2, OP_UPSERT_ADD, 44, 128'h84, 0, 2, 64'h10);
    wait_all();
    send(3, 45, OP_READ_SHARED);
    send(0, 45, OP_READ_SHARED);
    wait_all();
    hash_update(0, OP_INSERT, 44, 128'h85, 0, 2, 64'h85);
    wait_all();
    probe(1, 44, 128'h85, 0, 2);
    wait_all();

    // New overflow buckets from the bump pointer, to the chain limit and to
    // the end of the region. The region's lines in this bank are lines under
    // test only when four sets are in use.
    if (hot_sets == ALLOC_COUNT) alloc_tests();
    if (hot_sets == ALLOC_COUNT) alloc_order_tests();
    repeat (30) @(posedge clk);
    check(count_corrupt == probe_corrupt_expected, "corrupt chain pointers not logged once each");
    $display("tb_iv_bank: hash updates done, %0d next buckets, %0d revisits, %0d bucket writes,",
             cov_next, cov_revisit, cov_bucket_write);
    $display("tb_iv_bank: %0d passes without rewrite slots came back to write", cov_rewrite);
    $display("tb_iv_bank: walks took %0d fill and %0d snoop entries of their own", cov_walk_fill,
             cov_walk_snoop);
    check(cov_revisit != 0 && cov_bucket_write != 0 && cov_next != 0 && cov_walk_fill != 0 &&
          cov_walk_snoop != 0 && cov_rewrite != 0,
          "update tests did not walk, revisit, fill, snoop and rewrite");
  endtask

  task automatic alloc_tests();
    line_data_t b;
    desc[ALLOC_TABLE]                = '0;
    desc[ALLOC_TABLE].enable         = 1'b1;
    desc[ALLOC_TABLE].ovf_base_line  = line_addr[ALLOC_FIRST];
    desc[ALLOC_TABLE].ovf_lines      = LINE_ADDR_W'(ALLOC_COUNT * NUM_BANKS);
    @(posedge clk);
    ovf_reset[ALLOC_TABLE] <= 1'b1;
    @(posedge clk);
    ovf_reset[ALLOC_TABLE] <= 1'b0;
    repeat (8) @(posedge clk);
    model_next_alloc = ALLOC_FIRST;
    for (int h = 0; h < 3; h++) begin
      int head_line;
      head_line = 43 - 4 * h;
      b = make_bucket(40'd0, 32'd4, 3'b111);
      for (int i = 0; i < 3; i++) b = set_slot(b, i, 0, 128'(16'hA000 + 16 * h + i), 64'(i));
      ref_data[head_line] = b;
      backing[head_line]  = b;
    end
    for (int n = 0; n < 11; n++) begin
      hash_update(n % NUM_PORTS, (n % 2 == 0) ? OP_INSERT : OP_UPSERT_ADD, 43,
                  128'(16'hB000 + n), 0, 4, 64'(100 + n), ALLOC_TABLE);
      wait_all();
    end
    probe(0, 43, 128'(16'hB000 + 9), 0, 4);
    hash_update(1, OP_INSERT, 39, 128'hC001, 0, 2, 64'h1, ALLOC_TABLE);
    hash_update(2, OP_INSERT, 35, 128'hC002, 0, 2, 64'h2, ALLOC_TABLE);
    hash_update(3, OP_UPSERT_ADD, 35, 128'hC003, 0, 2, 64'h3, ALLOC_TABLE);
    wait_all();
    hash_update(0, OP_INSERT, 39, 128'hC004, 0, 3, 64'h4, ALLOC_TABLE);
    wait_all();
    $display("tb_iv_bank: %0d new overflow buckets installed, %0d answered TABLE_FULL",
             cov_new_bucket, cov_table_full);
    check(cov_new_bucket == model_next_alloc - ALLOC_FIRST && cov_table_full != 0,
          "new overflow buckets not installed as the allocation order gives");
  endtask

  // ===========================================================================
  // Atomics
  // ===========================================================================
  localparam int ATOMIC_LINE = 36;
  localparam int ATOMIC_POISONED = 40;

  task automatic atomic_tests();
    fill_poison[ATOMIC_POISONED] = 1'b1;
    ref_poison[ATOMIC_POISONED]  = 1'b1;

    // a miss, every operation, and both halves of the line
    atomic(0, ATOMIC_LINE, 1, AOP_ADD, 64'hFFFF_FFFF_FFFF_FFFF, '0);
    wait_all();
    atomic(1, ATOMIC_LINE, 1, AOP_ADD, 64'h1234_5678_9ABC_DEF0, '0);
    atomic(2, ATOMIC_LINE, 5, AOP_SWAP, 64'h8000_0000_0000_0001, '0);
    atomic(3, ATOMIC_LINE, 5, AOP_SMIN, 64'h0000_0000_0000_0007, '0);
    atomic(0, ATOMIC_LINE, 5, AOP_SMAX, 64'hFFFF_FFFF_FFFF_FFFE, '0);
    atomic(1, ATOMIC_LINE, 5, AOP_UMIN, 64'hFFFF_0000_0000_0000, '0);
    atomic(2, ATOMIC_LINE, 5, AOP_UMAX, 64'h0000_0000_0000_0003, '0);
    atomic(3, ATOMIC_LINE, 7, AOP_AND, 64'hF0F0_F0F0_0F0F_0F0F, '0);
    atomic(0, ATOMIC_LINE, 7, AOP_OR, 64'h0000_0001_0000_0001, '0);
    atomic(1, ATOMIC_LINE, 7, AOP_XOR, 64'hFFFF_0000_FFFF_0000, '0);
    atomic(2, ATOMIC_LINE, 0, AOP_CAS, 64'h55, atomic_shadow[ATOMIC_LINE][63:0]);
    atomic(3, ATOMIC_LINE, 0, AOP_CAS, 64'h66, 64'h1);
    wait_all();

    // two atomics a cycle apart, then copies held by every port
    atomic(1, ATOMIC_LINE, 2, AOP_ADD, 64'd1, '0);
    atomic(2, ATOMIC_LINE, 2, AOP_ADD, 64'd1, '0);
    wait_all();
    for (int p = 0; p < NUM_PORTS; p++) begin
      send(p, ATOMIC_LINE, OP_READ_SHARED);
      wait_all();
    end
    atomic(0, ATOMIC_LINE, 3, AOP_ADD, 64'd9, '0);
    wait_all();
    send(1, ATOMIC_LINE, OP_READ_UNIQUE);
    wait_all();
    l1_state[1][ATOMIC_LINE] = MESI_M;
    l1_data[1][ATOMIC_LINE][255:192] = 64'h4242;
    ref_data[ATOMIC_LINE] = l1_data[1][ATOMIC_LINE];
    atomic(3, ATOMIC_LINE, 3, AOP_ADD, 64'd1, '0);
    wait_all();

    // a poisoned word answers POISON and stays poisoned
    atomic(0, ATOMIC_POISONED, 4, AOP_SWAP, 64'd1, '0);
    wait_all();
    send(1, ATOMIC_POISONED, OP_READ_SHARED);
    send(2, ATOMIC_LINE, OP_READ_SHARED);
    wait_all();
    fill_poison[ATOMIC_POISONED] = 1'b0;
    hash_errors_expected = 1'b0;
    $display("tb_iv_bank: atomics done, %0d beats written", cov_atomic_write);
  endtask

  `include "tb_iv_bank_host.svh"
  `include "tb_iv_bank_pin.svh"
  `include "tb_iv_bank_order.svh"
  `include "tb_iv_bank_pin_turn.svh"
  `include "tb_iv_bank_pin_probe.svh"
  `include "tb_iv_bank_pf_room.svh"

  // ===========================================================================
  // Random hash traffic
  // ===========================================================================
  // During the random phase two chains and one atomic line take Probe,
  // Insert, UpsertAdd, Delete and Atomic from every port and no coherent
  // requests, so their answers follow from the reference at send time. They
  // share set 2 with random lines and meet victims, snoops and the reset.
  localparam int RANDOM_HEAD = 10;
  localparam int RANDOM_SECOND = 14;
  localparam int RANDOM_WIDE = 18;
  localparam int RANDOM_ATOMIC = 22;
  localparam int RANDOM_KEYS = 7;
  localparam logic [63:0] RANDOM_KEY_BASE = 64'h5EED_0000_0000_0100;

  bit random_hash;
  int count_random_hash;

  function automatic bit hash_line(int lidx);
    return random_hash && (lidx == RANDOM_HEAD || lidx == RANDOM_SECOND ||
                           lidx == RANDOM_WIDE || lidx == RANDOM_ATOMIC);
  endfunction

  function automatic logic [127:0] random_key(bit key16);
    logic [63:0] low;
    low = RANDOM_KEY_BASE + 64'($urandom % RANDOM_KEYS);
    return key16 ? {~low, low} : 128'(low);
  endfunction

  task automatic random_hash_setup();
    line_data_t b;
    b = make_bucket(addr_of(RANDOM_SECOND), 32'd10, 3'b101);
    b = set_slot(b, 0, 1'b0, random_key(1'b0), 64'h100);
    b = set_slot(b, 2, 1'b0, random_key(1'b0), 64'h102);
    backing[RANDOM_HEAD] = b;
    b = make_bucket('0, 32'hFFFF_FFFE, 3'b010);
    b = set_slot(b, 1, 1'b0, random_key(1'b0), 64'h201);
    backing[RANDOM_SECOND] = b;
    b = make_bucket('0, 32'd3, 3'b001);
    b = set_slot(b, 0, 1'b1, random_key(1'b1), 64'h300);
    backing[RANDOM_WIDE] = b;
    backing[RANDOM_ATOMIC] = random_line();
    foreach (backing[i]) begin
      if (i == RANDOM_HEAD || i == RANDOM_SECOND || i == RANDOM_WIDE || i == RANDOM_ATOMIC) begin
        backing_poison[i] = 1'b0;
        ref_data[i]       = backing[i];
        ref_poison[i]     = 1'b0;
      end
    end
    random_hash       = 1'b1;
    count_random_hash = 0;
  endtask

  task automatic hash_step(int port, int lidx);
    int         roll;
    int         word;
    iv_opcode_e op;
    roll = $urandom % 100;
    word = $urandom % 8;
    count_random_hash++;
    if (lidx == RANDOM_ATOMIC) begin
      atomic(port, RANDOM_ATOMIC, word, iv_atomic_e'($urandom % 10), {$urandom, $urandom},
             (roll < 50) ? line_view(RANDOM_ATOMIC)[word*64+:64] : 64'd0);
      return;
    end
    if (roll < 30) op = OP_PROBE;
    else if (roll < 55) op = OP_INSERT;
    else if (roll < 80) op = OP_UPSERT_ADD;
    else op = OP_DELETE;
    if (lidx == RANDOM_WIDE) begin
      if (op == OP_PROBE) probe(port, RANDOM_WIDE, random_key(1'b1), 1'b1, 1);
      else hash_update(port, op, RANDOM_WIDE, random_key(1'b1), 1'b1, 1, {$urandom, $urandom});
    end else begin
      if (op == OP_PROBE) probe(port, RANDOM_HEAD, random_key(1'b0), 1'b0, 2);
      else hash_update(port, op, RANDOM_HEAD, random_key(1'b0), 1'b0, 2, {$urandom, $urandom});
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic wait_idle(int port, int lidx);
    for (int t = 0; t < 2000 && l1_busy[port][lidx]; t++) @(posedge clk);
    if (l1_busy[port][lidx]) begin
      dump_state();
      $fatal(1, "tb_iv_bank: directed request of port %0d not answered", port);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int tag;
    int set;
    bit idle;
    int half_stim;
    int busy_at_reset;
    if (!$value$plusargs("CYCLES=%d", cycles_stim)) cycles_stim = 20000;
    if (!$value$plusargs("FILL_ERR=%d", fill_error_pct)) fill_error_pct = 0;
    if (!$value$plusargs("PIN=%d", pin_pct)) pin_pct = 4;
    if (!$value$plusargs("RSP_READY=%d", rsp_ready_pct)) rsp_ready_pct = 80;
    if (!$value$plusargs("HOT_SETS=%d", hot_sets)) hot_sets = 4;
    if (!$value$plusargs("PF=%d", prefetch_pct)) prefetch_pct = 0;
    pf_room_on = $test$plusargs("PF_ROOM");
    pf_force = 1'b0;
    error_count        = 0;
    count_error_rsp    = 0;
    max_latency        = 0;
    now                = 0;
    stim_on            = 1'b0;
    part_mask          = '1;
    state_err_expected = 1'b0;
    count_state_uncorr = 0;
    state_corr_expected = 1'b0;
    count_state_corr = 0;
    count_corrupt = 0;
    cov_next = 0;
    cov_revisit = 0;
    cov_rewrite = 0;
    cov_bucket_write = 0;
    cov_walk_fill = 0;
    cov_walk_snoop = 0;
    cov_atomic_write = 0;
    cov_new_bucket = 0;
    cov_table_full = 0;
    cov_turn_waits = 0;
    count_uncorr = 0;
    hash_errors_expected = 1'b0;
    probe_corrupt_expected = 0;
    sweep_start_q = 1'b0;
    sweep_op_q = '0;
    for (int r = 0; r < 4; r++) sweep_range_q[r] = '0;
    wb_hold = 1'b0;
    rd_hold = 1'b0;
    count_pinned_reports = 0;
    count_pinned_events = 0;
    count_traffic_sweeps = 0;
    count_traffic_pinned = 0;
    traffic_sweep_on = 1'b0;
    pinned_events_expected = 1'b0;
    desc = '0;
    ovf_reset = '0;
    directed = 1'b0;
    random_hash = 1'b0;
    count_random_hash = 0;
    ras_init();

    for (int i = 0; i < NUM_LINES; i++) begin
      set               = i % hot_sets;
      tag               = 1 + i / hot_sets;
      line_addr[i]      = LINE_ADDR_W'({tag, SET_BITS'(set), BANK_BITS'(BANK_INDEX)});
      backing[i]        = random_line();
      backing_poison[i] = 1'b0;
      fill_poison[i]    = 1'b0;
      ref_lost[i]       = 1'b0;
      atomic_pending[i] = 0;
      ref_data[i]       = backing[i];
      ref_poison[i]     = 1'b0;
      wb_open[i]        = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        l1_state[p][i]   = MESI_I;
        l1_busy[p][i]    = 1'b0;
        wb_pending[p][i] = 1'b0;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      outstanding[p] = 0;
      count_sent[p]  = 0;
      count_done[p]  = 0;
      for (int i = 0; i < NUM_IDS; i++) id_used[p][i] = 1'b0;
    end
    host_init();
    pin_reset_model();
    quota = '0;
    for (int p = 0; p < NUM_PORTS; p++) quota[p] = PIN_COUNT_W'(3);
    for (int i = 0; i < NUM_LINES; i++) fetched[i] = 0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // unloaded read hit: fill by port 0 in the first cycle after init, evict,
    // then a hit by port 1
    first_cycle_access(0, 0);
    l1_state[0][0] = MESI_I;
    send(0, 0, OP_EVICT);
    wait_idle(0, 0);
    repeat (20) @(posedge clk);
    send(1, 0, OP_READ_SHARED);
    wait_idle(1, 0);
    $display("tb_iv_bank: unloaded read hit, first beat %0d cycles after acceptance", last_latency);
    check(last_latency <= HIT_LATENCY_MAX, "read hit latency over budget");
    state_single_error(1, 3, 0, int'(last_drain_way));
    state_error(1, 2, 0, int'(last_drain_way));
    directed = 1'b1;
    hash_tests();
    update_tests();
    atomic_tests();
    host_tests();
    pin_tests();
    pin_turn_tests();
    pin_probe_tests();
    sweep_tests();
    ras_tests();
    directed = 1'b0;
    if (fill_error_pct == 0) random_hash_setup();

    // random traffic with a reset halfway, then drain
    half_stim   = now + cycles_stim / 2;
    cycles_stim = cycles_stim + now;
    stim_on     = 1'b1;
    fork
      traffic_sweeps(half_stim);
    join_none
    while (now < half_stim) @(posedge clk);
    busy_at_reset = 0;
    for (int p = 0; p < NUM_PORTS; p++) busy_at_reset += outstanding[p];
    check(busy_at_reset != 0, "no traffic in flight at the reset");
    $display("tb_iv_bank: reset at %0d with %0d requests in flight", now, busy_at_reset);
    stim_on = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    pin_reset_model();
    @(posedge clk);
    rst_n <= 1'b1;
    first_cycle_access(1, 1);
    stim_on = 1'b1;
    cycles_stim = cycles_stim + (now - half_stim);
    while (now < cycles_stim) @(posedge clk);
    for (int t = 0; t < TIMEOUT; t++) begin
      @(posedge clk);
      idle = (req_queue.size() == 0) && (answer_queue.size() == 0) && host_idle();
      for (int p = 0; p < NUM_PORTS; p++) idle = idle && (outstanding[p] == 0);
      if (idle) break;
    end
    if (!idle) dump_state();
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(outstanding[p] == 0, $sformatf("port %0d has %0d requests unanswered", p, outstanding[p]
            ));
    end
    if (pf_room_on) pf_room_tests();

    $display("tb_iv_bank: sent %0d %0d %0d %0d, reads %0d, writes %0d, errors answered %0d,",
             count_sent[0], count_sent[1], count_sent[2], count_sent[3], count_reads, count_writes,
             count_error_rsp);
    $display("tb_iv_bank: max latency %0d cycles, error events %0d", max_latency, count_err_events);
    $display("tb_iv_bank: downgrades %0d, invalidates %0d, M answers %0d, snoop writes %0d,",
             cov_downgrade, cov_invalidate, cov_m_data, cov_snoop_write);
    $display("tb_iv_bank: drains %0d, parked on lock %0d, on way %0d, on resources %0d", cov_drain,
             cov_park_lock, cov_park_way, cov_park_res);
    host_report();
    $display("tb_iv_bank: random hash and atomic requests %0d", count_random_hash);
    if (random_hash) check(count_random_hash != 0, "no random hash request sent");
    $display("tb_iv_bank: %0d clean sweeps under traffic, %0d pinned lines met",
             count_traffic_sweeps, count_traffic_pinned);
    check(count_traffic_sweeps != 0, "no clean sweep ran under traffic");
    ras_report();
    if (prefetch_pct > 0) begin
      $display("tb_iv_bank: prefetches offered %0d, taken %0d, read %0d, promoted %0d",
               count_pf_offered, count_pf_taken, count_pf_reads, count_promotes);
      check(count_pf_reads != 0, "no prefetch reached memory");
    end
    $display("tb_iv_bank: pins granted %0d, refused %0d, unpins %0d, unpin errors %0d", cov_pin_ok,
             cov_pin_refused, cov_unpin_ok, cov_unpin_error);
    if (error_count == 0) $display("tb_iv_bank: passed");
    else $fatal(1, "tb_iv_bank: FAIL with %0d errors", error_count);
    $finish;
  end


  // ===========================================================================
  // Prefetches
  // ===========================================================================
  // Random lines under test are offered as prefetches. A prefetch read must
  // be of a line no L1 holds, and a promotion must name an entry whose read
  // went out as a prefetch and was not promoted before. The block stands last
  // so the random streams of the other processes stay as they were.
  assign mem.pf_valid = pf_valid_q;
  assign mem.pf_line  = pf_line_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_valid_q <= 1'b0;
      for (int e = 0; e < MAX_MSHRS; e++) pf_read_open[e] = 1'b0;
    end else begin
      if (pf_valid_q && mem.pf_ready) count_pf_taken++;
      if (!pf_valid_q || mem.pf_ready) begin
        pf_valid_q <= 1'b0;
        if (pf_force) begin
          pf_valid_q <= 1'b1;
          pf_line_q  <= pf_force_line;
          pf_force = 1'b0;
          count_pf_offered++;
        end else if (stim_on && prefetch_pct > 0 && ($urandom % 100) < prefetch_pct) begin
          pf_valid_q <= 1'b1;
          pf_line_q  <= line_addr[$urandom % NUM_LINES];
          count_pf_offered++;
        end
      end

      if (mem.rd_valid && mem.rd_ready) begin
        int lidx;
        lidx = line_index(mem.rd_req.line);
        pf_read_open[mem.rd_req.entry] = mem.rd_req.prefetch;
        if (mem.rd_req.prefetch) begin
          count_pf_reads++;
          check(prefetch_pct > 0 || pf_room_on, "prefetch read with no prefetch offered");
          if (lidx >= 0) pf_fetched[lidx] = 1'b1;
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (lidx >= 0) begin
              check(l1_state[p][lidx] == MESI_I, $sformatf(
                    "prefetch read of line %0d held by port %0d", lidx, p));
            end
          end
        end
      end

      if (mem.promote_valid) begin
        count_promotes++;
        check(pf_read_open[mem.promote_entry], $sformatf(
              "promotion of entry %0d with no prefetch read", mem.promote_entry));
        pf_read_open[mem.promote_entry] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Scrub, error injection, and tag and state errors
  // ===========================================================================
`include "tb_iv_bank_ras.svh"

  // ===========================================================================
  // Sweeps
  // ===========================================================================
`include "tb_iv_bank_sweep.svh"

endmodule
