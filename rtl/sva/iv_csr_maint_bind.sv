// -----------------------------------------------------------------------------
// iv_csr_maint_bind.sv : attaches the maintenance status checker
// -----------------------------------------------------------------------------

bind iv_csr_maint iv_csr_maint_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_csr_maint_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctrl_write (ctrl_write),
    .start_bit  (wdata[0]),
    .busy       (busy),
    .done       (done),
    .sweep_start(sweep_start),
    .maint_done (maint_done),
    .bank_done  (bank_done)
);
