// -----------------------------------------------------------------------------
// iv_bank_pin_bind.sv : attaches the bank pin checker
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_pin_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_WAYS (NUM_WAYS)
) u_bank_pin_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pin_valid      (pin_if.valid),
    .pin_op         (pin_if.op),
    .pin_granted    (pin_if.granted),
    .pin_state_write(pin_if.state_write),
    .pin_new_pinned (pin_if.new_pinned),
    .b3_commit      (b3_commit_valid),
    .pass_launch    (pass_launch),
    .opcode         (b3_flit.req.opcode),
    .rsp_valid      (u_decide.rsp_op.valid),
    .rsp_result     (u_decide.rsp_op.beat.result),
    .rsp_state      (u_decide.rsp_op.beat.state),
    .rsp_pin_status (u_decide.rsp_op.beat.pin_status),
    .pin_result     (pin_if.result),
    .hit_way        (b3_hit_way),
    // A clean that moves a dirty line to the write-back buffer arms its entry
    // as a fill does, but on the line's own way, so it chooses no victim.
    .victim_pick    (u_decide.cmd.arm_later && !u_decide.sweep_active),
    .victim_way     (u_decide.victim_way),
    .tag_valid      (b3_tag_valid),
    .tag_error      (b3_tag_error),
    .double_error   (u_decide.double_error),
    .old_row        (u_decide.code_row),
    .state_we       (b4_state_we),
    .new_row        (b4_state_wrow),
    .engine_count   (u_pin.engine_count)
);
