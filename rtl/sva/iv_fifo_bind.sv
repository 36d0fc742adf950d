// -----------------------------------------------------------------------------
// iv_fifo_bind.sv : binds the FIFO checker to every FIFO
// -----------------------------------------------------------------------------

bind iv_fifo iv_fifo_chk #(
    .WIDTH         (WIDTH),
    .DEPTH         (DEPTH),
    .PTR_W         (PTR_W),
    .REGISTER_READY(REGISTER_READY)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .read_ptr  (read_ptr),
    .write_ptr (write_ptr)
);
