// -----------------------------------------------------------------------------
// iv_xbar_bind.sv : attaches iv_xbar_chk to every iv_xbar
// -----------------------------------------------------------------------------

bind iv_xbar iv_xbar_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_BANKS(NUM_BANKS),
    .PORT_MSGS(PORT_MSGS),
    .IO_MSGS  (IO_MSGS)
) u_xbar_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (req_valid),
    .req_beat      (req_beat),
    .req_ready     (req_ready),
    .req_enq       (req_enq),
    .req_enq_bank  (req_enq_bank),
    .out_req_valid (out_req_valid),
    .out_req_beat  (out_req_beat),
    .out_req_ready (out_req_ready),
    .order_refused (order_refused),
    .rsp_valid     (rsp_valid),
    .rsp_beat      (rsp_beat),
    .rsp_ready     (rsp_ready),
    .out_rsp_valid (out_rsp_valid),
    .out_rsp_beat  (out_rsp_beat),
    .out_rsp_ready (out_rsp_ready),
    .delivered     (delivered),
    .bank_delivered(bank_delivered),
    .snp_valid     (snp_valid),
    .snp_req       (snp_req),
    .snp_ready     (snp_ready),
    .out_snp_valid (out_snp_valid),
    .out_snp       (out_snp),
    .out_snp_ready (out_snp_ready),
    .snp_take      (snp_take),
    .snpr_valid    (snpr_valid),
    .snpr_beat     (snpr_beat),
    .snpr_ready    (snpr_ready),
    .out_snpr_valid(out_snpr_valid),
    .out_snpr_beat (out_snpr_beat),
    .out_snpr_ready(out_snpr_ready)
);
