// -----------------------------------------------------------------------------
// iv_mem_bind.sv : binds the memory master checker
// -----------------------------------------------------------------------------

bind iv_mem iv_mem_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_mem_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .arvalid   (arvalid),
    .arready   (arready),
    .arid      (arid),
    .araddr    (araddr),
    .awvalid   (awvalid),
    .awready   (awready),
    .awid      (awid),
    .awaddr    (awaddr),
    .wvalid    (wvalid),
    .wready    (wready),
    .wdata     (wdata),
    .wlast     (wlast),
    .wuser     (wuser),
    .rvalid    (rvalid),
    .rready    (rready),
    .rid       (rid),
    .rlast     (rlast),
    .bvalid    (bvalid),
    .bready    (bready),
    .bid       (bid),
    .wb_valid  (wb_valid),
    .wb_ready  (wb_ready),
    .wb_beat   (wb_beat),
    .fill_valid(fill_valid)
);
