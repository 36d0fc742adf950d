// -----------------------------------------------------------------------------
// iv_csr_bind.sv : register unit checker binding
// -----------------------------------------------------------------------------

bind iv_csr iv_csr_chk u_csr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .apb_prdata  (apb_prdata),
    .log_count   (log_count),
    .wr_ptr      (u_err.wr_ptr),
    .rd_ptr      (u_err.rd_ptr),
    .pop_fire    (u_err.pop_fire),
    .num_loggable(u_err.num_loggable),
    .num_written (u_err.num_written),
    .num_overflow(u_err.num_overflow),
    .space       (u_err.space),
    .irq_status  (irq_status),
    .irq_enable  (irq_enable),
    .irq         (irq)
);
