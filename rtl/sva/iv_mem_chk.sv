// -----------------------------------------------------------------------------
// iv_mem_chk.sv : memory master handshake and routing assertions
// -----------------------------------------------------------------------------

module iv_mem_chk
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]                 arvalid,
    input logic [1:0]                 arready,
    input logic [1:0][M_AXI_ID_W-1:0] arid,
    input logic [1:0][    ADDR_W-1:0] araddr,
    input logic [1:0]                 awvalid,
    input logic [1:0]                 awready,
    input logic [1:0][M_AXI_ID_W-1:0] awid,
    input logic [1:0][    ADDR_W-1:0] awaddr,
    input logic [1:0]                 wvalid,
    input logic [1:0]                 wready,
    input logic [1:0][    BEAT_W-1:0] wdata,
    input logic [1:0]                 wlast,
    input logic [1:0]                 wuser,
    input logic [1:0]                 rvalid,
    input logic [1:0]                 rready,
    input logic [1:0][M_AXI_ID_W-1:0] rid,
    input logic [1:0]                 rlast,
    input logic [1:0]                 bvalid,
    input logic [1:0]                 bready,
    input logic [1:0][M_AXI_ID_W-1:0] bid,

    input logic        [NUM_BANKS-1:0] wb_valid,
    input logic        [NUM_BANKS-1:0] wb_ready,
    input iv_wb_beat_t [NUM_BANKS-1:0] wb_beat,
    input logic        [NUM_BANKS-1:0] fill_valid
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int MASTER_BIT = LINE_OFF_W + BANK_BITS;

  // Reset is part of each antecedent rather than a disable, so an attempt
  // that spans the edge of reset is not judged against the cleared state.
  for (genvar m = 0; m < 2; m++) begin : g_master
    // -------------------------------------------------------------------------
    // Channels driven by the master: held until accepted
    // -------------------------------------------------------------------------
    a_ar_hold :
    assert property (@(posedge clk)
        active && arvalid[m] && !arready[m] |=> !rst_n ||
            (arvalid[m] && $stable(
        arid[m]
    ) && $stable(
        araddr[m]
    )));

    a_aw_hold :
    assert property (@(posedge clk)
        active && awvalid[m] && !awready[m] |=> !rst_n ||
            (awvalid[m] && $stable(
        awid[m]
    ) && $stable(
        awaddr[m]
    )));

    a_w_hold :
    assert property (@(posedge clk)
        active && wvalid[m] && !wready[m] |=> !rst_n ||
            (wvalid[m] && $stable(
        wdata[m]
    ) && $stable(
        wlast[m]
    ) && $stable(
        wuser[m]
    )));

    // -------------------------------------------------------------------------
    // Channels driven by the memory: held until accepted
    // -------------------------------------------------------------------------
    a_r_hold :
    assert property (@(posedge clk)
        active && rvalid[m] && !rready[m] |=> !rst_n ||
            (rvalid[m] && $stable(
        rid[m]
    ) && $stable(
        rlast[m]
    )));

    a_b_hold :
    assert property (@(posedge clk)
        active && bvalid[m] && !bready[m] |=> !rst_n || (bvalid[m] && $stable(
        bid[m]
    )));

    // -------------------------------------------------------------------------
    // Interleave and ID format
    // -------------------------------------------------------------------------
    a_ar_master :
    assert property (@(posedge clk) active && arvalid[m] |-> araddr[m][MASTER_BIT] == 1'(m));

    a_aw_master :
    assert property (@(posedge clk) active && awvalid[m] |-> awaddr[m][MASTER_BIT] == 1'(m));

    a_ar_id :
    assert property (@(posedge clk)
        active && arvalid[m] |-> !arid[m][M_AXI_ID_W-1] &&
            arid[m][MSHR_W+:BANK_BITS] == araddr[m][LINE_OFF_W+:BANK_BITS] &&
            32'(arid[m][MSHR_W+:BANK_W]) < NUM_BANKS);

    a_aw_id :
    assert property (@(posedge clk)
        active && awvalid[m] |-> awid[m][M_AXI_ID_W-1-:2] == 2'b00 &&
            awid[m][WB_W+:BANK_BITS] == awaddr[m][LINE_OFF_W+:BANK_BITS] &&
            32'(awid[m][WB_W+:BANK_W]) < NUM_BANKS);

    a_ar_aligned :
    assert property (@(posedge clk) active && arvalid[m] |-> araddr[m][LINE_OFF_W-1:0] == '0);

    a_aw_aligned :
    assert property (@(posedge clk) active && awvalid[m] |-> awaddr[m][LINE_OFF_W-1:0] == '0);

    c_r_stall :
    cover property (@(posedge clk) active && rvalid[m] && !rready[m]);
  end

  // ---------------------------------------------------------------------------
  // Bank write-back beats
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_wb_hold :
    assert property (@(posedge clk)
        active && wb_valid[b] && !wb_ready[b] |=> !rst_n ||
            (wb_valid[b] && $stable(
        wb_beat[b]
    )));

    a_wb_ready_valid :
    assert property (@(posedge clk) active && wb_ready[b] |-> wb_valid[b]);

    // the second beat of a line follows its first, same line and entry
    a_wb_pair :
    assert property (@(posedge clk)
        active && wb_valid[b] && wb_ready[b] && !wb_beat[b].beat |=> !rst_n ||
            (!(wb_valid[b] && wb_ready[b]) || (wb_beat[b].beat &&
            wb_beat[b].line == $past(
        wb_beat[b].line
    ) && wb_beat[b].wb == $past(
        wb_beat[b].wb
    ))));

    c_fill :
    cover property (@(posedge clk) active && fill_valid[b]);
  end

endmodule
