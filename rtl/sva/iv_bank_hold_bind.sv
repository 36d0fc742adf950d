// -----------------------------------------------------------------------------
// iv_bank_hold_bind.sv : attaches the hold list and replay bound checker
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_hold_chk #(
    .NUM_MSHRS(NUM_MSHRS),
    .RB_SLOTS (RB_SLOTS)
) u_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd         (cmd),
    .b3_req      (b3_flit.req),
    .b3_walk     (b3_flit.walk),
    .park_req    (park_req),
    .park_walk   (park_walk),
    .start_valid (start_valid),
    .finish_valid(finish_valid),
    .finish_table(finish_table),
    .held_count  (u_decide.held_count),
    .counted_now (u_decide.counted_now),
    .unfinished  (u_alloc.unfinished),
    .few_free    (u_alloc.few_free),
    .order_hold  (u_order.hold),
    .head_clear  (u_mshr.u_lists.hold_head_clear),
    .eligible    (u_mshr.u_lists.eligible),
    .grant       (u_mshr.u_lists.grant),
    .launch      (u_mshr.u_lists.launch),
    .filled      (u_mshr.u_lists.filled),
    .inflight    (u_mshr.u_lists.inflight),
    .hold_head   (u_mshr.u_lists.head[2*NUM_MSHRS+1]),
    .rb_store    (u_mshr.u_lists.rb_store),
    .push_slot   (u_mshr.u_lists.push_slot)
);
