// -----------------------------------------------------------------------------
// iv_port_accept.sv : request acceptance, credits and request IDs
// -----------------------------------------------------------------------------

module iv_port_accept
  import iv_pkg::*;
#(
    parameter int PORT_INDEX = 0,
    parameter int SLOTS      = REQ_CREDITS
) (
    input logic clk,
    input logic rst_n,
    input logic block_ready,

    // engine request pins
    input  logic                    eng_req_valid,
    input  logic [ENG_OPCODE_W-1:0] eng_req_opcode,
    input  logic [        ID_W-1:0] eng_req_id,
    input  logic [      ADDR_W-1:0] eng_req_addr,
    input  logic [     TABLE_W-1:0] eng_req_table,
    input  logic [ ATOMIC_OP_W-1:0] eng_req_atomic_op,
    input  logic                    eng_req_pin,
    output logic                    eng_req_credit,
    input  logic                    table_enable,

    // beat taken into the request path, header as the address stage sees it
    output logic                    take,
    output logic                    take_beat,
    output logic                    take_last,
    output logic [        ID_W-1:0] take_id,
    output logic [ENG_OPCODE_W-1:0] take_opcode,
    output logic [      ADDR_W-1:0] take_addr,
    output logic [     TABLE_W-1:0] take_table,
    output logic [ ATOMIC_OP_W-1:0] take_atomic_op,
    output logic                    take_pin,

    // locally answered requests, one cycle after acceptance
    output logic                    local_valid,
    output logic [        ID_W-1:0] local_id,
    output logic [ENG_OPCODE_W-1:0] local_opcode,

    // slots and answers that give a credit back
    input logic [$clog2(SLOTS+1)-1:0] slots_freed,
    input logic                       local_freed,

    // request ID release when the engine takes the last response beat
    input logic            id_free_valid,
    input logic [ID_W-1:0] id_free,

    // state seen by the checker
    output logic [$clog2(SLOTS+1)-1:0] engine_credits,
    output logic [$clog2(SLOTS+1)-1:0] return_pending,
    output logic [        NUM_IDS-1:0] id_in_use,

    // error event
    output logic          err_valid,
    output iv_err_event_t err_event
);

  localparam int CREDIT_W = $clog2(SLOTS + 1);
  localparam int SUM_W = CREDIT_W + 2;
  localparam logic [ATOMIC_OP_W-1:0] ATOMIC_OP_MAX = AOP_UMAX;

  // ---------------------------------------------------------------------------
  // Opcode checks
  // ---------------------------------------------------------------------------
  logic opcode_unknown;
  logic opcode_hash;
  logic opcode_atomic;
  logic opcode_write_back;
  logic table_off;
  logic atomic_op_bad;
  logic atomic_misaligned;
  logic answer_locally;
  iv_err_code_e local_code;

  assign opcode_unknown    = eng_req_opcode > ENG_OPCODE_MAX;
  assign opcode_hash       = is_hash_op(OPCODE_W'(eng_req_opcode));
  assign opcode_atomic     = eng_req_opcode == 4'(OP_ATOMIC);
  assign opcode_write_back = eng_req_opcode == 4'(OP_WRITE_BACK);
  assign table_off         = opcode_hash && !table_enable;
  assign atomic_op_bad     = opcode_atomic && (eng_req_atomic_op > ATOMIC_OP_MAX);
  assign atomic_misaligned = opcode_atomic && (eng_req_addr[2:0] != 3'b000);
  assign answer_locally    = opcode_unknown || table_off || atomic_op_bad || atomic_misaligned;

  always_comb begin
    if (opcode_unknown || atomic_op_bad) local_code = ERR_BAD_OPCODE;
    else if (table_off) local_code = ERR_TABLE_DISABLED;
    else local_code = ERR_MISALIGNED;
  end

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  // A WriteBack's second beat is the next credited beat after its first one.
  // It is taken with the first beat's header and dropped whenever the first
  // beat was dropped.
  logic               wb_second;
  logic               wb_dropped;
  logic [   ID_W-1:0] wb_id;
  logic [ ADDR_W-1:0] wb_addr;
  logic [TABLE_W-1:0] wb_table;
  logic               wb_pin;

  logic               credited;
  logic               no_credit;
  logic               id_busy;
  logic               first_beat;
  logic               duplicate;
  logic               accept_local;
  logic               accept_path;
  logic               second_take;
  logic               second_drop;

  assign credited     = eng_req_valid && block_ready && (engine_credits != '0);
  assign no_credit    = eng_req_valid && !credited;
  assign first_beat   = credited && !wb_second;

  // an ID whose last beat is taken in this cycle is still in use
  assign id_busy      = id_in_use[eng_req_id];

  assign duplicate    = first_beat && id_busy;
  assign accept_local = first_beat && !id_busy && answer_locally;
  assign accept_path  = first_beat && !id_busy && !answer_locally;
  assign second_take  = credited && wb_second && !wb_dropped;
  assign second_drop  = credited && wb_second && wb_dropped;

  assign take         = accept_path || second_take;
  assign take_beat    = second_take;
  assign take_last    = second_take || !opcode_write_back;

  always_comb begin
    if (second_take) begin
      take_id        = wb_id;
      take_opcode    = 4'(OP_WRITE_BACK);
      take_addr      = wb_addr;
      take_table     = wb_table;
      take_atomic_op = '0;
      take_pin       = wb_pin;
    end else begin
      take_id        = eng_req_id;
      take_opcode    = eng_req_opcode;
      take_addr      = eng_req_addr;
      take_table     = eng_req_table;
      take_atomic_op = eng_req_atomic_op;
      take_pin       = eng_req_pin;
    end
  end

  // WriteBack second-beat tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_second  <= 1'b0;
      wb_dropped <= 1'b0;
    end else if (credited) begin
      if (wb_second) begin
        wb_second  <= 1'b0;
        wb_dropped <= 1'b0;
      end else if (opcode_write_back) begin
        wb_second  <= 1'b1;
        wb_dropped <= id_busy;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat && opcode_write_back) begin
      wb_id    <= eng_req_id;
      wb_addr  <= eng_req_addr;
      wb_table <= eng_req_table;
      wb_pin   <= eng_req_pin;
    end
  end

  // ---------------------------------------------------------------------------
  // Request IDs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_in_use <= '0;
    end else begin
      if (id_free_valid) id_in_use[id_free] <= 1'b0;
      if (accept_path || accept_local) id_in_use[eng_req_id] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // A credit pulsed in one cycle can be spent from the next cycle on.
  logic             credit_send;
  logic [SUM_W-1:0] returned;

  assign credit_send = block_ready && (return_pending != '0);
  assign returned = SUM_W'(slots_freed) + SUM_W'(local_freed) + SUM_W'(duplicate)
                  + SUM_W'(second_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_credits <= '0;
      return_pending <= CREDIT_W'(SLOTS);
      eng_req_credit <= 1'b0;
    end else begin
      engine_credits <= engine_credits + CREDIT_W'(eng_req_credit) - CREDIT_W'(credited);
      return_pending <= CREDIT_W'(SUM_W'(return_pending) + returned - SUM_W'(credit_send));
      eng_req_credit <= credit_send;
    end
  end

  // ---------------------------------------------------------------------------
  // Local answers and error events
  // ---------------------------------------------------------------------------
  // Every error comes from the one beat seen in a cycle, so events never
  // coincide and need no queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_valid <= 1'b0;
      err_valid   <= 1'b0;
    end else begin
      local_valid <= accept_local;
      err_valid   <= no_credit || duplicate || accept_local;
    end
  end

  always_ff @(posedge clk) begin
    local_id             <= eng_req_id;
    local_opcode         <= eng_req_opcode;
    err_event.unit       <= 5'(PORT_INDEX);
    err_event.addr       <= eng_req_addr;
    err_event.info       <= {eng_req_atomic_op, eng_req_opcode, 3'b000, eng_req_id};
    err_event.count_only <= 1'b0;
    if (no_credit) err_event.code <= ERR_NO_CREDIT;
    else if (duplicate) err_event.code <= ERR_DUP_ID;
    else err_event.code <= local_code;
  end

endmodule
