// -----------------------------------------------------------------------------
// iv_fifo_head_bind.sv : binds the checker to every head FIFO
// -----------------------------------------------------------------------------

bind iv_fifo_head iv_fifo_head_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .BEHIND_CNT_W(BEHIND_CNT_W)
) u_fifo_head_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_ready  (push_ready),
    .flush       (flush),
    .pop_valid   (pop_valid),
    .pop_ready   (pop_ready),
    .pop_data    (pop_data),
    .count       (count),
    .behind_count(behind_count)
);
