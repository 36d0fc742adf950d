// -----------------------------------------------------------------------------
// tb_iv_port.sv : engine port unit bench
// -----------------------------------------------------------------------------

module tb_iv_port;
  import iv_pkg::*;

  localparam int PORT_INDEX = 5;
  localparam int NUM_BANKS = 8;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int VECTORS = 64;
  localparam int REQ_LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  logic block_ready;

  always #5 clk = ~clk;

  logic                      eng_req_valid;
  logic [  ENG_OPCODE_W-1:0] eng_req_opcode;
  logic [          ID_W-1:0] eng_req_id;
  logic [        ADDR_W-1:0] eng_req_addr;
  logic [       TABLE_W-1:0] eng_req_table;
  logic [               3:0] eng_req_atomic_op;
  logic                      eng_req_pin;
  logic [        BEAT_W-1:0] eng_req_data;
  logic                      eng_req_credit;
  logic                      eng_rsp_valid;
  logic                      eng_rsp_ready;
  logic [          ID_W-1:0] eng_rsp_id;
  logic [  ENG_OPCODE_W-1:0] eng_rsp_opcode;
  logic [               3:0] eng_rsp_result;
  logic [               1:0] eng_rsp_state;
  logic [               1:0] eng_rsp_pin_status;
  logic                      eng_rsp_last;
  logic [WORDS_PER_BEAT-1:0] eng_rsp_poison;
  logic [        BEAT_W-1:0] eng_rsp_data;
  logic                      eng_snp_valid;
  logic                      eng_snp_ready;
  logic                      eng_snp_kind;
  logic [   LINE_ADDR_W-1:0] eng_snp_line;
  logic                      eng_snpr_valid;
  logic                      eng_snpr_ready;
  logic [   LINE_ADDR_W-1:0] eng_snpr_line;
  logic [               1:0] eng_snpr_state;
  logic                      eng_snpr_last;
  logic [        BEAT_W-1:0] eng_snpr_data;

  iv_cfg_if cfg ();
  iv_err_if err ();
  iv_port_xbar_if #(.NUM_BANKS(NUM_BANKS)) xbar ();

  iv_port #(
      .PORT_INDEX(PORT_INDEX),
      .NUM_BANKS (NUM_BANKS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .block_ready       (block_ready),
      .eng_req_valid     (eng_req_valid),
      .eng_req_opcode    (eng_req_opcode),
      .eng_req_id        (eng_req_id),
      .eng_req_addr      (eng_req_addr),
      .eng_req_table     (eng_req_table),
      .eng_req_atomic_op (eng_req_atomic_op),
      .eng_req_pin       (eng_req_pin),
      .eng_req_data      (eng_req_data),
      .eng_req_credit    (eng_req_credit),
      .eng_rsp_valid     (eng_rsp_valid),
      .eng_rsp_ready     (eng_rsp_ready),
      .eng_rsp_id        (eng_rsp_id),
      .eng_rsp_opcode    (eng_rsp_opcode),
      .eng_rsp_result    (eng_rsp_result),
      .eng_rsp_state     (eng_rsp_state),
      .eng_rsp_pin_status(eng_rsp_pin_status),
      .eng_rsp_last      (eng_rsp_last),
      .eng_rsp_poison    (eng_rsp_poison),
      .eng_rsp_data      (eng_rsp_data),
      .eng_snp_valid     (eng_snp_valid),
      .eng_snp_ready     (eng_snp_ready),
      .eng_snp_kind      (eng_snp_kind),
      .eng_snp_line      (eng_snp_line),
      .eng_snpr_valid    (eng_snpr_valid),
      .eng_snpr_ready    (eng_snpr_ready),
      .eng_snpr_line     (eng_snpr_line),
      .eng_snpr_state    (eng_snpr_state),
      .eng_snpr_last     (eng_snpr_last),
      .eng_snpr_data     (eng_snpr_data),
      .cfg               (cfg),
      .xbar              (xbar),
      .err               (err)
  );

  // ---------------------------------------------------------------------------
  // Observed traffic
  // ---------------------------------------------------------------------------
  // Hold the current drive until a clock edge with ready high.
  `define WAIT_READY(ready) \
    begin \
      bit seen; \
      do begin \
        #2; \
        seen = (ready); \
        step(); \
      end while (!seen); \
    end

  typedef struct {
    int           cycle;
    int           bank;
    iv_req_beat_t beat;
  } taken_t;

  typedef struct {
    int            cycle;
    iv_err_event_t event_data;
  } error_t;

  int               cycle;
  int               failures;
  int               engine_credits;
  int               credit_pulses;
  int               enq_count;
  int               enq_cycle      [        $];
  taken_t           taken          [        $];
  error_t           errors         [        $];
  iv_rsp_beat_t     responses      [        $];
  int               response_cycle [        $];
  int               deliveries     [NUM_BANKS];
  iv_snp_rsp_beat_t answers        [        $];
  int               answer_cycle   [        $];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk iff rst_n) begin
    if (eng_req_credit) begin
      engine_credits++;
      credit_pulses++;
    end
    if (xbar.req_enq) begin
      enq_count++;
      enq_cycle.push_back(cycle);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (xbar.req_valid[b] && xbar.req_ready[b]) begin
        taken.push_back('{cycle: cycle, bank: b, beat: xbar.req_beat[b]});
      end
      if (xbar.delivered[b]) deliveries[b]++;
    end
    if (err.valid) errors.push_back('{cycle: cycle, event_data: err.event_data});
    if (eng_rsp_valid && eng_rsp_ready) begin
      iv_rsp_beat_t seen;
      seen            = '0;
      seen.id         = eng_rsp_id;
      seen.opcode     = iv_opcode_e'({1'b0, eng_rsp_opcode});
      seen.result     = iv_result_e'(eng_rsp_result);
      seen.state      = iv_mesi_e'(eng_rsp_state);
      seen.pin_status = iv_pin_status_e'(eng_rsp_pin_status);
      seen.last       = eng_rsp_last;
      seen.poison     = eng_rsp_poison;
      seen.data       = eng_rsp_data;
      responses.push_back(seen);
      response_cycle.push_back(cycle);
    end
    if (xbar.snpr_valid && xbar.snpr_ready) begin
      answers.push_back(xbar.snpr_beat);
      answer_cycle.push_back(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic check(input bit condition, input string what);
    if (!condition) begin
      failures++;
      $error("check failed: %s (cycle %0d)", what, cycle);
    end
  endtask

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic idle_engine();
    eng_req_valid     = 1'b0;
    eng_req_opcode    = '0;
    eng_req_id        = '0;
    eng_req_addr      = '0;
    eng_req_table     = '0;
    eng_req_atomic_op = '0;
    eng_req_pin       = 1'b0;
    eng_req_data      = '0;
  endtask

  // Drive one beat for one cycle. With use_credit the beat waits for a credit
  // and spends it; without, it goes out as is.
  task automatic send(input logic [3:0] opcode, input int id, input logic [ADDR_W-1:0] addr,
                      input int table_id = 0, input logic [3:0] atomic_op = 0,
                      input logic [BEAT_W-1:0] data = '0, input bit use_credit = 1);
    if (use_credit) begin
      while (engine_credits == 0) step();
      engine_credits--;
    end
    eng_req_valid     = 1'b1;
    eng_req_opcode    = opcode;
    eng_req_id        = ID_W'(id);
    eng_req_addr      = addr;
    eng_req_table     = TABLE_W'(table_id);
    eng_req_atomic_op = atomic_op;
    eng_req_data      = data;
    step();
    idle_engine();
  endtask

  task automatic xbar_respond(input int bank, input int id, input iv_opcode_e opcode,
                              input int beats, input iv_result_e result = RES_OK);
    for (int i = 0; i < beats; i++) begin
      xbar.rsp_valid       = 1'b1;
      xbar.rsp_beat        = '0;
      xbar.rsp_beat.dst    = SRC_W'(PORT_INDEX);
      xbar.rsp_beat.bank   = BANK_W'(bank);
      xbar.rsp_beat.id     = ID_W'(id);
      xbar.rsp_beat.opcode = opcode;
      xbar.rsp_beat.result = result;
      xbar.rsp_beat.state  = MESI_S;
      xbar.rsp_beat.beat   = 1'(i);
      xbar.rsp_beat.last   = (i == beats - 1);
      xbar.rsp_beat.data   = {8{32'(id * 16 + i)}};
      `WAIT_READY(xbar.rsp_ready)
    end
    xbar.rsp_valid = 1'b0;
  endtask

  // A hash answer as a bank sends it: one beat, state I, payload and version.
  // The port must take it in the cycle it is offered.
  task automatic xbar_hash_respond(input int bank, input int id, input iv_opcode_e opcode,
                                   input iv_result_e result, input logic [63:0] payload,
                                   input logic [31:0] version,
                                   input logic [WORDS_PER_BEAT-1:0] poison = '0,
                                   input iv_pin_status_e pin_status = PIN_STATUS_NONE);
    xbar.rsp_valid                                        = 1'b1;
    xbar.rsp_beat                                         = '0;
    xbar.rsp_beat.dst                                     = SRC_W'(PORT_INDEX);
    xbar.rsp_beat.bank                                    = BANK_W'(bank);
    xbar.rsp_beat.id                                      = ID_W'(id);
    xbar.rsp_beat.opcode                                  = opcode;
    xbar.rsp_beat.result                                  = result;
    xbar.rsp_beat.state                                   = MESI_I;
    xbar.rsp_beat.pin_status                              = pin_status;
    xbar.rsp_beat.last                                    = 1'b1;
    xbar.rsp_beat.poison                                  = poison;
    xbar.rsp_beat.data[HRSP_PAYLOAD_LSB+:64]              = payload;
    xbar.rsp_beat.data[HRSP_VERSION_LSB+:32]              = version;
    #2;
    check(xbar.rsp_ready, $sformatf("hash answer %0d taken when offered", id));
    step();
    xbar.rsp_valid = 1'b0;
  endtask

  function automatic int errors_with(iv_err_code_e code);
    int count = 0;
    foreach (errors[i]) if (errors[i].event_data.code == code) count++;
    return count;
  endfunction

  task automatic wait_quiet(input int cycles = 12);
    step(cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Bucket-line vectors
  // ---------------------------------------------------------------------------
  logic [  3:0] vec_key16[VECTORS];
  logic [  7:0] vec_log2 [VECTORS];
  logic [ 35:0] vec_base [VECTORS];
  logic [127:0] vec_key  [VECTORS];
  logic [ 35:0] vec_line [VECTORS];

  task automatic load_vectors();
    int    fd;
    int    n;
    string header;
    fd = $fopen("dv/tests/cases/port_crc_vectors.txt", "r");
    if (fd == 0) begin
      $fatal(1, "vector file dv/tests/cases/port_crc_vectors.txt not found");
    end
    n = $fgets(header, fd);
    for (int i = 0; i < VECTORS; i++) begin
      n = $fscanf(fd, "%h %h %h %h %h\n", vec_key16[i], vec_log2[i], vec_base[i], vec_key[i],
                  vec_line[i]);
      if (n != 5) $fatal(1, "vector file line %0d unparsed", i + 1);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_credits();
    int start;
    $display("test: credits");

    // nothing while the block initializes, and a beat then is dropped
    step(6);
    check(credit_pulses == 0, "no credit while block_ready is low");
    send(OP_READ_SHARED, 1, 40'h100, .use_credit(0));
    step(REQ_LATENCY + 2);
    check(taken.size() == 0 && enq_count == 0, "beat before block_ready dropped");
    check(errors_with(ERR_NO_CREDIT) == 1, "ERR_NO_CREDIT before block_ready");

    block_ready = 1'b1;
    step(10);
    check(credit_pulses == 4, $sformatf("four credits after block_ready, got %0d", credit_pulses));

    // hold every bank; four beats fill the buffer and take every credit
    xbar.req_ready = '0;
    for (int i = 0; i < 4; i++) send(OP_READ_SHARED, 2 + i, 40'(64 * i), .use_credit(1));
    step(8);
    check(credit_pulses == 4 && engine_credits == 0, "no credit while the buffer is full");

    // a fifth beat has no credit
    send(OP_READ_SHARED, 9, 40'h1000, .use_credit(0));
    step(6);
    check(errors_with(ERR_NO_CREDIT) == 2, "ERR_NO_CREDIT without a credit");
    check(enq_count == 4, "four messages enqueued");

    // one credit back for every slot freed
    start = credit_pulses;
    xbar.req_ready = '1;
    step(8);
    check(taken.size() == 4, $sformatf("four beats taken, got %0d", taken.size()));
    check(credit_pulses - start == 4, "four credits returned after the buffer drained");
    for (int i = 0; i < 4; i++) xbar_respond(i, 2 + i, OP_READ_SHARED, 2);
    eng_rsp_ready = 1'b1;
    wait_quiet();
  endtask

  task automatic test_latency_and_bank();
    int base;
    $display("test: latency and bank independence");
    taken.delete();
    enq_cycle.delete();

    // fixed latency from acceptance to the crossbar
    base = cycle;
    send(OP_READ_UNIQUE, 10, {34'h3, 6'h0});
    step(REQ_LATENCY + 2);
    check(taken.size() == 1, "read taken");
    if (taken.size() == 1) begin
      check(taken[0].cycle - base == REQ_LATENCY, $sformatf(
            "offered %0d cycles after acceptance", taken[0].cycle - base));
      check(enq_cycle[0] == taken[0].cycle - 1, "enqueue notice one cycle before the offer");
      check(taken[0].bank == 3 && taken[0].beat.src == SRC_W'(PORT_INDEX), "bank and source");
    end
    xbar_respond(3, 10, OP_READ_UNIQUE, 2);

    // a request for a busy bank does not block another bank
    taken.delete();
    xbar.req_ready = 8'b1111_1110;
    send(OP_READ_SHARED, 11, {34'h8, 6'h0});
    send(OP_READ_SHARED, 12, {34'h9, 6'h0});
    step(6);
    check(taken.size() == 1 && taken[0].bank == 1, "bank 1 passes a blocked bank 0");
    xbar.req_ready = '1;
    step(2);
    check(taken.size() == 2 && taken[1].bank == 0, "bank 0 drains once ready");
    xbar_respond(0, 11, OP_READ_SHARED, 2);
    xbar_respond(1, 12, OP_READ_SHARED, 2);

    // beats for one bank leave in acceptance order
    taken.delete();
    xbar.req_ready = '0;
    for (int i = 0; i < 4; i++) send(OP_READ_SHARED, 13 + i, {34'h10 + 34'(i * 8), 6'h0});
    step(4);
    xbar.req_ready = '1;
    step(6);
    check(taken.size() == 4, "four beats for bank 0 taken");
    foreach (taken[i]) begin
      check(taken[i].beat.id == ID_W'(13 + i), $sformatf("bank 0 order, position %0d", i));
      if (i > 0) check(taken[i].cycle == taken[i-1].cycle + 1, "one beat per cycle");
    end
    for (int i = 0; i < 4; i++) xbar_respond(0, 13 + i, OP_READ_SHARED, 2);
    wait_quiet();
  endtask

  task automatic test_ids();
    int base_errors;
    int base_deliveries;
    $display("test: request IDs");
    taken.delete();
    responses.delete();

    send(OP_READ_SHARED, 7, {34'h2, 6'h0});
    step(6);
    check(taken.size() == 1, "first request with ID 7 taken");

    // ID 7 in use: dropped with its credit returned
    base_errors = errors_with(ERR_DUP_ID);
    send(OP_READ_SHARED, 7, {34'h12, 6'h0});
    step(6);
    check(taken.size() == 1, "duplicate ID not forwarded");
    check(errors_with(ERR_DUP_ID) == base_errors + 1, "ERR_DUP_ID logged");
    check(engine_credits == 4, "duplicate beat's credit returned");

    // response held by the engine keeps the ID in use
    eng_rsp_ready   = 1'b0;
    base_deliveries = deliveries[2];
    xbar_respond(2, 7, OP_READ_SHARED, 2);
    xbar.rsp_valid = 1'b1;
    #2;
    check(!xbar.rsp_ready, "no response beat taken while both output entries are full");
    xbar.rsp_valid = 1'b0;
    send(OP_READ_SHARED, 7, {34'h22, 6'h0});
    step(4);
    check(errors_with(ERR_DUP_ID) == base_errors + 2, "ID in use until the last beat is taken");
    check(deliveries[2] == base_deliveries, "no delivery before the engine takes the beats");

    eng_rsp_ready = 1'b1;
    step(4);
    check(responses.size() == 2 && responses[1].last && responses[0].id == 7, "response beats");
    check(deliveries[2] == base_deliveries + 1, "one delivery notice to bank 2");

    // reuse after delivery
    send(OP_READ_SHARED, 7, {34'h32, 6'h0});
    step(6);
    check(taken.size() == 2, "ID 7 reused after delivery");
    xbar_respond(2, 7, OP_READ_SHARED, 2);
    wait_quiet();
  endtask

  task automatic test_local_answers();
    int base;
    int base_deliveries;
    $display("test: local answers");
    taken.delete();
    responses.delete();
    errors.delete();

    send(4'd13, 20, 40'h40);
    send(OP_PROBE, 21, 40'h0, .table_id(9));
    send(OP_ATOMIC, 22, 40'h44, .atomic_op(AOP_ADD));
    send(OP_ATOMIC, 23, 40'h48, .atomic_op(4'd12));
    step(8);
    check(taken.size() == 0, "local answers take no bank");
    check(responses.size() == 4, $sformatf("four local answers, got %0d", responses.size()));
    foreach (responses[i]) begin
      check(responses[i].result == RES_ERROR && responses[i].last, "RES_ERROR single beat");
      check(responses[i].id == ID_W'(20 + i), "local answer ID");
    end
    check(errors.size() == 4, "four error events");
    if (errors.size() == 4) begin
      check(errors[0].event_data.code == ERR_BAD_OPCODE, "unknown opcode logged");
      check(errors[1].event_data.code == ERR_TABLE_DISABLED, "disabled table logged");
      check(errors[2].event_data.code == ERR_MISALIGNED, "misaligned atomic logged");
      check(errors[3].event_data.code == ERR_BAD_OPCODE, "bad atomic op logged");
      check(errors[0].event_data.unit == 5'(PORT_INDEX), "error unit is the port");
    end
    check(engine_credits == 4, "local answers return their credits");

    // a held local answer keeps its ID in use
    eng_rsp_ready = 1'b0;
    base = errors_with(ERR_DUP_ID);
    base_deliveries = deliveries.sum();
    send(4'd15, 24, 40'h0);
    step(3);
    send(OP_READ_SHARED, 24, 40'h0);
    step(3);
    check(errors_with(ERR_DUP_ID) == base + 1, "local answer ID held until delivered");
    eng_rsp_ready = 1'b1;
    step(3);
    check(responses.size() == 5 && responses[4].id == 24, "held local answer delivered");
    check(deliveries.sum() == base_deliveries, "local answers give no delivery notice");
    wait_quiet();
  endtask

  task automatic test_write_back();
    $display("test: WriteBack");
    taken.delete();
    enq_cycle.delete();

    // the first beat waits for its second
    send(OP_WRITE_BACK, 30, {34'h5, 6'h0}, .data({8{32'hA0}}));
    step(6);
    check(taken.size() == 0, "first WriteBack beat waits for the second");
    send(4'd0, 0, 40'h0, .data({8{32'hA1}}));
    step(6);
    check(taken.size() == 2, "both WriteBack beats taken");
    check(enq_cycle.size() == 1, "one enqueue notice per WriteBack");
    if (taken.size() == 2 && enq_cycle.size() == 1) begin
      check(enq_cycle[0] == taken[0].cycle - 1, "enqueue notice sent with the second beat");
    end
    if (taken.size() == 2) begin
      check(taken[1].cycle == taken[0].cycle + 1, "WriteBack beats back to back");
      check(!taken[0].beat.last && taken[1].beat.last && taken[1].beat.beat, "beat fields");
      check(taken[1].beat.id == 30 && taken[1].beat.opcode == OP_WRITE_BACK,
            "second beat carries the first beat's header");
      check(taken[1].beat.data == {8{32'hA1}} && taken[0].beat.data == {8{32'hA0}}, "data");
    end

    // duplicate WriteBack: both beats dropped, both credits returned
    send(OP_WRITE_BACK, 30, {34'h5, 6'h0});
    send(OP_WRITE_BACK, 30, {34'h5, 6'h0});
    step(6);
    check(taken.size() == 2, "duplicate WriteBack dropped whole");
    check(engine_credits == 4, "both beats return credits");
    xbar_respond(5, 30, OP_WRITE_BACK, 1);
    wait_quiet();
  endtask

  task automatic test_bucket_index();
    $display("test: bucket index");
    load_vectors();
    taken.delete();
    for (int i = 0; i < VECTORS; i++) begin
      cfg.desc[2].enable         = 1'b1;
      cfg.desc[2].key16          = vec_key16[i][0];
      cfg.desc[2].chain_limit_m1 = 2'(i);
      cfg.desc[2].log2_buckets   = vec_log2[i][4:0];
      cfg.desc[2].base_line      = vec_base[i][LINE_ADDR_W-1:0];
      send(OP_PROBE, 40, 40'h0, .table_id(2), .data({128'h0, vec_key[i]}));
      step(6);
      check(taken.size() == 1, "probe taken");
      if (taken.size() == 1) begin
        check(taken[0].beat.line == vec_line[i][LINE_ADDR_W-1:0], $sformatf(
              "vector %0d bucket line %h, expected %h", i, taken[0].beat.line, vec_line[i]));
        check(taken[0].bank == int'(vec_line[i][BANK_BITS-1:0]), "bank from bucket line");
        check(taken[0].beat.key16 == vec_key16[i][0] && taken[0].beat.chain_limit_m1 == 2'(i),
              "descriptor fields");
        xbar_respond(taken[0].bank, 40, OP_PROBE, 1, RES_MISS);
      end
      taken.delete();
      step(2);
    end
    wait_quiet();
  endtask

  task automatic check_hash_answer(input int index, input int id, input iv_opcode_e opcode,
                                   input iv_result_e result, input logic [63:0] payload,
                                   input logic [31:0] version,
                                   input logic [WORDS_PER_BEAT-1:0] poison = '0,
                                   input iv_pin_status_e pin_status = PIN_STATUS_NONE);
    logic [BEAT_W-1:0] data;
    data                              = '0;
    data[HRSP_PAYLOAD_LSB+:64]        = payload;
    data[HRSP_VERSION_LSB+:32]        = version;
    if (index >= responses.size()) begin
      check(0, $sformatf("answer %0d missing", index));
      return;
    end
    check(responses[index].id == ID_W'(id), $sformatf(
          "answer %0d has ID %0d, expected %0d", index, responses[index].id, id));
    check(responses[index].opcode == opcode && responses[index].result == result &&
          responses[index].state == MESI_I && responses[index].last, $sformatf(
          "answer %0d header", index));
    check(responses[index].pin_status == pin_status && responses[index].poison == poison,
          $sformatf("answer %0d pin status and poison", index));
    check(responses[index].data == data, $sformatf("answer %0d payload and version", index));
  endtask

  task automatic test_hash_order();
    int base_deliveries;
    int offered;
    $display("test: hash answers in issue order");
    cfg.desc[2].enable = 1'b1;
    taken.delete();
    responses.delete();
    response_cycle.delete();
    base_deliveries = deliveries.sum();

    // issue order 1, 2, 3, then a plain read
    send(OP_PROBE, 1, 40'h0, .table_id(2), .data({128'h0, 128'h11}));
    send(OP_INSERT, 2, 40'h0, .table_id(2), .data({128'h0, 128'h22}));
    send(OP_PROBE, 3, 40'h0, .table_id(2), .data({128'h0, 128'h33}));
    send(OP_READ_SHARED, 4, {34'h44, 6'h0});
    step(6);
    check(taken.size() == 4, "four requests taken");

    // younger answers are held, the plain read passes them
    xbar_hash_respond(1, 3, OP_PROBE, RES_HIT, 64'hC3C3_0000_0000_0003, 32'h300,
                      .pin_status(PIN_STATUS_PINNED));
    xbar_hash_respond(2, 2, OP_INSERT, RES_INSERTED, 64'h0, 32'h201, .poison(4'b0010));
    step(4);
    check(responses.size() == 0, "no hash answer ahead of the oldest");
    xbar_respond(4, 4, OP_READ_SHARED, 2);
    step(4);
    check(responses.size() == 2 && responses[0].id == 4 && responses[1].id == 4,
          "plain read not held behind hash answers");

    // the oldest releases the rest, in issue order
    xbar_hash_respond(3, 1, OP_PROBE, RES_MISS, 64'h0, 32'h100);
    step(6);
    check(responses.size() == 5, $sformatf("five beats delivered, got %0d", responses.size()));
    check_hash_answer(2, 1, OP_PROBE, RES_MISS, 64'h0, 32'h100);
    check_hash_answer(3, 2, OP_INSERT, RES_INSERTED, 64'h0, 32'h201, .poison(4'b0010));
    check_hash_answer(4, 3, OP_PROBE, RES_HIT, 64'hC3C3_0000_0000_0003, 32'h300,
                      .pin_status(PIN_STATUS_PINNED));
    if (response_cycle.size() == 5) begin
      check(response_cycle[3] == response_cycle[2] + 1 &&
            response_cycle[4] == response_cycle[3] + 1, "held answers leave back to back");
    end
    check(deliveries.sum() == base_deliveries + 1, "only the plain read gives a delivery notice");

    // the oldest answer passes straight through, as fast as a plain answer
    responses.delete();
    response_cycle.delete();
    send(OP_READ_SHARED, 5, {34'h45, 6'h0});
    send(OP_PROBE, 6, 40'h0, .table_id(2), .data({128'h0, 128'h66}));
    step(6);
    offered = cycle;
    xbar_respond(5, 5, OP_READ_SHARED, 1);
    step(4);
    check(responses.size() == 1, "plain answer delivered");
    if (responses.size() == 1) offered = response_cycle[0] - offered;
    responses.delete();
    response_cycle.delete();
    base_deliveries = cycle;
    xbar_hash_respond(6, 6, OP_PROBE, RES_HIT, 64'h6, 32'h6);
    step(4);
    check(responses.size() == 1, "oldest hash answer delivered");
    if (responses.size() == 1) begin
      check(response_cycle[0] - base_deliveries == offered, $sformatf(
            "oldest hash answer took %0d cycles, a plain answer %0d",
            response_cycle[0] - base_deliveries, offered));
    end

    // engine backpressure: hash answers are still taken while the output is full
    responses.delete();
    for (int i = 0; i < 4; i++) begin
      send(OP_DELETE, 8 + i, 40'h0, .table_id(2), .data({128'h0, 128'(i)}));
    end
    step(6);
    eng_rsp_ready = 1'b0;
    for (int i = 3; i >= 0; i--) begin
      xbar_hash_respond(i, 8 + i, OP_DELETE, RES_HIT, 64'(i), 32'(i));
    end
    step(4);
    check(responses.size() == 0, "nothing taken while the engine is not ready");
    eng_rsp_ready = 1'b1;
    step(8);
    check(responses.size() == 4, "four delete answers delivered");
    for (int i = 0; i < 4; i++) check_hash_answer(i, 8 + i, OP_DELETE, RES_HIT, 64'(i), 32'(i));
    wait_quiet();
  endtask

  task automatic test_snoops();
    $display("test: snoops");
    answers.delete();
    answer_cycle.delete();
    xbar.snp_valid = 1'b1;
    xbar.snp       = '{bank: 3'd1, line: 34'h1234, kind: SNP_DOWNGRADE};
    eng_snp_ready  = 1'b1;
    `WAIT_READY(xbar.snp_ready)
    xbar.snp_valid = 1'b0;
    step(2);

    // M answer with a gap between its beats leaves back to back
    eng_snpr_valid = 1'b1;
    eng_snpr_line  = 34'h1234;
    eng_snpr_state = MESI_M;
    eng_snpr_last  = 1'b0;
    eng_snpr_data  = {8{32'hB0}};
    `WAIT_READY(eng_snpr_ready)
    eng_snpr_valid = 1'b0;
    step(3);
    check(answers.size() == 0, "answer held until its last beat");
    eng_snpr_valid = 1'b1;
    eng_snpr_last  = 1'b1;
    eng_snpr_data  = {8{32'hB1}};
    `WAIT_READY(eng_snpr_ready)
    eng_snpr_valid = 1'b0;
    step(4);
    check(answers.size() == 2, "two answer beats");
    if (answers.size() == 2) begin
      check(answer_cycle[1] == answer_cycle[0] + 1, "answer beats back to back");
      check(answers[0].port == PORT_W'(PORT_INDEX) && answers[0].line == 34'h1234, "answer port");
      check(!answers[0].beat && answers[1].beat && answers[1].last, "answer beat fields");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    failures       = 0;
    engine_credits = 0;
    credit_pulses  = 0;
    enq_count      = 0;
    cycle          = 0;
    foreach (deliveries[b]) deliveries[b] = 0;
    idle_engine();
    rst_n           = 1'b0;
    block_ready     = 1'b0;
    eng_rsp_ready   = 1'b1;
    eng_snp_ready   = 1'b0;
    eng_snpr_valid  = 1'b0;
    eng_snpr_line   = '0;
    eng_snpr_state  = '0;
    eng_snpr_last   = 1'b0;
    eng_snpr_data   = '0;
    cfg.desc        = '0;
    cfg.part_mask   = '0;
    cfg.req_class   = '0;
    cfg.quota       = '0;
    cfg.pf_enable   = 1'b0;
    cfg.pf_distance = '0;
    cfg.ovf_reset   = '0;
    xbar.req_ready  = '1;
    xbar.rsp_valid  = 1'b0;
    xbar.rsp_beat   = '0;
    xbar.snp_valid  = 1'b0;
    xbar.snp        = '0;
    xbar.snpr_ready = 1'b1;
    xbar.settled    = '0;
    xbar.done       = '0;
    xbar.group_quiet  = '1;
    xbar.pin_quiet    = '1;
    xbar.update_quiet = '1;
    step(4);
    rst_n = 1'b1;

    test_credits();
    test_latency_and_bank();
    test_ids();
    test_local_answers();
    test_write_back();
    test_bucket_index();
    test_hash_order();
    test_snoops();

    if (failures == 0) $display("tb_iv_port passed");
    else $error("port bench: %0d failures", failures);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "port bench timed out");
  end

endmodule

`undef WAIT_READY
