// -----------------------------------------------------------------------------
// iv_bank_merge.sv : response, commit and snoop data merge
// -----------------------------------------------------------------------------

module iv_bank_merge
  import iv_pkg::*;
(
    // responses
    input  logic         line_rsp_push,
    input  iv_rsp_beat_t line_rsp_beat,
    input  logic         atomic_rsp_push,
    input  iv_rsp_beat_t atomic_rsp_beat,
    input  logic         hash_rsp_push,
    input  iv_rsp_beat_t hash_rsp_beat,
    output logic         rsp_push,
    output iv_rsp_beat_t rsp_beat,

    // directory commits
    input  logic              b3_commit_valid,
    input  logic [PORT_W-1:0] b3_commit_port,
    output logic              commit_valid,
    output logic [PORT_W-1:0] commit_port,

    // snoop data to the write-back buffer or the fill buffers
    input  logic snoop_to_wb,
    input  logic snoop_wb_ready,
    input  logic fb_snoop_ready,
    output logic snoop_ready
);

  // ===========================================================================
  // Responses and commits
  // ===========================================================================
  // The issue stage reserves every push and commit slot, so at most one
  // source is active in a cycle.
  always_comb begin
    rsp_push = line_rsp_push || atomic_rsp_push || hash_rsp_push;
    rsp_beat = line_rsp_beat;
    if (atomic_rsp_push) rsp_beat = atomic_rsp_beat;
    if (hash_rsp_push) rsp_beat = hash_rsp_beat;
  end

  // Hash answers grant no line and may be held at the port for issue order,
  // so they are kept out of the snoop-after-response count.
  assign commit_valid = b3_commit_valid;
  assign commit_port  = b3_commit_port;

  // ===========================================================================
  // Snoop data
  // ===========================================================================
  assign snoop_ready = snoop_to_wb ? snoop_wb_ready : fb_snoop_ready;

endmodule
