// -----------------------------------------------------------------------------
// iv_bank_hash_order_bind.sv : attaches the hash order checker
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_hash_order_chk #(
    .RB_SLOTS(RB_SLOTS)
) u_hash_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .order_check  (u_decide.order_check),
    .order_turn   (u_decide.order_turn),
    .port_clear   (xbar.clear[b3_flit.req.src[PORT_W-1:0]][b3_flit.req.id]),
    .order_wait   (u_decide.order_wait),
    .guard_take   (u_decide.guard_take),
    .guard_wait   (u_decide.guard_wait),
    .guard_follow (u_decide.guard_follow),
    .order_follow (u_decide.order_follow),
    .guard_hit    (u_decide.guard_hit),
    .guard_exempt (u_decide.guard_exempt),
    .later_pass   (u_decide.later_pass),
    .pin_turn_wait(u_decide.pin_turn_wait),
    .responds     (u_decide.responds),
    .pass_launch  (pass_launch),
    .settle_valid (settle_valid),
    .token        (b3_flit.token),
    .own_walk     (b3_flit.walk.hashing),
    .cmd          (cmd),
    .order_launch (u_mshr.u_lists.launch && u_mshr.u_lists.grant[2*NUM_MSHRS+3]),
    .order_ready  (u_mshr.u_lists.order_ready),
    .order_pick   (u_mshr.u_lists.order_pick)
);
