// -----------------------------------------------------------------------------
// iv_ras_sweep_bind.sv : attaches the sweep checker to every bank
// -----------------------------------------------------------------------------

bind iv_bank iv_ras_sweep_chk #(
    .NUM_MSHRS(NUM_MSHRS),
    .NUM_SETS (NUM_SETS)
) u_ras_sweep_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sweep_start   (maint.sweep_start),
    .sweep_op      (maint.sweep_op),
    .range0_lo     (maint.range0_lo),
    .range0_hi     (maint.range0_hi),
    .range1_lo     (maint.range1_lo),
    .range1_hi     (maint.range1_hi),
    .sweep_done    (maint.sweep_done),
    .sweep_valid   (sweep_valid),
    .sweep_flit    (sweep_flit),
    .sweep_take    (sweep_take),
    .scan_back     (sweep_scan),
    .result_back   (sweep_result_valid),
    .drop          (u_decide.u_sweep_step.drop),
    .drop_pinned   (u_decide.u_sweep_step.state.pinned),
    .entry_valid   (u_mshr.valid),
    .entry_busy    (u_mshr.busy),
    .entry_kind    (u_mshr.kind),
    .entry_line    (u_mshr.line),
    .wb_valid      (u_mshr.u_wb.valid),
    .wb_line       (u_mshr.u_wb.line),
    .wb_alloc      (u_mshr.cmd.valid && u_mshr.cmd.alloc && u_mshr.cmd.wb_alloc && u_decide.sweep_active),
    .wb_alloc_index(u_mshr.cmd.wb),
    .wb_alloc_kind (u_mshr.cmd.kind)
);
