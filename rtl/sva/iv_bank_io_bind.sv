// -----------------------------------------------------------------------------
// iv_bank_io_bind.sv : attaches the host line operation checks
// -----------------------------------------------------------------------------

bind iv_bank iv_bank_io_chk u_bank_io_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .host_commit      (u_decide.responds && u_decide.from_host),
    .host_write_commit(u_decide.responds && u_decide.is_io_write),
    .commit_sharers   (u_decide.dir_state.sharers),
    .commit_exclusive (u_decide.dir_state.exclusive),
    .host_state_write (u_decide.is_lead && u_decide.from_host && u_decide.hit_write),
    .written_sharers  (u_decide.u_write.write_state.sharers),
    .host_image       (image_valid && b3_flit.req.src == SRC_IO),
    .b3_follower      (b3_valid && b3_flit.follower),
    .b3_strobe        (b3_flit.req.strobe),
    .io_launch        (io_launch),
    .b4_data_valid    (b4_data_op.valid),
    .b4_data_write    (b4_data_op.write),
    .b4_data_rmw      (b4_data_op.dest == DEST_RMW),
    .rmw_valid        (rmw_valid),
    .rmw_beat         (rmw_beat),
    .io_late_we       (io_late_we),
    .io_late_beat     (io_late_beat),
    .io_done          (io_done),
    .atomic_late_we   (atomic_late_we),
    .hash_late_we     (hash_late_we),
    .atomic_done      (atomic_done),
    .b5_second_access (u_data.second_access),
    .line_rsp_push    (line_rsp_push),
    .line_rsp_beat    (line_rsp_beat)
);
