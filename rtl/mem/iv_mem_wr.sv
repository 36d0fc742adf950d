// -----------------------------------------------------------------------------
// iv_mem_wr.sv : write address and data channels of one master
// -----------------------------------------------------------------------------

module iv_mem_wr
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // write-back beats of the banks whose line maps to this master
    input  logic        [NUM_BANKS-1:0] wb_valid,
    input  iv_wb_beat_t [NUM_BANKS-1:0] wb_beat,
    output logic        [NUM_BANKS-1:0] wb_take,

    // AXI write address and data
    output logic                  awvalid,
    input  logic                  awready,
    output logic [M_AXI_ID_W-1:0] awid,
    output logic [    ADDR_W-1:0] awaddr,
    output logic                  wvalid,
    input  logic                  wready,
    output logic [    BEAT_W-1:0] wdata,
    output logic                  wlast,
    output logic                  wuser
);

  typedef struct packed {
    logic [M_AXI_ID_W-1:0]  id;
    logic [LINE_ADDR_W-1:0] line;
  } aw_entry_t;

  typedef struct packed {
    logic              last;
    logic              poison;
    logic [BEAT_W-1:0] data;
  } w_entry_t;

  localparam int AW_DEPTH = 2;
  localparam int W_DEPTH = 4;
  localparam int BANK_SEL_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  // ---------------------------------------------------------------------------
  // Line arbitration
  // ---------------------------------------------------------------------------
  // A bank wins a whole line. Its first beat pushes the address and the
  // first data beat, and the master then stays with that bank for the
  // second beat, so write data never interleaves.
  logic                         locked;
  logic        [BANK_SEL_W-1:0] lock_bank;
  logic        [ NUM_BANKS-1:0] first_request;
  logic        [ NUM_BANKS-1:0] grant;
  logic                         aw_push_ready;
  logic                         w_push_ready;
  logic                         start;
  logic                         finish;
  iv_wb_beat_t                  taken;
  aw_entry_t                    aw_push;
  w_entry_t                     w_push;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      first_request[b] = wb_valid[b] && !wb_beat[b].beat;
    end
  end

  iv_rr_arb #(
      .N(NUM_BANKS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (first_request),
      .grant  (grant),
      .advance(start)
  );

  assign start  = running && !locked && (|first_request) && aw_push_ready && w_push_ready;
  assign finish = running && locked && wb_valid[lock_bank] && w_push_ready;

  always_comb begin
    wb_take = '0;
    if (start) wb_take = grant;
    else if (finish) wb_take[lock_bank] = 1'b1;
  end

  always_comb begin
    taken = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (wb_take[b]) taken = taken | wb_beat[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
    end else if (start) begin
      locked <= 1'b1;
    end else if (finish) begin
      locked <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (grant[b]) lock_bank <= BANK_SEL_W'(b);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address and data queues
  // ---------------------------------------------------------------------------
  always_comb begin
    aw_push.id   = {2'b00, BANK_W'(0), taken.wb};
    aw_push.line = taken.line;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (grant[b]) aw_push.id[WB_W+:BANK_W] = BANK_W'(b);
    end
    w_push.last   = finish;
    w_push.poison = taken.poison;
    w_push.data   = taken.data;
  end

  aw_entry_t                     aw_head;
  w_entry_t                      w_head;
  logic [$clog2(AW_DEPTH+1)-1:0] unused_aw_count;
  logic [$clog2(W_DEPTH+1)-1:0]  unused_w_count;

  iv_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(start),
      .push_ready(aw_push_ready),
      .push_data (aw_push),
      .pop_valid (awvalid),
      .pop_ready (awready),
      .pop_data  (aw_head),
      .count     (unused_aw_count)
  );

  iv_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(start || finish),
      .push_ready(w_push_ready),
      .push_data (w_push),
      .pop_valid (wvalid),
      .pop_ready (wready),
      .pop_data  (w_head),
      .count     (unused_w_count)
  );

  assign awid   = aw_head.id;
  assign awaddr = {aw_head.line, LINE_OFF_W'(0)};
  assign wdata  = w_head.data;
  assign wlast  = w_head.last;
  assign wuser  = w_head.poison;

endmodule
