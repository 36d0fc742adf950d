// -----------------------------------------------------------------------------
// iv_bank_arrays.sv : tag and state arrays with init sweep
// -----------------------------------------------------------------------------

module iv_bank_arrays
  import iv_pkg::*;
#(
    parameter int NUM_SETS    = 256,
    parameter int TAG_ROW_W   = 400,
    parameter int STATE_ROW_W = 544,
    parameter int PLRU_W      = 15
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,
    // init_done as it will be in the next cycle
    output logic init_next,

    // lookup read at issue, state row in B1 and tag row in B2
    input  logic                        rd_en,
    input  logic [$clog2(NUM_SETS)-1:0] rd_set,
    output logic [       TAG_ROW_W-1:0] tag_row,
    output logic [     STATE_ROW_W-1:0] state_row,
    output logic [          PLRU_W-1:0] plru_row,

    // row writes, the tag row at B3 and the state row at B4
    input logic                        tag_we,
    input logic [$clog2(NUM_SETS)-1:0] tag_set,
    input logic [       TAG_ROW_W-1:0] tag_wrow,
    input logic                        state_we,
    input logic [$clog2(NUM_SETS)-1:0] state_set,
    input logic [     STATE_ROW_W-1:0] state_wrow,
    input logic [          PLRU_W-1:0] plru_wrow,

    // error injection, flipped in the stored row only, with each row write
    input logic [  TAG_ROW_W-1:0] tag_flip,
    input logic [STATE_ROW_W-1:0] state_flip
);

  localparam int SET_BITS = $clog2(NUM_SETS);

  logic [SET_BITS-1:0] sweep_set;
  logic                sweeping;

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------
  // An all-zero row is an invalid tag with even parity and an empty state
  // whose SECDED check bits are zero, so the sweep writes zeros.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_set <= '0;
      sweeping  <= 1'b1;
      init_done <= 1'b0;
    end else if (sweeping) begin
      sweep_set <= sweep_set + 1'b1;
      if (sweep_set == SET_BITS'(NUM_SETS - 1)) begin
        sweeping  <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  assign init_next = init_done || (sweeping && sweep_set == SET_BITS'(NUM_SETS - 1));

  // ---------------------------------------------------------------------------
  // Tag array
  // ---------------------------------------------------------------------------
  // The port is registered ahead of the macros, because the address select
  // is late and fans out to every tag macro. Reads and writes both reach the
  // macros a cycle later, so the row is read out in B2 and the write order
  // seen by the lookup bypass is unchanged.
  logic                 tag_en_q;
  logic                 tag_write_q;
  logic [ SET_BITS-1:0] tag_addr_q;
  logic [TAG_ROW_W-1:0] tag_wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_en_q    <= 1'b0;
      tag_write_q <= 1'b0;
    end else begin
      tag_en_q    <= sweeping || rd_en || tag_we;
      tag_write_q <= sweeping || tag_we;
    end
  end

  always_ff @(posedge clk) begin
    tag_addr_q  <= sweeping ? sweep_set : (tag_we ? tag_set : rd_set);
    tag_wdata_q <= sweeping ? '0 : (tag_wrow ^ tag_flip);
  end

  iv_ram_1p #(
      .WIDTH(TAG_ROW_W),
      .DEPTH(NUM_SETS)
  ) u_tag_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tag_en_q),
      .we   (tag_write_q),
      .addr (tag_addr_q),
      .wdata(tag_wdata_q),
      .rdata(tag_row)
  );

  // ---------------------------------------------------------------------------
  // State and pseudo-LRU array
  // ---------------------------------------------------------------------------
  // The pseudo-LRU bits share the state row, so they ride on the state
  // bypass and fill spare columns of the macros. Every write carries both.
  iv_ram_1r1w #(
      .WIDTH(PLRU_W + STATE_ROW_W),
      .DEPTH(NUM_SETS)
  ) u_state_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (rd_en),
      .raddr(rd_set),
      .rdata({plru_row, state_row}),
      .we   (sweeping || state_we),
      .waddr(sweeping ? sweep_set : state_set),
      .wdata(sweeping ? '0 : {plru_wrow, state_wrow ^ state_flip})
  );

endmodule
