// -----------------------------------------------------------------------------
// iv_bank_chk.sv : bank pipeline slot, queue and handshake checks
// -----------------------------------------------------------------------------

module iv_bank_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int RSP_DEPTH = 8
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
    input logic b5_data_valid,
    input logic b2_fill_read,
    input logic b3_fill_read,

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
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_req;
  assign unused_req = req_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
