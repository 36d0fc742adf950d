// -----------------------------------------------------------------------------
// iv_port_turn_bind.sv : attaches the port turn checker
// -----------------------------------------------------------------------------

bind iv_port_turn iv_port_turn_chk u_port_turn_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .hash_issue   (hash_issue),
    .hash_issue_id(hash_issue_id),
    .notice       (notice),
    .settle_now   (settle_now),
    .open         (open),
    .read_open    (read_open),
    .risky        (risky),
    .sampled      (sampled),
    .guard_held   (guard_held),
    .clear        (clear),
    .clear_next   (clear_next)
);
