// -----------------------------------------------------------------------------
// iv_bank_pf_bind.sv : attaches the bank prefetch checker
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_pf_chk #(
    .NUM_MSHRS(NUM_MSHRS)
) u_bank_pf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pick_prefetch (u_issue.pick_prefetch),
    .rsp_reserve   (rsp_reserve),
    .b3_valid      (b3_valid),
    .b3_flit       (b3_flit),
    .cmd           (cmd),
    .b3_hit        (b3_hit),
    .lock_match    (lock_match),
    .park_match    (park_match),
    .wb_holds      (wb_holds),
    .pf_room       (pf_room),
    .b4_rsp_valid  (b4_rsp_op.valid),
    .commit_valid  (dir_if.commit_valid),
    .entry_valid   (u_mshr.valid),
    .entry_prefetch(u_mshr.prefetch),
    .entry_kind    (u_mshr.kind),
    .rd_valid      (mem.rd_valid),
    .rd_ready      (mem.rd_ready),
    .rd_req        (mem.rd_req),
    .promote_valid (mem.promote_valid),
    .promote_entry (mem.promote_entry)
);
