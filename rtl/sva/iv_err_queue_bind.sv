// -----------------------------------------------------------------------------
// iv_err_queue_bind.sv : binds the error queue checker
// -----------------------------------------------------------------------------

bind iv_err_queue iv_err_queue_chk #(
    .SOURCES  (SOURCES),
    .CODES    (CODES),
    .PENDING_W(PENDING_W)
) u_err_queue_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .dropped(dropped),
    .pending(pending)
);
