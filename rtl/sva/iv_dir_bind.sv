// -----------------------------------------------------------------------------
// iv_dir_bind.sv : attaches the directory checkers
// -----------------------------------------------------------------------------

bind iv_dir iv_dir_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_MSHRS(NUM_MSHRS)
) u_dir_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .commit_valid(dir.commit_valid),
    .commit_port (dir.commit_port),
    .job_valid   (dir.job_valid),
    .job         (dir.job),
    .job_ready   (dir.job_ready),
    .data_valid  (dir.data_valid),
    .data        (dir.data),
    .data_ready  (dir.data_ready),
    .done_valid  (dir.done_valid),
    .done        (dir.done),
    .busy        (dir.busy),
    .delivered   (xbar.delivered),
    .snp_valid   (xbar.snp_valid),
    .snp_req     (xbar.snp_req),
    .snp_ready   (xbar.snp_ready),
    .snpr_valid  (xbar.snpr_valid),
    .snpr_beat   (xbar.snpr_beat),
    .snpr_ready  (xbar.snpr_ready)
);
