// -----------------------------------------------------------------------------
// iv_port_rsp.sv : response merge and engine output register
// -----------------------------------------------------------------------------

module iv_port_rsp
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int SLOTS     = REQ_CREDITS
) (
    input logic clk,
    input logic rst_n,

    // responses from the crossbar
    input  logic         rsp_valid,
    input  iv_rsp_beat_t rsp_beat,
    output logic         rsp_ready,

    // hash operations taken into the request path, in issue order, those
    // whose answers may leave, and those settled, for an answer that waits
    // for its bank's notice
    input logic               hash_issue,
    input logic [   ID_W-1:0] hash_issue_id,
    input logic [NUM_IDS-1:0] answer_ok,
    input logic [NUM_IDS-1:0] answer_settled,

    // locally answered requests
    input  logic                       local_valid,
    input  logic [           ID_W-1:0] local_id,
    input  logic [   ENG_OPCODE_W-1:0] local_opcode,
    output logic                       local_freed,
    output logic                       local_overflow,
    output logic [$clog2(SLOTS+1)-1:0] local_count,

    // engine response pins
    output logic                      eng_rsp_valid,
    input  logic                      eng_rsp_ready,
    output logic [          ID_W-1:0] eng_rsp_id,
    output logic [  ENG_OPCODE_W-1:0] eng_rsp_opcode,
    output logic [      RESULT_W-1:0] eng_rsp_result,
    output logic [        MESI_W-1:0] eng_rsp_state,
    output logic [  PIN_STATUS_W-1:0] eng_rsp_pin_status,
    output logic                      eng_rsp_last,
    output logic [WORDS_PER_BEAT-1:0] eng_rsp_poison,
    output logic [        BEAT_W-1:0] eng_rsp_data,

    // request ID release and delivery notices
    output logic                 id_free_valid,
    output logic [     ID_W-1:0] id_free,
    output logic [NUM_BANKS-1:0] delivered
);

  localparam int LOCAL_W = ID_W + ENG_OPCODE_W;
  localparam int ORDER_CNT_W = $clog2(NUM_IDS + 1);

  // ---------------------------------------------------------------------------
  // Local answer queue
  // ---------------------------------------------------------------------------
  // Every local answer holds a request credit until it leaves this queue, so
  // a queue of one entry per credit never fills.
  logic                    queue_push_ready;
  logic                    queue_valid;
  logic                    queue_pop;
  logic [        ID_W-1:0] queue_id;
  logic [ENG_OPCODE_W-1:0] queue_opcode;

  iv_fifo #(
      .WIDTH(LOCAL_W),
      .DEPTH(SLOTS)
  ) u_local_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(local_valid),
      .push_ready(queue_push_ready),
      .push_data ({local_id, local_opcode}),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  ({queue_id, queue_opcode}),
      .count     (local_count)
  );

  assign local_overflow = local_valid && !queue_push_ready;
  assign local_freed    = queue_pop;

  // ---------------------------------------------------------------------------
  // Hash issue order
  // ---------------------------------------------------------------------------
  // A port has at most one hash operation per request ID in flight, so a
  // queue of one entry per ID never fills.
  logic                   order_valid;
  logic [       ID_W-1:0] order_id;
  logic                   order_pop;
  // Room and occupancy are read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   order_push_ready;
  logic [ORDER_CNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  iv_fifo #(
      .WIDTH(ID_W),
      .DEPTH(NUM_IDS)
  ) u_order_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hash_issue),
      .push_ready(order_push_ready),
      .push_data (hash_issue_id),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_id),
      .count     (order_count)
  );

  // ---------------------------------------------------------------------------
  // Holding slots
  // ---------------------------------------------------------------------------
  // A hash answer that is not the oldest of the port waits here, one slot per
  // request ID. The crossbar is never stalled by a held answer.
  typedef struct packed {
    iv_opcode_e                opcode;
    iv_result_e                result;
    iv_pin_status_e            pin_status;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [HRSP_DATA_W-1:0]    data;
  } held_rsp_t;

  logic [NUM_IDS-1:0] held_notice;

  logic      [NUM_IDS-1:0] held;
  held_rsp_t               held_rsp      [NUM_IDS];
  held_rsp_t               release_rsp;
  logic                    rsp_hash;
  logic                    rsp_oldest;
  logic                    release_valid;
  logic                    hold_write;

  assign rsp_hash      = is_hash_op(rsp_beat.opcode);
  assign rsp_oldest    = order_valid && (rsp_beat.id == order_id) &&
      (rsp_beat.held ? answer_settled[order_id] : answer_ok[order_id]);
  assign release_valid = order_valid && held[order_id] &&
      (held_notice[order_id] ? answer_settled[order_id] : answer_ok[order_id]);
  assign release_rsp   = held_rsp[order_id];

  // ---------------------------------------------------------------------------
  // Source select
  // ---------------------------------------------------------------------------
  // Local answers alternate with the rest at response boundaries. A released
  // answer goes ahead of the crossbar, which is bounded by the slots held. A
  // crossbar response is never split, because the engine expects its beats
  // together.
  typedef struct packed {
    logic         counted;
    iv_rsp_beat_t beat;
  } out_entry_t;

  logic       in_ready;
  logic       mid_response;
  logic       local_turn;
  logic       xbar_direct;
  logic       pick_local;
  logic       pick_release;
  logic       pick_xbar;
  logic       release_fire;
  logic       xbar_fire;
  logic       in_fire;
  out_entry_t in_entry;
  out_entry_t local_entry;
  out_entry_t release_entry;

  assign xbar_direct  = rsp_valid && (!rsp_hash || rsp_oldest);
  assign pick_local   = queue_valid && !mid_response &&
      (local_turn || !(release_valid || xbar_direct));
  assign pick_release = release_valid && !mid_response && !pick_local;
  assign pick_xbar    = xbar_direct && !pick_local && !pick_release;

  assign queue_pop    = in_ready && pick_local;
  assign release_fire = in_ready && pick_release;
  assign xbar_fire    = in_ready && pick_xbar;
  assign in_fire      = queue_pop || release_fire || xbar_fire;

  assign hold_write = rsp_valid && rsp_hash && !xbar_fire;
  assign rsp_ready  = xbar_fire || hold_write;
  assign order_pop  = release_fire || (xbar_fire && rsp_hash);

  always_comb begin
    local_entry                 = '0;
    local_entry.beat.id         = queue_id;
    local_entry.beat.opcode     = iv_opcode_e'({1'b0, queue_opcode});
    local_entry.beat.result     = RES_ERROR;
    local_entry.beat.state      = MESI_I;
    local_entry.beat.pin_status = PIN_STATUS_NONE;
    local_entry.beat.last       = 1'b1;
  end

  always_comb begin
    release_entry                            = '0;
    release_entry.beat.id                    = order_id;
    release_entry.beat.opcode                = release_rsp.opcode;
    release_entry.beat.result                = release_rsp.result;
    release_entry.beat.state                 = MESI_I;
    release_entry.beat.pin_status            = release_rsp.pin_status;
    release_entry.beat.last                  = 1'b1;
    release_entry.beat.poison                = release_rsp.poison;
    release_entry.beat.data[HRSP_DATA_W-1:0] = release_rsp.data;
  end

  // Only crossbar answers other than hash answers are counted for the
  // snoop-after-response rule.
  always_comb begin
    if (pick_local) in_entry = local_entry;
    else if (pick_release) in_entry = release_entry;
    else in_entry = '{counted: !rsp_hash, beat: rsp_beat};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_response <= 1'b0;
      local_turn   <= 1'b0;
    end else begin
      if (xbar_fire) begin
        mid_response <= !rsp_beat.last;
        if (rsp_beat.last) local_turn <= 1'b1;
      end
      if (release_fire) local_turn <= 1'b1;
      if (queue_pop) local_turn <= 1'b0;
    end
  end

  // held flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (release_fire) held[order_id] <= 1'b0;
      if (hold_write) held[rsp_beat.id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_write) begin
      held_notice[rsp_beat.id]         <= rsp_beat.held;
      held_rsp[rsp_beat.id].opcode     <= rsp_beat.opcode;
      held_rsp[rsp_beat.id].result     <= rsp_beat.result;
      held_rsp[rsp_beat.id].pin_status <= rsp_beat.pin_status;
      held_rsp[rsp_beat.id].poison     <= rsp_beat.poison;
      held_rsp[rsp_beat.id].data       <= rsp_beat.data[HRSP_DATA_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Output register with skid entry
  // ---------------------------------------------------------------------------
  // The skid entry keeps the input ready a register, not a path from the
  // engine's ready pin.
  logic       out_valid;
  logic       skid_valid;
  logic       out_fire;
  logic       out_load;
  out_entry_t out_entry;
  out_entry_t skid_entry;

  assign in_ready = !skid_valid;
  assign out_fire = out_valid && eng_rsp_ready;
  assign out_load = !out_valid || eng_rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_load) begin
      out_valid  <= skid_valid || in_fire;
      skid_valid <= 1'b0;
    end else if (in_fire) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      if (skid_valid) out_entry <= skid_entry;
      else if (in_fire) out_entry <= in_entry;
    end else if (in_fire) begin
      skid_entry <= in_entry;
    end
  end

  assign eng_rsp_valid      = out_valid;
  assign eng_rsp_id         = out_entry.beat.id;
  assign eng_rsp_opcode     = out_entry.beat.opcode[ENG_OPCODE_W-1:0];
  assign eng_rsp_result     = out_entry.beat.result;
  assign eng_rsp_state      = out_entry.beat.state;
  assign eng_rsp_pin_status = out_entry.beat.pin_status;
  assign eng_rsp_last       = out_entry.beat.last;
  assign eng_rsp_poison     = out_entry.beat.poison;
  assign eng_rsp_data       = out_entry.beat.data;

  // ---------------------------------------------------------------------------
  // ID release and delivery notice
  // ---------------------------------------------------------------------------
  // The notice is registered, so a bank sees a delivery one cycle late and
  // can only hold a snoop back longer.
  assign id_free_valid = out_fire && out_entry.beat.last;
  assign id_free       = out_entry.beat.id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        delivered[b] <= id_free_valid && out_entry.counted && (out_entry.beat.bank == BANK_W'(b));
      end
    end
  end

endmodule
