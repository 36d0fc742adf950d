// -----------------------------------------------------------------------------
// iv_bank_io_chk.sv : host line operation checks in the bank
// -----------------------------------------------------------------------------

module iv_bank_io_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decide stage
    input logic                  host_commit,
    input logic                  host_write_commit,
    input logic [ MAX_PORTS-1:0] commit_sharers,
    input logic                  commit_exclusive,
    input logic                  host_state_write,
    input logic [ MAX_PORTS-1:0] written_sharers,
    input logic                  host_image,
    input logic                  b3_follower,
    input logic [BEAT_BYTES-1:0] b3_strobe,

    // merge and data array
    input logic io_launch,
    input logic b4_data_valid,
    input logic b4_data_write,
    input logic b4_data_rmw,
    input logic rmw_valid,
    input logic rmw_beat,
    input logic io_late_we,
    input logic io_late_beat,
    input logic io_done,
    input logic atomic_late_we,
    input logic hash_late_we,
    input logic atomic_done,
    input logic b5_second_access,

    // answers to the host port
    input logic         line_rsp_push,
    // only the destination, result and grant are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_rsp_beat_t line_rsp_beat
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ---------------------------------------------------------------------------
  // Coherence
  // ---------------------------------------------------------------------------
  // A host write takes effect only once every L1 copy is gone, and no host
  // operation ever adds a sharer.
  a_host_write_no_copy :
  assert property (@(posedge clk) disable iff (!active)
      host_write_commit |-> commit_sharers == '0 && !commit_exclusive);

  a_host_adds_no_sharer :
  assert property (@(posedge clk) disable iff (!active)
      host_state_write |-> (written_sharers & ~commit_sharers) == '0);

  a_host_answered :
  assert property (@(posedge clk) disable iff (!active)
      line_rsp_push && line_rsp_beat.dst == SRC_IO |-> line_rsp_beat.result == RES_OK &&
      line_rsp_beat.state == MESI_I);

  // ---------------------------------------------------------------------------
  // Allocation without a fetch
  // ---------------------------------------------------------------------------
  a_host_image_full :
  assert property (@(posedge clk) disable iff (!active) host_image |=> b3_follower && (&b3_strobe));

  // ---------------------------------------------------------------------------
  // Merge pipeline
  // ---------------------------------------------------------------------------
  a_merge_reads_line :
  assert property (@(posedge clk) disable iff (!active)
      io_launch |=> b4_data_valid && !b4_data_write && b4_data_rmw);

  a_merge_old_beats :
  assert property (@(posedge clk) disable iff (!active)
      io_launch |-> ##(DATA_OFFSET + 1 - COMMIT_OFFSET) (rmw_valid && !rmw_beat) ##1
      (rmw_valid && rmw_beat));

  a_merge_writes_on_time :
  assert property (@(posedge clk) disable iff (!active)
      io_launch |-> ##(IO_WRITE_OFFSET - COMMIT_OFFSET) (io_late_we && !io_late_beat) ##1
      (io_late_we && io_late_beat && io_done));

  a_merge_write_expected :
  assert property (@(posedge clk) disable iff (!active) io_late_we && !io_late_beat |-> $past(
      io_launch, IO_WRITE_OFFSET - COMMIT_OFFSET
  ));

  a_merge_write_alone :
  assert property (@(posedge clk) disable iff (!active)
      io_late_we |-> !atomic_late_we && !hash_late_we && !b4_data_valid && !b5_second_access);

  a_merge_done_alone :
  assert property (@(posedge clk) disable iff (!active) !(io_done && atomic_done));

  a_host_commit_known :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(host_commit));

endmodule
