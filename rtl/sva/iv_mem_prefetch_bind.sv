// -----------------------------------------------------------------------------
// iv_mem_prefetch_bind.sv : binds the prefetcher checker
// -----------------------------------------------------------------------------

bind iv_mem_prefetch iv_mem_prefetch_chk #(
    .NUM_BANKS  (NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QCOUNT_W   (QCOUNT_W),
    .STREAM_W   (STREAM_W)
) u_prefetch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (enable_q),
    .distance   (distance_q),
    .valid      (valid),
    .confirmed  (confirmed),
    .age        (age),
    .out_valid  (out_valid),
    .push_valid (push_valid),
    .push_ready (push_ready),
    .queue_count(queue_count),
    .drop_count (drop_count),
    .pf_valid   (pf_valid),
    .pf_line    (pf_line),
    .pf_ready   (pf_ready)
);
