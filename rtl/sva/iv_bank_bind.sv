// -----------------------------------------------------------------------------
// iv_bank_bind.sv : attaches the bank pipeline checkers
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_chk #(
    .RSP_DEPTH(RSP_DEPTH),
    .NUM_MSHRS(NUM_MSHRS)
) u_bank_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .req_valid          (xbar.req_valid),
    .req_ready          (xbar.req_ready),
    .rsp_valid          (xbar.rsp_valid),
    .rsp_beat           (xbar.rsp_beat),
    .rsp_ready          (xbar.rsp_ready),
    .issue_follow_replay(u_issue.pick_follow_replay),
    .rp_valid           (rp_valid),
    .tag_read           (rd_en),
    .tag_write          (tag_we),
    .b4_data_valid      (b4_data_op.valid),
    .b5_data_valid      (u_data.second_access),
    .b2_fill_read       (b2_fill_read),
    .b3_fill_read       (b3_fill_read),
    .pass_launch        (pass_launch),
    .atomic_launch      (atomic_launch),
    .dec_valid          (u_hash.hash_if.dec_valid),
    .rc_push            (u_hash.dec_next),
    .rc_push_ready      (u_hash.rc_push_ready),
    .hash_live          (hash_live),
    .alloc_valid        (alloc_valid),
    .dec_new            (u_hash.dec_new && !u_hash.dec_wait),
    .line_rsp_push      (line_rsp_push),
    .atomic_rsp_push    (atomic_rsp_push),
    .hash_rsp_push      (hash_rsp_push),
    .b3_commit          (b3_commit_valid),
    .hash_commit        (hash_rsp_push),
    .atomic_late_we     (atomic_late_we),
    .hash_late_we       (hash_late_we),
    .b5_second_access   (u_data.second_access),
    .held_release       (u_decide.arrival && !u_decide.held && b3_flit.walk.waited),
    .held_none          (u_decide.held_count == '0),
    .start_valid        (start_valid),
    .start_again        (b3_flit.walk.counted),
    .bucket_we          (hash_late_we),
    .bucket_set         (hash_late_set),
    .bucket_way         (hash_late_way),
    .bucket_entry       (u_hash.write_entry_q),
    .pass_valid         (u_mshr.pass_valid),
    .pass_set           (u_mshr.pass_set),
    .pass_way           (u_mshr.pass_way),
    .outcome_taken      (u_mshr.cmd.valid && u_mshr.cmd.consume_done &&
                         !(u_mshr.cmd.alloc && u_mshr.cmd.entry == b3_flit.entry)),
    .outcome_line_live  (b3_valid && b3_hit && !u_decide.hit_double),
    .outcome_written    (u_decide.state_way_we && WAY_W'(u_decide.state_way) == b3_hit_way),
    .class_in_step      (u_decide.is_req == (b3_valid && b3_flit.op == BOP_REQ) &&
                         u_decide.is_lead == (b3_valid && b3_flit.op == BOP_REQ && !b3_flit.follower) &&
                         u_decide.is_scrub == (b3_valid && b3_flit.op == BOP_SCRUB) &&
                         u_decide.is_drain == (b3_valid && b3_flit.op == BOP_DRAIN) &&
                         u_decide.is_snpwr == (b3_valid && b3_flit.op == BOP_SNPWR) &&
                         u_decide.is_tagfix == (b3_valid && b3_flit.op == BOP_TAGFIX) &&
                         u_decide.is_probe == (b3_flit.req.opcode == OP_PROBE) &&
                         u_decide.is_update == (b3_flit.req.opcode == OP_INSERT ||
                                                b3_flit.req.opcode == OP_UPSERT_ADD ||
                                                b3_flit.req.opcode == OP_DELETE) &&
                         u_decide.from_engine == (b3_flit.req.src < SRC_W'(NUM_PORTS))),
    .rsp_push           (rsp_push),
    .rsp_push_beat      (rsp_beat.beat),
    .rsp_push_last      (rsp_beat.last),
    .rsp_push_ready     (u_queues.rsp_push_ready),
    .rsp_credits        (rsp_credits)
);

// The decision checkers sit where the decide stage uses the decision, so
// they know when it is dropped.
bind iv_bank_decide iv_dir_decide_chk u_dir_decide_chk (
    .in     (dir_in),
    .out    (dir_out_plain),
    .discard(hit_double)
);

bind iv_bank_decide iv_dir_decide_chk u_dir_decide_pinned_chk (
    .in     (dir_in_pinned),
    .out    (dir_out_pinned),
    .discard(hit_double)
);
