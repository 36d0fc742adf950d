// -----------------------------------------------------------------------------
// iv_ras_bind.sv : attaches the scrub and injection checker
// -----------------------------------------------------------------------------

bind iv_bank iv_ras_chk #(
    .DEPTH    (4),
    .NUM_MSHRS(NUM_MSHRS)
) u_ras_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_valid      (u_scrub.slot_valid),
    .slot_line       (u_scrub.slot_line),
    .push            (u_scrub.found_valid && !u_scrub.duplicate && u_scrub.free_any),
    .push_slot       (u_scrub.free_slot),
    .step_valid      (scrub_step_valid),
    .step_take       (scrub_step_take),
    .step_go         (scrub_go),
    .step_drop       (scrub_drop),
    .step_retry      (scrub_retry),
    .step_way        (b3_flit.way),
    .step_entry      (cmd.entry),
    .b3_scrub        (b3_valid && b3_flit.op == iv_bank_pkg::BOP_SCRUB),
    .b3_hit_way      (b3_hit_way),
    .b3_set          (b3_flit.set),
    .entry_locked    (u_mshr.locked),
    .entry_kind      (u_mshr.kind),
    .scrub_we        (scrub_late_we),
    .scrub_set       (scrub_late_set),
    .scrub_way       (scrub_late_way),
    .scrub_done      (scrub_done),
    .scrub_entry     (scrub_entry),
    .atomic_we       (atomic_late_we),
    .hash_we         (hash_late_we),
    .io_we           (io_late_we),
    .b4_data_valid   (b4_data_op.valid),
    .b5_second_access(u_data.second_access),
    .arm             (maint.inject_arm),
    .done            (maint.inject_done),
    .tag_we          (tag_we),
    .state_we        (state_way_we),
    .data_we         (array_write),
    .tag_flipped     (tag_flip != '0),
    .state_flipped   (u_inject.armed && u_inject.target == INJECT_STATE),
    .data_flipped    (data_flip != '0)
);
