// -----------------------------------------------------------------------------
// iv_mem.sv : two AXI4 memory masters for the banks
// -----------------------------------------------------------------------------

module iv_mem
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic block_ready,

    iv_cfg_if.user     cfg,
    iv_bank_mem_if.mem bank[NUM_BANKS],
    iv_axi_if.master   axi [        2],
    iv_err_if.src      err
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int MASTER_BIT = BANK_BITS;

  localparam logic [7:0] AXI_LEN_LINE = 8'd1;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;
  localparam int ERR_SOURCES = 4;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Nothing is accepted from the banks or the memory until the banks'
  // initialization sweep is done.
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= block_ready;
  end

  // ---------------------------------------------------------------------------
  // Flattened bank channels
  // ---------------------------------------------------------------------------
  logic          [NUM_BANKS-1:0]                  rd_valid;
  iv_mem_rd_t    [NUM_BANKS-1:0]                  rd_req;
  logic          [NUM_BANKS-1:0]                  promote_valid;
  logic          [NUM_BANKS-1:0][     MSHR_W-1:0] promote_entry;
  logic          [NUM_BANKS-1:0]                  fill_valid;
  iv_fill_beat_t [NUM_BANKS-1:0]                  fill;
  logic          [NUM_BANKS-1:0]                  wb_valid;
  iv_wb_beat_t   [NUM_BANKS-1:0]                  wb_beat;
  logic          [NUM_BANKS-1:0]                  wb_ready;
  logic          [NUM_BANKS-1:0]                  wb_done_valid;
  iv_wb_done_t   [NUM_BANKS-1:0]                  wb_done;
  logic          [NUM_BANKS-1:0]                  miss_valid;
  logic          [NUM_BANKS-1:0][LINE_ADDR_W-1:0] miss_line;
  logic          [NUM_BANKS-1:0]                  pf_valid;
  logic          [NUM_BANKS-1:0][LINE_ADDR_W-1:0] pf_line;
  logic          [NUM_BANKS-1:0]                  pf_ready;

  // ---------------------------------------------------------------------------
  // Bank port registers
  // ---------------------------------------------------------------------------
  // Read requests and promotions are registered as they arrive, both in one
  // stage so a promotion keeps its place behind its read. Write-back beats
  // enter a two-entry queue whose ready is a register loaded from its next
  // count. The logic on the bank's side of these ports then meets only wire
  // and registers on this side, at the cost of one cycle on each.
  localparam int WB_IN_DEPTH = 2;
  localparam int WB_IN_CNT_W = $clog2(WB_IN_DEPTH + 1);

  // The valids are taken into plain registers, with no reset or gate in front
  // of them, and qualified behind them by ports_open, which is running a
  // cycle late. A captured value is used only once a cycle of running has
  // passed, when the bank has left reset.
  logic                 ports_open;
  logic [NUM_BANKS-1:0] rd_valid_in;
  logic [NUM_BANKS-1:0] promote_valid_in;

  always_ff @(posedge clk) begin
    if (!rst_n) ports_open <= 1'b0;
    else ports_open <= running;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_if
    always_ff @(posedge clk) begin
      rd_valid_in[b]      <= bank[b].rd_valid;
      promote_valid_in[b] <= bank[b].promote_valid;
      rd_req[b]           <= bank[b].rd_req;
      promote_entry[b]    <= bank[b].promote_entry;
    end

    assign rd_valid[b]      = rd_valid_in[b] && ports_open;
    assign promote_valid[b] = promote_valid_in[b] && ports_open;

    logic wb_in_ready;
    // the registered ready stands for the count
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WB_IN_CNT_W-1:0] wb_in_count;
    /* verilator lint_on UNUSEDSIGNAL */

    iv_fifo #(
        .WIDTH         ($bits(iv_wb_beat_t)),
        .DEPTH         (WB_IN_DEPTH),
        .REGISTER_READY(1'b1),
        .READY_AT_RESET(1'b0)
    ) u_wb_in (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(bank[b].wb_valid && wb_in_ready),
        .push_ready(wb_in_ready),
        .push_data (bank[b].wb_beat),
        .pop_valid (wb_valid[b]),
        .pop_ready (wb_ready[b]),
        .pop_data  (wb_beat[b]),
        .count     (wb_in_count)
    );

    assign miss_line[b]          = rd_req[b].line;
    assign bank[b].rd_ready      = running;
    assign bank[b].fill_valid    = fill_valid[b];
    assign bank[b].fill          = fill[b];
    assign bank[b].wb_ready      = wb_in_ready;
    assign bank[b].wb_done_valid = wb_done_valid[b];
    assign bank[b].wb_done       = wb_done[b];

    assign bank[b].pf_valid      = pf_valid[b];
    assign bank[b].pf_line       = pf_line[b];
    assign pf_ready[b]           = bank[b].pf_ready;
    assign miss_valid[b]         = rd_valid[b] && !rd_req[b].prefetch;
  end

  // ---------------------------------------------------------------------------
  // Prefetcher
  // ---------------------------------------------------------------------------
  iv_mem_prefetch #(
      .NUM_BANKS(NUM_BANKS)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (cfg.pf_enable),
      .distance  (cfg.pf_distance),
      .miss_valid(miss_valid),
      .miss_line (miss_line),
      .pf_valid  (pf_valid),
      .pf_line   (pf_line),
      .pf_ready  (pf_ready)
  );

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][1:0]                  offer_valid;
  logic [NUM_BANKS-1:0][1:0]                  offer_demand;
  logic [NUM_BANKS-1:0][1:0][     MSHR_W-1:0] offer_entry;
  logic [NUM_BANKS-1:0][1:0][LINE_ADDR_W-1:0] offer_line;
  logic [NUM_BANKS-1:0][1:0]                  take;
  logic [NUM_BANKS-1:0][1:0][     MSHR_W-1:0] lookup_entry;
  logic [NUM_BANKS-1:0][1:0][LINE_ADDR_W-1:0] lookup_line;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rd_table
    iv_mem_rd_table #(
        .MASTER_BIT(MASTER_BIT)
    ) u_rd_table (
        .clk          (clk),
        .rst_n        (rst_n),
        .rd_valid     (rd_valid[b]),
        .rd_req       (rd_req[b]),
        .promote_valid(promote_valid[b]),
        .promote_entry(promote_entry[b]),
        .offer_valid  (offer_valid[b]),
        .offer_demand (offer_demand[b]),
        .offer_entry  (offer_entry[b]),
        .offer_line   (offer_line[b]),
        .take         (take[b]),
        .lookup_entry (lookup_entry[b]),
        .lookup_line  (lookup_line[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Per-master channels
  // ---------------------------------------------------------------------------
  logic [1:0]                 rvalid;
  logic [1:0]                 rready;
  logic [1:0][M_AXI_ID_W-1:0] rid;
  logic [1:0][    BEAT_W-1:0] rdata;
  logic [1:0][           1:0] rresp;
  logic [1:0]                 rlast;
  logic [1:0]                 bvalid;
  logic [1:0]                 bready;
  logic [1:0][M_AXI_ID_W-1:0] bid;
  logic [1:0][           1:0] bresp;
  logic [1:0][ NUM_BANKS-1:0] wb_take;
  logic [1:0]                 arvalid;
  logic [1:0]                 arready;
  logic [1:0][M_AXI_ID_W-1:0] arid;
  logic [1:0][    ADDR_W-1:0] araddr;
  logic [1:0]                 awvalid;
  logic [1:0]                 awready;
  logic [1:0][M_AXI_ID_W-1:0] awid;
  logic [1:0][    ADDR_W-1:0] awaddr;
  logic [1:0]                 wvalid;
  logic [1:0]                 wready;
  logic [1:0][    BEAT_W-1:0] wdata;
  logic [1:0]                 wlast;
  logic [1:0]                 wuser;

  for (genvar m = 0; m < 2; m++) begin : g_master
    logic [NUM_BANKS-1:0]                  master_offer_valid;
    logic [NUM_BANKS-1:0]                  master_offer_demand;
    logic [NUM_BANKS-1:0][     MSHR_W-1:0] master_offer_entry;
    logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] master_offer_line;
    logic [NUM_BANKS-1:0]                  master_take;
    logic [NUM_BANKS-1:0]                  master_wb_valid;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign master_offer_valid[b]  = offer_valid[b][m];
      assign master_offer_demand[b] = offer_demand[b][m];
      assign master_offer_entry[b]  = offer_entry[b][m];
      assign master_offer_line[b]   = offer_line[b][m];
      assign take[b][m]             = master_take[b];
      assign master_wb_valid[b]     = wb_valid[b] && (wb_beat[b].line[MASTER_BIT] == 1'(m));
    end

    // read address
    iv_mem_ar #(
        .NUM_BANKS(NUM_BANKS)
    ) u_ar (
        .clk         (clk),
        .rst_n       (rst_n),
        .offer_valid (master_offer_valid),
        .offer_demand(master_offer_demand),
        .offer_entry (master_offer_entry),
        .offer_line  (master_offer_line),
        .take        (master_take),
        .arvalid     (arvalid[m]),
        .arready     (arready[m]),
        .arid        (arid[m]),
        .araddr      (araddr[m])
    );

    assign axi[m].arlen   = AXI_LEN_LINE;
    assign axi[m].arsize  = AXI_SIZE_BEAT;
    assign axi[m].arburst = AXI_BURST_INCR;
    assign axi[m].arcache = AXI_CACHE_NORMAL;
    assign axi[m].arprot  = AXI_PROT_DATA;

    // write address and data
    iv_mem_wr #(
        .NUM_BANKS(NUM_BANKS)
    ) u_wr (
        .clk     (clk),
        .rst_n   (rst_n),
        .running (running),
        .wb_valid(master_wb_valid),
        .wb_beat (wb_beat),
        .wb_take (wb_take[m]),
        .awvalid (awvalid[m]),
        .awready (awready[m]),
        .awid    (awid[m]),
        .awaddr  (awaddr[m]),
        .wvalid  (wvalid[m]),
        .wready  (wready[m]),
        .wdata   (wdata[m]),
        .wlast   (wlast[m]),
        .wuser   (wuser[m])
    );

    assign axi[m].awlen   = AXI_LEN_LINE;
    assign axi[m].awsize  = AXI_SIZE_BEAT;
    assign axi[m].awburst = AXI_BURST_INCR;
    assign axi[m].awcache = AXI_CACHE_NORMAL;
    assign axi[m].awprot  = AXI_PROT_DATA;
    assign axi[m].wstrb   = '1;

    // flat copies of the channels, also seen by the bound checker
    assign axi[m].arvalid = arvalid[m];
    assign arready[m]     = axi[m].arready;
    assign axi[m].arid    = arid[m];
    assign axi[m].araddr  = araddr[m];
    assign axi[m].awvalid = awvalid[m];
    assign awready[m]     = axi[m].awready;
    assign axi[m].awid    = awid[m];
    assign axi[m].awaddr  = awaddr[m];
    assign axi[m].wvalid  = wvalid[m];
    assign wready[m]      = axi[m].wready;
    assign axi[m].wdata   = wdata[m];
    assign axi[m].wlast   = wlast[m];
    assign axi[m].wuser   = wuser[m];
    assign rvalid[m]      = axi[m].rvalid;
    assign rid[m]         = axi[m].rid;
    assign rdata[m]       = axi[m].rdata;
    assign rresp[m]       = axi[m].rresp;
    assign rlast[m]       = axi[m].rlast;
    assign axi[m].rready  = rready[m];
    assign bvalid[m]      = axi[m].bvalid;
    assign bid[m]         = axi[m].bid;
    assign bresp[m]       = axi[m].bresp;
    assign axi[m].bready  = bready[m];
  end

  assign wb_ready = wb_take[0] | wb_take[1];

  // ---------------------------------------------------------------------------
  // Read data into the fill buffers
  // ---------------------------------------------------------------------------
  // Read through the hierarchy by the testbench, which measures the cycles
  // lost when both masters deliver to one bank.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0]             read_stall_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 1:0]             rd_error_valid;
  logic [ 1:0][BANK_W-1:0] rd_error_bank;
  logic [ 1:0][MSHR_W-1:0] rd_error_entry;

  iv_mem_rdata #(
      .NUM_BANKS(NUM_BANKS)
  ) u_rdata (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (running),
      .rvalid     (rvalid),
      .rready     (rready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .fill_valid (fill_valid),
      .fill       (fill),
      .error_valid(rd_error_valid),
      .error_bank (rd_error_bank),
      .error_entry(rd_error_entry),
      .stall_count(read_stall_count)
  );

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  logic [1:0]             wr_error_valid;
  logic [1:0][BANK_W-1:0] wr_error_bank;
  logic [1:0][  WB_W-1:0] wr_error_wb;

  iv_mem_bresp #(
      .NUM_BANKS(NUM_BANKS)
  ) u_bresp (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running),
      .bvalid       (bvalid),
      .bready       (bready),
      .bid          (bid),
      .bresp        (bresp),
      .wb_done_valid(wb_done_valid),
      .wb_done      (wb_done),
      .error_valid  (wr_error_valid),
      .error_bank   (wr_error_bank),
      .error_wb     (wr_error_wb)
  );

  // ---------------------------------------------------------------------------
  // Lines of outstanding writes, for error reports
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][WB_ENTRIES-1:0][LINE_ADDR_W-1:0] wb_line;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (wb_ready[b] && !wb_beat[b].beat) wb_line[b][wb_beat[b].wb] <= wb_beat[b].line;
    end
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  iv_err_event_t [ERR_SOURCES-1:0] err_in;
  logic          [ERR_SOURCES-1:0] err_in_valid;
  // Events lost to a full queue, read by the memory bench through the
  // hierarchy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [           15:0] err_drop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lookup
    assign lookup_entry[b][0] = rd_error_entry[0];
    assign lookup_entry[b][1] = rd_error_entry[1];
  end

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      logic [LINE_ADDR_W-1:0] rd_line;
      logic [LINE_ADDR_W-1:0] wr_line;
      rd_line = '0;
      wr_line = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rd_error_bank[m] == BANK_W'(b)) rd_line = lookup_line[b][m];
        if (wr_error_bank[m] == BANK_W'(b)) wr_line = wb_line[b][wr_error_wb[m]];
      end

      err_in[m].unit    = ERR_UNIT_MEM;
      err_in[m].code    = ERR_MEM_READ;
      err_in[m].addr    = {rd_line, LINE_OFF_W'(0)};
      err_in[m].info    = {7'b0, 1'(m), 1'b0, rd_error_bank[m], rd_error_entry[m]};
      err_in_valid[m]   = rd_error_valid[m];

      err_in[2+m].unit  = ERR_UNIT_MEM;
      err_in[2+m].code  = ERR_MEM_WRITE;
      err_in[2+m].addr  = {wr_line, LINE_OFF_W'(0)};
      err_in[2+m].info  = {7'b0, 1'(m), 2'b0, wr_error_bank[m], wr_error_wb[m]};
      err_in_valid[2+m] = wr_error_valid[m];
    end
  end

  iv_mem_err #(
      .SOURCES(ERR_SOURCES),
      .DEPTH  (2)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_in   (err_in),
      .event_valid(err_in_valid),
      .err_valid  (err.valid),
      .err_event  (err.event_data),
      .drop_count (err_drop_count)
  );

endmodule
