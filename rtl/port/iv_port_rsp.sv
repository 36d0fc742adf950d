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
  // Source select
  // ---------------------------------------------------------------------------
  // Sources alternate at response boundaries. A crossbar response is never
  // split, because the engine expects its beats together.
  typedef struct packed {
    logic         from_local;
    iv_rsp_beat_t beat;
  } out_entry_t;

  logic       in_ready;
  logic       mid_response;
  logic       local_turn;
  logic       pick_local;
  logic       in_fire;
  out_entry_t in_entry;
  out_entry_t local_entry;

  assign pick_local = queue_valid && !mid_response && (local_turn || !rsp_valid);
  assign queue_pop  = in_ready && pick_local;
  assign rsp_ready  = in_ready && !pick_local;
  assign in_fire    = queue_pop || (rsp_valid && rsp_ready);

  always_comb begin
    local_entry                 = '0;
    local_entry.from_local      = 1'b1;
    local_entry.beat.id         = queue_id;
    local_entry.beat.opcode     = iv_opcode_e'({1'b0, queue_opcode});
    local_entry.beat.result     = RES_ERROR;
    local_entry.beat.state      = MESI_I;
    local_entry.beat.pin_status = PIN_STATUS_NONE;
    local_entry.beat.last       = 1'b1;
  end

  assign in_entry = pick_local ? local_entry : '{from_local: 1'b0, beat: rsp_beat};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_response <= 1'b0;
      local_turn   <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        mid_response <= !rsp_beat.last;
        if (rsp_beat.last) local_turn <= 1'b1;
      end
      if (queue_pop) local_turn <= 1'b0;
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
  assign id_free_valid      = out_fire && out_entry.beat.last;
  assign id_free            = out_entry.beat.id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        delivered[b] <= id_free_valid && !out_entry.from_local
                      && (out_entry.beat.bank == BANK_W'(b));
      end
    end
  end

endmodule
