// -----------------------------------------------------------------------------
// iv_bank_order_bind.sv : attaches the allocation order checker
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_order_chk #(
    .NUM_MSHRS(NUM_MSHRS)
) u_order_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .start_valid       (start_valid),
    .alloc_start_ticket(alloc_start_ticket),
    .finish_valid      (finish_valid),
    .resolve_valid     (resolve_valid),
    .resolve_ticket    (resolve_ticket),
    .alloc_valid       (alloc_valid),
    .alloc_ticket      (early_ticket),
    .alloc_turn_park   (alloc_turn_park),
    .b3_walk           (b3_flit.walk),
    .span              (u_order.span)
);
