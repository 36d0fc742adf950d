// -----------------------------------------------------------------------------
// iv_port_turn_bind.sv : attaches the port turn checker
// -----------------------------------------------------------------------------

bind iv_port_turn iv_port_turn_chk u_port_turn_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hash_issue      (hash_issue),
    .hash_issue_id   (hash_issue_id),
    .order_push_ready(order_push_ready),
    .order_pop       (order_pop),
    .order_id        (order_id),
    .notice          (notice),
    .read_ids        (read_open),
    .turn_valid      (turn_valid),
    .turn_id         (turn_id)
);
