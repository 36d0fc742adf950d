// -----------------------------------------------------------------------------
// iv_io_req.sv : host line operation buffer, request IDs and answers
// -----------------------------------------------------------------------------

module iv_io_req
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int SLOTS     = 8,
    parameter int BURSTS    = 8,
    parameter int LINES     = 16
) (
    input logic clk,
    input logic rst_n,

    // read line operations
    input  logic                     rd_valid,
    output logic                     rd_ready,
    input  logic [  LINE_ADDR_W-1:0] rd_line,
    input  logic [$clog2(LINES)-1:0] rd_slot,

    // write line operations
    input  logic                      wr_valid,
    output logic                      wr_ready,
    input  logic [   LINE_ADDR_W-1:0] wr_line,
    input  logic [      2*BEAT_W-1:0] wr_data,
    input  logic [    LINE_BYTES-1:0] wr_strobe,
    input  logic [$clog2(BURSTS)-1:0] wr_burst,

    // offer to the crossbar
    output logic         [NUM_BANKS-1:0] req_valid,
    output iv_req_beat_t [NUM_BANKS-1:0] req_beat,
    input  logic         [NUM_BANKS-1:0] req_ready,
    output logic                         req_enq,
    output logic         [   BANK_W-1:0] req_enq_bank,

    // answers from the crossbar, destination and grant fields unused
    input logic rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_rsp_beat_t rsp_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 rsp_ready,
    output logic [NUM_BANKS-1:0] delivered,

    // read answers
    output logic                      fill_valid,
    output logic [ $clog2(LINES)-1:0] fill_slot,
    output logic                      fill_beat,
    output logic                      fill_last,
    output logic                      fill_error,
    output logic [WORDS_PER_BEAT-1:0] fill_poison,
    output logic [        BEAT_W-1:0] fill_data,

    // write acknowledges
    output logic                      ack_valid,
    output logic [$clog2(BURSTS)-1:0] ack_burst,
    output logic                      ack_error,

    // checker taps
    output logic [    NUM_IDS-1:0] id_busy,
    output logic                   take,
    output logic [       ID_W-1:0] take_id,
    output logic [NUM_IDS-1:0]     id_write
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int CTX_W = ($clog2(LINES) > $clog2(BURSTS)) ? $clog2(LINES) : $clog2(BURSTS);

  // ===========================================================================
  // Issue choice
  // ===========================================================================
  // One line operation enters per cycle. Reads and writes take turns when
  // both wait. The write side's ready depends on no write input, because it
  // gates WREADY.
  logic [ SLOTS-1:0] slot_valid;
  logic              slot_free_any;
  logic [SLOT_W-1:0] slot_free;
  logic              id_free_any;
  logic [  ID_W-1:0] id_free;
  logic              room;
  logic              turn_write;
  logic              wr_take;
  logic              rd_take;

  assign room     = slot_free_any && id_free_any;
  assign wr_ready = room && (turn_write || !rd_valid);
  assign wr_take  = wr_valid && wr_ready;
  assign rd_ready = room && !wr_take;
  assign rd_take  = rd_valid && rd_ready;
  assign take     = wr_take || rd_take;
  assign take_id  = id_free;

  always_ff @(posedge clk) begin
    if (!rst_n) turn_write <= 1'b0;
    else if (wr_take) turn_write <= 1'b0;
    else if (rd_take) turn_write <= 1'b1;
  end

  always_comb begin
    slot_free     = '0;
    slot_free_any = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid[s]) begin
        slot_free     = SLOT_W'(s);
        slot_free_any = 1'b1;
      end
    end
  end

  always_comb begin
    id_free     = '0;
    id_free_any = 1'b0;
    for (int i = NUM_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_free     = ID_W'(i);
        id_free_any = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Operation slots
  // ===========================================================================
  logic [LINE_ADDR_W-1:0] take_line;
  logic [  BANK_BITS-1:0] take_bank;

  assign take_line    = wr_take ? wr_line : rd_line;
  assign take_bank    = take_line[BANK_BITS-1:0];
  assign req_enq      = take;
  assign req_enq_bank = BANK_W'(take_bank);

  logic [SLOTS-1:0]                   slot_write;
  logic [SLOTS-1:0]                   slot_second;
  logic [SLOTS-1:0][BANK_BITS-1:0]    slot_bank;
  logic [SLOTS-1:0][ID_W-1:0]         slot_id;
  logic [SLOTS-1:0][LINE_ADDR_W-1:0]  slot_line;
  logic [SLOTS-1:0][2*BEAT_W-1:0]     slot_data;
  logic [SLOTS-1:0][LINE_BYTES-1:0]   slot_strobe;
  logic [SLOTS-1:0][SLOTS-1:0]        older;
  logic [SLOTS-1:0]                   slot_pop;
  logic [SLOTS-1:0]                   slot_step;

  // ---------------------------------------------------------------------------
  // Per-bank oldest slot
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][SLOTS-1:0] oldest;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < SLOTS; i++) begin
        logic candidate;
        logic blocked;
        candidate = slot_valid[i] && (slot_bank[i] == BANK_BITS'(b));
        blocked   = 1'b0;
        for (int j = 0; j < SLOTS; j++) begin
          if (j != i) begin
            blocked = blocked || (slot_valid[j] && (slot_bank[j] == BANK_BITS'(b)) && older[j][i]);
          end
        end
        oldest[b][i] = candidate && !blocked;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      req_valid[b] = |oldest[b];
      req_beat[b]  = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (oldest[b][i]) begin
          req_beat[b].src    = SRC_IO;
          req_beat[b].id     = slot_id[i];
          req_beat[b].opcode = slot_write[i] ? OP_IO_WRITE : OP_IO_READ;
          req_beat[b].line   = slot_line[i];
          req_beat[b].beat   = slot_second[i];
          req_beat[b].last   = !slot_write[i] || slot_second[i];
          req_beat[b].strobe = slot_second[i] ? slot_strobe[i][BEAT_BYTES+:BEAT_BYTES]
                                              : slot_strobe[i][BEAT_BYTES-1:0];
          req_beat[b].data   = slot_second[i] ? slot_data[i][BEAT_W+:BEAT_W]
                                              : slot_data[i][BEAT_W-1:0];
        end
      end
    end
  end

  always_comb begin
    slot_pop  = '0;
    slot_step = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (req_valid[b] && req_ready[b]) begin
        for (int i = 0; i < SLOTS; i++) begin
          if (oldest[b][i] && slot_write[i] && !slot_second[i]) slot_step[i] = 1'b1;
          else if (oldest[b][i]) slot_pop[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid  <= '0;
      slot_second <= '0;
      older       <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_pop[i]) slot_valid[i] <= 1'b0;
        if (slot_step[i]) slot_second[i] <= 1'b1;
      end
      if (take) begin
        slot_valid[slot_free]  <= 1'b1;
        slot_second[slot_free] <= 1'b0;
        for (int j = 0; j < SLOTS; j++) begin
          older[slot_free][j] <= 1'b0;
          if (j != int'(slot_free)) older[j][slot_free] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      slot_write[slot_free]  <= wr_take;
      slot_bank[slot_free]   <= take_bank;
      slot_id[slot_free]     <= id_free;
      slot_line[slot_free]   <= take_line;
      slot_data[slot_free]   <= wr_take ? wr_data : '0;
      slot_strobe[slot_free] <= wr_take ? wr_strobe : '0;
    end
  end

  // ===========================================================================
  // Request IDs and answers
  // ===========================================================================
  // Room for every answer is reserved before its operation is issued, so
  // answers are always taken.
  logic [NUM_IDS-1:0][CTX_W-1:0] id_context;
  logic                          rsp_write;
  logic [          CTX_W-1:0]    rsp_context;
  logic                          rsp_done;

  assign rsp_ready   = 1'b1;
  assign rsp_write   = id_write[rsp_beat.id];
  assign rsp_context = id_context[rsp_beat.id];
  assign rsp_done    = rsp_valid && rsp_beat.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      if (rsp_done) id_busy[rsp_beat.id] <= 1'b0;
      if (take) id_busy[id_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      id_write[id_free]   <= wr_take;
      id_context[id_free] <= wr_take ? CTX_W'(wr_burst) : CTX_W'(rd_slot);
    end
  end

  assign fill_valid  = rsp_valid && !rsp_write;
  assign fill_slot   = $clog2(LINES)'(rsp_context);
  assign fill_beat   = rsp_beat.beat;
  assign fill_last   = rsp_beat.last;
  assign fill_error  = rsp_beat.result != RES_OK;
  assign fill_poison = rsp_beat.poison;
  assign fill_data   = rsp_beat.data;

  assign ack_valid   = rsp_done && rsp_write;
  assign ack_burst   = $clog2(BURSTS)'(rsp_context);
  assign ack_error   = rsp_beat.result != RES_OK;

  // ---------------------------------------------------------------------------
  // Delivery notices
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        delivered[b] <= rsp_done && (rsp_beat.bank == BANK_W'(b));
      end
    end
  end

endmodule
