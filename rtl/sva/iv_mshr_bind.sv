// -----------------------------------------------------------------------------
// iv_mshr_bind.sv : attaches the transaction table checkers
// -----------------------------------------------------------------------------

bind iv_mshr iv_mshr_chk #(
    .NUM_MSHRS(NUM_MSHRS),
    .RB_SLOTS (RB_SLOTS)
) u_mshr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .locked      (locked),
    .line        (line),
    .victim_valid(victim_valid),
    .victim_line (victim_line),
    .set         (set),
    .way         (way),
    .valid       (valid),
    .kind        (kind),
    .busy        (busy),
    .pass_valid  (pass_valid),
    .chain_valid (chain_valid),
    .chain_line  (chain_line),
    .keep_valid  (keep_valid),
    .keep_line   (keep_line),
    .pass_line   (pass_line),
    .pass_set    (pass_set),
    .pass_way    (pass_way),
    .pass_end    (pass_clear || walk_done || walk_done_late),
    .pass_end_entry(pass_clear ? pass_clear_entry : (walk_done ? walk_done_entry :
                    walk_done_late_entry)),
    .cmd         (cmd),
    .b3_line     (b3_flit.line),
    .lock_walker (lock_walker),
    .slot_valid  (u_lists.slot_valid),
    .slot_list   (u_lists.slot_list),
    .head        (u_lists.head),
    .filled      (u_lists.filled),
    .rb_free     (rb_free),
    .replay_valid(rp_valid),
    .replay_held (u_lists.rp_held),
    .wb_valid    (u_wb.valid),
    .wb_line     (u_wb.line),
    .job_valid   (job_valid),
    .job         (job),
    .job_ready   (job_ready),
    .rd_valid    (mem.rd_valid),
    .rd_req      (mem.rd_req),
    .rd_ready    (mem.rd_ready),
    .wbq_valid   (mem.wb_valid),
    .wbq_beat    (mem.wb_beat),
    .wbq_ready   (mem.wb_ready)
);
