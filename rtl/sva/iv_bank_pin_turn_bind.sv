// -----------------------------------------------------------------------------
// iv_bank_pin_turn_bind.sv : attaches the pin turn checker
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_pin_turn_chk #(
    .RB_SLOTS(RB_SLOTS)
) u_pin_turn_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .next_ticket    (u_decide.u_pin_turn.next_ticket),
    .serve_ticket   (u_decide.u_pin_turn.serve_ticket),
    .take           (u_decide.u_pin_turn.take),
    .advance        (u_decide.pin_turn_advance),
    .pin_turn_request(u_decide.pin_turn_request),
    .pin_turn_wait  (u_decide.pin_turn_wait),
    .pin_commit     (pin_if.valid),
    .responds       (u_decide.responds),
    .pass_launch    (pass_launch),
    .token          (b3_flit.token),
    .own_walk       (b3_flit.walk.hashing),
    .cmd            (cmd),
    .walk_end       (pin_turn_walk_end),
    .walk_end_ticket(u_hash.ctx_walk[u_hash.dec_tag].pin_ticket)
);
