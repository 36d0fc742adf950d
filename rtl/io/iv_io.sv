// -----------------------------------------------------------------------------
// iv_io.sv : host DMA port, AXI4 slave to line operations
// -----------------------------------------------------------------------------

module iv_io
  import iv_pkg::*;
  import iv_io_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           block_ready,
    iv_cfg_if.user  cfg,
    iv_axi_if.slave axi,
    iv_port_xbar_if.port xbar,
    iv_err_if.src   err
);

  // Buffered line operations are limited to the crossbar's room for host
  // messages per bank.
  localparam int W_BURSTS = 8;
  localparam int R_BURSTS = 8;
  localparam int R_LINES = 16;
  localparam int SLOTS = 8;
  localparam int W_INDEX_W = $clog2(W_BURSTS);
  localparam int R_SLOT_W = $clog2(R_LINES);

  // ---------------------------------------------------------------------------
  // Acceptance gate
  // ---------------------------------------------------------------------------
  // Nothing is accepted in reset or before the block is ready. A refused
  // burst waits for its error event to leave before the next address of its
  // channel is taken.
  logic open;
  logic aw_error_pending;
  logic ar_error_pending;

  assign open = rst_n && block_ready;

  // ===========================================================================
  // Write side
  // ===========================================================================
  logic                   wr_op_valid;
  logic                   wr_op_ready;
  logic [LINE_ADDR_W-1:0] wr_op_line;
  logic [   2*BEAT_W-1:0] wr_op_data;
  logic [ LINE_BYTES-1:0] wr_op_strobe;
  logic [  W_INDEX_W-1:0] wr_op_burst;
  logic                   ack_valid;
  logic [  W_INDEX_W-1:0] ack_burst;
  logic                   ack_error;
  logic                   aw_fixed;
  logic [     ADDR_W-1:0] aw_fixed_addr;
  logic [ S_AXI_ID_W-1:0] aw_fixed_id;
  logic                   bvalid;

  // Read only by the bound checker.
  logic                   r_out_overflow;
  logic [    R_LINES-1:0] r_slot_busy;
  logic [    R_LINES-1:0] r_slot_filled;
  logic [    NUM_IDS-1:0] id_busy;
  logic [    NUM_IDS-1:0] id_write;
  logic                   take;
  logic [       ID_W-1:0] take_id;
  logic                   wr_take;

  iv_io_wr #(
      .BURSTS(W_BURSTS)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .aw_open       (open && !aw_error_pending),
      .w_open        (open),
      .awvalid       (axi.awvalid),
      .awready       (axi.awready),
      .awid          (axi.awid),
      .awaddr        (axi.awaddr),
      .awlen         (axi.awlen),
      .awsize        (axi.awsize),
      .awburst       (axi.awburst),
      .wvalid        (axi.wvalid),
      .wready        (axi.wready),
      .wdata         (axi.wdata),
      .wstrb         (axi.wstrb),
      .bvalid        (bvalid),
      .bready        (axi.bready),
      .bid           (axi.bid),
      .bresp         (axi.bresp),
      .op_valid      (wr_op_valid),
      .op_ready      (wr_op_ready),
      .op_line       (wr_op_line),
      .op_data       (wr_op_data),
      .op_strobe     (wr_op_strobe),
      .op_burst      (wr_op_burst),
      .ack_valid     (ack_valid),
      .ack_burst     (ack_burst),
      .ack_error     (ack_error),
      .fixed_seen    (aw_fixed),
      .fixed_addr    (aw_fixed_addr),
      .fixed_id      (aw_fixed_id)
  );

  assign axi.bvalid = bvalid && rst_n;
  assign wr_take    = wr_op_valid && wr_op_ready;

  // ===========================================================================
  // Read side
  // ===========================================================================
  logic                      rd_op_valid;
  logic                      rd_op_ready;
  logic [   LINE_ADDR_W-1:0] rd_op_line;
  logic [      R_SLOT_W-1:0] rd_op_slot;
  logic                      fill_valid;
  logic [      R_SLOT_W-1:0] fill_slot;
  logic                      fill_beat;
  logic                      fill_last;
  logic                      fill_error;
  logic [WORDS_PER_BEAT-1:0] fill_poison;
  logic [        BEAT_W-1:0] fill_data;
  logic                      ar_fixed;
  logic [        ADDR_W-1:0] ar_fixed_addr;
  logic [    S_AXI_ID_W-1:0] ar_fixed_id;
  logic                      rvalid;

  iv_io_rd #(
      .BURSTS(R_BURSTS),
      .LINES (R_LINES)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .ar_open     (open && !ar_error_pending),
      .r_open      (rst_n),
      .arvalid     (axi.arvalid),
      .arready     (axi.arready),
      .arid        (axi.arid),
      .araddr      (axi.araddr),
      .arlen       (axi.arlen),
      .arsize      (axi.arsize),
      .arburst     (axi.arburst),
      .rvalid      (rvalid),
      .rready      (axi.rready),
      .rid         (axi.rid),
      .rdata       (axi.rdata),
      .rresp       (axi.rresp),
      .rlast       (axi.rlast),
      .op_valid    (rd_op_valid),
      .op_ready    (rd_op_ready),
      .op_line     (rd_op_line),
      .op_slot     (rd_op_slot),
      .fill_valid  (fill_valid),
      .fill_slot   (fill_slot),
      .fill_beat   (fill_beat),
      .fill_last   (fill_last),
      .fill_error  (fill_error),
      .fill_poison (fill_poison),
      .fill_data   (fill_data),
      .fixed_seen  (ar_fixed),
      .fixed_addr  (ar_fixed_addr),
      .fixed_id    (ar_fixed_id),
      .out_overflow(r_out_overflow),
      .slot_busy   (r_slot_busy),
      .slot_filled (r_slot_filled)
  );

  assign axi.rvalid = rvalid && rst_n;

  // ===========================================================================
  // Line operations to the banks
  // ===========================================================================
  iv_io_req #(
      .NUM_BANKS(NUM_BANKS),
      .SLOTS    (SLOTS),
      .BURSTS   (W_BURSTS),
      .LINES    (R_LINES)
  ) u_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_valid    (rd_op_valid),
      .rd_ready    (rd_op_ready),
      .rd_line     (rd_op_line),
      .rd_slot     (rd_op_slot),
      .wr_valid    (wr_op_valid),
      .wr_ready    (wr_op_ready),
      .wr_line     (wr_op_line),
      .wr_data     (wr_op_data),
      .wr_strobe   (wr_op_strobe),
      .wr_burst    (wr_op_burst),
      .req_valid   (xbar.req_valid),
      .req_beat    (xbar.req_beat),
      .req_ready   (xbar.req_ready),
      .req_enq     (xbar.req_enq),
      .req_enq_bank(xbar.req_enq_bank),
      .rsp_valid   (xbar.rsp_valid),
      .rsp_beat    (xbar.rsp_beat),
      .rsp_ready   (xbar.rsp_ready),
      .delivered   (xbar.delivered),
      .fill_valid  (fill_valid),
      .fill_slot   (fill_slot),
      .fill_beat   (fill_beat),
      .fill_last   (fill_last),
      .fill_error  (fill_error),
      .fill_poison (fill_poison),
      .fill_data   (fill_data),
      .ack_valid   (ack_valid),
      .ack_burst   (ack_burst),
      .ack_error   (ack_error),
      .id_busy     (id_busy),
      .take        (take),
      .take_id     (take_id),
      .id_write    (id_write)
  );

  // The host port caches nothing, so it takes every snoop it might be sent
  // and never answers one.
  assign xbar.snp_ready  = 1'b1;
  assign xbar.snpr_valid = 1'b0;
  assign xbar.snpr_beat  = '0;

  // no hash operations and no reads that grant E
  assign xbar.clear        = '0;
  assign xbar.read_banks   = '0;
  assign xbar.busy_groups  = '0;
  assign xbar.pin_banks    = '0;
  assign xbar.update_banks = '0;

  // ===========================================================================
  // FIXED burst events
  // ===========================================================================
  // A write event goes first when both channels refuse a burst together,
  // and the read event follows in the next cycle.
  logic [    ADDR_W-1:0] aw_error_addr;
  logic [S_AXI_ID_W-1:0] aw_error_id;
  logic [    ADDR_W-1:0] ar_error_addr;
  logic [S_AXI_ID_W-1:0] ar_error_id;
  logic                  send_aw;
  logic                  send_ar;

  assign send_aw = aw_error_pending;
  assign send_ar = ar_error_pending && !aw_error_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_error_pending <= 1'b0;
      ar_error_pending <= 1'b0;
      err.valid        <= 1'b0;
    end else begin
      aw_error_pending <= aw_fixed || (aw_error_pending && !send_aw);
      ar_error_pending <= ar_fixed || (ar_error_pending && !send_ar);
      err.valid        <= send_aw || send_ar;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fixed) begin
      aw_error_addr <= aw_fixed_addr;
      aw_error_id   <= aw_fixed_id;
    end
    if (ar_fixed) begin
      ar_error_addr <= ar_fixed_addr;
      ar_error_id   <= ar_fixed_id;
    end
    if (send_aw || send_ar) begin
      err.event_data.unit       <= ERR_UNIT_IO;
      err.event_data.code       <= ERR_IO_FIXED_BURST;
      err.event_data.addr       <= send_aw ? aw_error_addr : ar_error_addr;
      err.event_data.info       <= ERR_INFO_W'({send_ar, send_aw ? aw_error_id : ar_error_id});
      err.event_data.count_only <= 1'b0;
    end
  end

  // inputs the host port does not use
  logic unused_cfg;
  assign unused_cfg = ^{cfg.desc, axi.awcache, axi.awprot, axi.arcache, axi.arprot, axi.wlast,
                        axi.wuser, xbar.snp_valid, xbar.snp, xbar.snpr_ready};

endmodule
