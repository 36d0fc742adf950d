// -----------------------------------------------------------------------------
// iv_pin_bind.sv : attaches the pin table checker
// -----------------------------------------------------------------------------

bind iv_pin iv_pin_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_WAYS   (NUM_WAYS),
    .NUM_ENTRIES(NUM_ENTRIES),
    .COUNT_W    (COUNT_W)
) u_pin_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .quota       (quota),
    .valid       (pin.valid),
    .op          (pin.op),
    .engine      (pin.engine),
    .pinned      (pin.pinned),
    .pin_index   (pin.pin_index),
    .set_pinned  (pin.set_pinned),
    .granted     (pin.granted),
    .result      (pin.result),
    .status      (pin.status),
    .cause       (pin.cause),
    .state_write (pin.state_write),
    .new_pinned  (pin.new_pinned),
    .new_pin_index(pin.new_pin_index),
    .err_valid   (pin.err_valid),
    .err         (pin.err),
    .engine_count(engine_count),
    .held_valid  (held_valid),
    .held_index  (held_index),
    .free        (u_free.free),
    .update_valid(update_valid),
    .update_kind (update_kind),
    .update_index(update_index),
    .update_engine(PORT_W'(update_engine)),
    .old_count   (old_count),
    .at_max      (at_max),
    .at_one      (at_one),
    .counts      (u_counts.g_array.mem)
);
