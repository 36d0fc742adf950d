// -----------------------------------------------------------------------------
// iv_port_bind.sv : engine port checker binding
// -----------------------------------------------------------------------------

bind iv_port iv_port_chk #(
    .NUM_BANKS(NUM_BANKS),
    .SLOTS    (SLOTS)
) u_port_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .block_ready   (block_ready),
    .eng_req_credit(eng_req_credit),
    .engine_credits(engine_credits),
    .return_pending(return_pending),
    .local_count   (local_count),
    .slot_busy     (slot_busy),
    .take          (take),
    .alloc_possible(alloc_possible),
    .local_overflow(local_overflow),
    .id_in_use     (id_in_use),
    .req_valid     (req_valid),
    .req_beat      (req_beat),
    .req_ready     (req_ready),
    .delivered     (delivered),
    .rsp_valid     (rsp_valid),
    .rsp_beat      (rsp_beat),
    .rsp_ready     (rsp_ready),
    .eng_rsp_valid (eng_rsp_valid),
    .eng_rsp_ready (eng_rsp_ready),
    .eng_rsp_id    (eng_rsp_id),
    .eng_rsp_last  (eng_rsp_last),
    .eng_rsp_data  (eng_rsp_data),
    .snp_valid     (snp_valid),
    .snp           (snp),
    .snp_ready     (snp_ready),
    .eng_snp_valid (eng_snp_valid),
    .eng_snp_ready (eng_snp_ready),
    .eng_snp_kind  (eng_snp_kind),
    .eng_snp_line  (eng_snp_line),
    .eng_snpr_valid(eng_snpr_valid),
    .eng_snpr_ready(eng_snpr_ready),
    .eng_snpr_line (eng_snpr_line),
    .eng_snpr_state(eng_snpr_state),
    .eng_snpr_last (eng_snpr_last),
    .snpr_valid    (snpr_valid),
    .snpr_beat     (snpr_beat),
    .snpr_ready    (snpr_ready)
);
