// -----------------------------------------------------------------------------
// iv_dir_apply.sv : line state update after a snoop job
// -----------------------------------------------------------------------------

module iv_dir_apply
  import iv_pkg::*;
(
    input  iv_line_state_t state,
    // Entry, line and data port are carried for the caller, not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_snoop_job_t  job,
    input  iv_snoop_done_t done,
    /* verilator lint_on UNUSEDSIGNAL */
    output iv_line_state_t next
);

  logic [MAX_PORTS-1:0] kept;

  // Only a Downgrade leaves copies behind, and only where the port answered
  // with a valid state.
  assign kept = (job.kind == SNP_DOWNGRADE) ? (job.targets & done.still_held) : '0;

  always_comb begin
    next           = state;
    next.sharers   = (state.sharers & ~job.targets) | kept;
    next.exclusive = 1'b0;
    next.dirty     = state.dirty || done.dirty;
  end

endmodule
