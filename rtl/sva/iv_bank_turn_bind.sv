// -----------------------------------------------------------------------------
// iv_bank_turn_bind.sv : attaches the pin turn checker
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_turn_chk #(
    .RB_SLOTS(RB_SLOTS)
) u_turn_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .next_ticket    (u_decide.u_turn.next_ticket),
    .serve_ticket   (u_decide.u_turn.serve_ticket),
    .take           (u_decide.u_turn.take),
    .advance        (u_decide.turn_advance),
    .turn_request   (u_decide.turn_request),
    .turn_wait      (u_decide.turn_wait),
    .pin_commit     (pin_if.valid),
    .responds       (u_decide.responds),
    .pass_launch    (pass_launch),
    .token          (b3_flit.token),
    .own_walk       (b3_flit.walk.hashing),
    .cmd            (cmd),
    .walk_end       (turn_walk_end),
    .walk_end_ticket(u_hash.ctx_walk[u_hash.dec_tag].ticket)
);
