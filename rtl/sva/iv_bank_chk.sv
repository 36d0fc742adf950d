// -----------------------------------------------------------------------------
// iv_bank_chk.sv : bank pipeline slot, queue and handshake checks
// -----------------------------------------------------------------------------

module iv_bank_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int RSP_DEPTH = 8,
    parameter int NUM_MSHRS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // crossbar side
    input logic         req_valid,
    input logic         req_ready,
    input logic         rsp_valid,
    input iv_rsp_beat_t rsp_beat,
    input logic         rsp_ready,

    // issue and array ports
    input logic issue_follow_replay,
    input logic rp_valid,
    input logic tag_read,
    input logic tag_write,
    input logic b4_data_valid,
    input logic b5_data_valid,  // second beat of a two-beat access
    input logic b2_fill_read,
    input logic b3_fill_read,

    // bucket passes and atomics
    input logic                pass_launch,
    input logic                atomic_launch,
    input logic                dec_valid,
    input logic                rc_push,
    input logic                rc_push_ready,
    input logic [RC_CNT_W-1:0] hash_live,
    input logic                alloc_valid,
    input logic                dec_new,
    input logic                line_rsp_push,
    input logic                atomic_rsp_push,
    input logic                hash_rsp_push,
    input logic                b3_commit,
    input logic                hash_commit,
    input logic                atomic_late_we,
    input logic                hash_late_we,
    input logic                b5_second_access,

    // held inserts and upserts
    input logic                held_release,
    input logic                held_none,
    input logic                start_valid,
    input logic                start_again,

    // bucket rewrites, each under its walk's pass lock
    input logic                   bucket_we,
    input logic [    SET_W-1:0]   bucket_set,
    input logic [    WAY_W-1:0]   bucket_way,
    input logic [   MSHR_W-1:0]   bucket_entry,
    input logic [NUM_MSHRS-1:0]   pass_valid,
    input logic [    SET_W-1:0]   pass_set     [NUM_MSHRS],
    input logic [    WAY_W-1:0]   pass_way     [NUM_MSHRS],

    // snoop job outcomes taken at decide
    input logic outcome_taken,
    input logic outcome_line_live,
    input logic outcome_written,

    // the flit class registered ahead of decide, against the flit itself
    input logic class_in_step,

    // response queue
    input logic                           rsp_push,
    input logic                           rsp_push_beat,
    input logic                           rsp_push_last,
    input logic                           rsp_push_ready,
    input logic [$clog2(RSP_DEPTH+1)-1:0] rsp_credits
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ---------------------------------------------------------------------------
  // Reservation table
  // ---------------------------------------------------------------------------
  a_data_slot_once :
  assert property (@(posedge clk) disable iff (!active) !(b4_data_valid && b5_data_valid));

  a_tag_port_once :
  assert property (@(posedge clk) disable iff (!active) !(tag_read && tag_write));

  a_fill_read_once :
  assert property (@(posedge clk) disable iff (!active) !(b2_fill_read && b3_fill_read));

  a_follower_ready :
  assert property (@(posedge clk) disable iff (!active) issue_follow_replay |-> rp_valid);

  // ---------------------------------------------------------------------------
  // Bucket passes and atomics
  // ---------------------------------------------------------------------------
  // A pass is decided by the hash engine exactly at its reserved offset, and
  // an atomic answers exactly at its own.
  a_hash_decision_on_time :
  assert property (@(posedge clk) disable iff (!active)
      pass_launch |-> ##(HASH_DEC_OFFSET - COMMIT_OFFSET) dec_valid);

  // verilog_format: off
  a_hash_decision_expected :
  assert property (@(posedge clk) disable iff (!active)
      dec_valid |-> $past(pass_launch, HASH_DEC_OFFSET - COMMIT_OFFSET));
  // verilog_format: on

  a_atomic_answer_on_time :
  assert property (@(posedge clk) disable iff (!active)
      atomic_launch |-> ##(ATOMIC_RSP_OFFSET - COMMIT_OFFSET) atomic_rsp_push);

  a_recirc_no_overflow :
  assert property (@(posedge clk) disable iff (!active) rc_push |-> rc_push_ready);

  a_passes_bounded :
  assert property (@(posedge clk) disable iff (!active) 32'(hash_live) <= RC_DEPTH);

  // a pass that waits for its allocation turn asks for no line
  a_alloc_before_new_bucket :
  assert property (@(posedge clk) disable iff (!active) dec_new |-> $past(alloc_valid));

  // entry numbers are carried at full width, small builds use fewer bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MSHR_W-1:0] bucket_entry_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(NUM_MSHRS)-1:0] bucket_index;

  assign bucket_entry_full = bucket_entry;
  assign bucket_index = bucket_entry_full[$clog2(NUM_MSHRS)-1:0];

  // a bucket pass lock is held from decide until its rewrite ends
  a_rewrite_under_pass_lock :
  assert property (@(posedge clk) disable iff (!active)
      bucket_we |-> pass_valid[bucket_index] && pass_set[bucket_index] == bucket_set &&
      pass_way[bucket_index] == bucket_way);

  // a held insert or upsert is released only while one is counted as held,
  // and an operation is counted as unfinished once
  a_held_no_underflow :
  assert property (@(posedge clk) disable iff (!active) held_release |-> !held_none);

  a_counted_once :
  assert property (@(posedge clk) disable iff (!active) start_valid |-> !start_again);

  // every reserved slot is used by its owner only
  // verilog_format: off
  a_one_response_source :
  assert property (@(posedge clk) disable iff (!active)
      $onehot0({line_rsp_push, atomic_rsp_push, hash_rsp_push}));
  // verilog_format: on

  a_one_commit_source :
  assert property (@(posedge clk) disable iff (!active) !(b3_commit && hash_commit));

  a_late_write_alone :
  assert property (@(posedge clk) disable iff (!active)
      (atomic_late_we || hash_late_we) |-> !(atomic_late_we && hash_late_we) &&
      !b4_data_valid && !b5_second_access);

  // ---------------------------------------------------------------------------
  // Job outcomes
  // ---------------------------------------------------------------------------
  // An outcome taken from an entry on a pass that leaves the hit line's state
  // unwritten is lost, and the line keeps the sharers from before the snoop.
  a_outcome_taken_written :
  assert property (@(posedge clk) disable iff (!active)
      outcome_taken && outcome_line_live |-> outcome_written)
  else $error("job outcome taken on a pass that does not write the line state");

  a_class_in_step :
  assert property (@(posedge clk) disable iff (!active) class_in_step)
  else $error("decide's registered flit class differs from its flit");

  // ---------------------------------------------------------------------------
  // Response queue
  // ---------------------------------------------------------------------------
  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!active) rsp_push |-> rsp_push_ready);

  a_rsp_credits_bound :
  assert property (@(posedge clk) disable iff (!active) 32'(rsp_credits) <= RSP_DEPTH);

  a_rsp_beats_together :
  assert property (@(posedge clk) disable iff (!active)
      rsp_push && !rsp_push_last |=> rsp_push && rsp_push_last && rsp_push_beat);

  // ---------------------------------------------------------------------------
  // Crossbar handshakes
  // ---------------------------------------------------------------------------
  a_no_request_before_init :
  assert property (@(posedge clk) disable iff (!active) req_ready |-> init_done);

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!active)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_beat
  ));

  // request beats are checked by the crossbar's own checker
  logic unused_req;
  assign unused_req = req_valid;

endmodule
