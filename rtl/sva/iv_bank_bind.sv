// -----------------------------------------------------------------------------
// iv_bank_bind.sv : attaches the bank pipeline checkers
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_chk #(
    .RSP_DEPTH(RSP_DEPTH)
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
    .b5_data_valid      (u_data.b5_data_op.valid),
    .b2_fill_read       (b2_fill_read),
    .b3_fill_read       (b3_fill_read),
    .rsp_push           (rsp_push),
    .rsp_push_beat      (rsp_beat.beat),
    .rsp_push_last      (rsp_beat.last),
    .rsp_push_ready     (u_queues.rsp_push_ready),
    .rsp_credits        (rsp_credits)
);
