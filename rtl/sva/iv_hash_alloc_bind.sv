// -----------------------------------------------------------------------------
// iv_hash_alloc_bind.sv : attaches the overflow allocation checker
// -----------------------------------------------------------------------------

bind iv_hash_alloc iv_hash_alloc_chk #(
    .BANK_INDEX(BANK_INDEX),
    .NUM_BANKS (NUM_BANKS)
) u_alloc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .desc         (cfg.desc),
    .restart      (restart),
    .reload       (reload),
    .alloc_valid  (alloc_valid),
    .alloc_table  (alloc_table),
    .take         (take),
    .alloc_done   (alloc_done),
    .alloc_ok     (alloc_ok),
    .alloc_bank   (alloc_line[BANK_BITS-1:0]),
    .write_lo_hit (write_lo_hit),
    .write_hi_hit (write_hi_hit),
    .read_bank    (bump.read_line[BANK_BITS-1:0]),
    .select_valid (select_valid),
    .select_table (select_table),
    .sum_valid    (sum_valid),
    .sum_table    (sum_table),
    .recount_valid(recount_valid),
    .recount_table(recount_table),
    .pointer      (pointer),
    .free_lines   (free_lines),
    .unfinished   (unfinished),
    .starting     (starting),
    .finishing    (finishing),
    .hold         (hold)
);
