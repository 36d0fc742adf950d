// -----------------------------------------------------------------------------
// iv_mshr_probe_pass_bind.sv : attaches the plain Probe pass checker
// -----------------------------------------------------------------------------

bind iv_mshr_lists iv_mshr_probe_pass_chk #(
    .SLOT_DEPTH(SLOT_DEPTH)
) u_probe_pass_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .plain_probe  (b3_plain_probe),
    .park_match   (park_match),
    .park_kind    (park_list.kind),
    .youngest     (youngest),
    .store        (rb_store),
    .store_blocked(store_blocked),
    .slot_blocked (slot_blocked),
    .slot_steady  (slot_steady)
);
