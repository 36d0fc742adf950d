// -----------------------------------------------------------------------------
// iv_hash_bind.sv : attaches the hash engine checker
// -----------------------------------------------------------------------------

bind iv_hash iv_hash_chk u_hash_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .pass_valid(hash.pass_valid),
    .pass      (hash.pass),
    .dec_valid (hash.dec_valid),
    .dec       (hash.dec),
    .err_valid (hash.err_valid),
    .err       (hash.err)
);
