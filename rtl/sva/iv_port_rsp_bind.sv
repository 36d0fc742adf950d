// -----------------------------------------------------------------------------
// iv_port_rsp_bind.sv : port response checker binding
// -----------------------------------------------------------------------------

bind iv_port_rsp iv_port_rsp_chk u_port_rsp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hash_issue      (hash_issue),
    .hash_issue_id   (hash_issue_id),
    .order_push_ready(order_push_ready),
    .order_valid     (order_valid),
    .order_id        (order_id),
    .order_pop       (order_pop),
    .held            (held),
    .hold_write      (hold_write),
    .release_fire    (release_fire),
    .xbar_fire       (xbar_fire),
    .rsp_valid       (rsp_valid),
    .rsp_hash        (rsp_hash),
    .rsp_id          (rsp_beat.id),
    .rsp_last        (rsp_beat.last),
    .rsp_ready       (rsp_ready),
    .eng_rsp_valid   (eng_rsp_valid),
    .eng_rsp_ready   (eng_rsp_ready),
    .eng_rsp_id      (eng_rsp_id),
    .eng_rsp_opcode  (eng_rsp_opcode),
    .eng_rsp_last    (eng_rsp_last)
);
