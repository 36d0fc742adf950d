// -----------------------------------------------------------------------------
// iv_bank_pin_chk.sv : pins in the bank pipeline
// -----------------------------------------------------------------------------

module iv_bank_pin_chk
  import iv_pkg::*;
  import iv_pin_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_WAYS  = 16
) (
    input logic clk,
    input logic rst_n,

    // pin table request and answer at B3
    input logic    pin_valid,
    input pin_op_e pin_op,
    input logic    pin_granted,
    input logic    pin_state_write,
    input logic    pin_new_pinned,

    // the decide stage around it
    input logic              b3_commit,
    input logic              pass_launch,
    input iv_opcode_e        opcode,
    input logic              rsp_valid,
    input iv_result_e        rsp_result,
    input iv_mesi_e          rsp_state,
    input iv_pin_status_e    rsp_pin_status,
    input iv_result_e        pin_result,
    // a small build uses the low bits of the way fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WAY_W-1:0]  hit_way,
    /* verilator lint_on UNUSEDSIGNAL */

    // victim choice and the state row write
    input logic                             victim_pick,
    input logic [                WAY_W-1:0] victim_way,
    input logic [             NUM_WAYS-1:0] tag_valid,
    input logic [             NUM_WAYS-1:0] tag_error,
    input logic [             NUM_WAYS-1:0] double_error,
    input logic [NUM_WAYS*STATE_CODE_W-1:0] old_row,
    // the row write of the flit decided in the previous cycle
    input logic                             state_we,
    input logic [NUM_WAYS*STATE_CODE_W-1:0] new_row,

    // engine counts in the table
    input logic [NUM_PORTS-1:0][PIN_COUNT_W-1:0] engine_count
);

  localparam int WAY_BITS = $clog2(NUM_WAYS);

  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ---------------------------------------------------------------------------
  // Pinned ways before and after the write
  // ---------------------------------------------------------------------------
  iv_line_state_t      old_state [NUM_WAYS];
  iv_line_state_t      new_state [NUM_WAYS];
  logic [NUM_WAYS-1:0] old_pinned;
  logic [NUM_WAYS-1:0] old_pinned_q;
  logic [NUM_WAYS-1:0] cleared;
  logic [NUM_WAYS-1:0] allowed;
  logic [NUM_WAYS-1:0] allowed_q;
  logic                last_unpin;
  int                  new_count;

  assign last_unpin = pin_valid && (pin_op == PIN_OP_UNPIN) && pin_state_write && !pin_new_pinned;

  always_comb begin
    new_count = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      old_state[w]  = iv_line_state_t'(old_row[w*STATE_CODE_W+:STATE_W]);
      new_state[w]  = iv_line_state_t'(new_row[w*STATE_CODE_W+:STATE_W]);
      old_pinned[w] = tag_valid[w] && old_state[w].pinned;
      cleared[w]    = state_we && old_pinned_q[w] && !new_state[w].pinned;
      allowed[w]    = tag_error[w] || double_error[w] ||
          (last_unpin && (hit_way[WAY_BITS-1:0] == WAY_BITS'(w)));
      if (new_state[w].pinned) new_count++;
    end
  end

  always_ff @(posedge clk) begin
    old_pinned_q <= old_pinned;
    allowed_q    <= allowed;
  end

  // ---------------------------------------------------------------------------
  // Replacement
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active)
      victim_pick |-> !old_pinned[victim_way[WAY_BITS-1:0]])
  else $error("iv_bank_pin_chk: pinned way %0d chosen as victim", victim_way);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_clear
    assert property (@(posedge clk) disable iff (!active) cleared[w] |-> allowed_q[w])
    else $error("iv_bank_pin_chk: state write clears the pin of way %0d", w);
  end

  assert property (@(posedge clk) disable iff (!active) state_we |-> new_count <= NUM_WAYS - 2)
  else $error("iv_bank_pin_chk: a set keeps fewer than two unpinned ways");

  // ---------------------------------------------------------------------------
  // Table use
  // ---------------------------------------------------------------------------
  // one operation per cycle, on the pass that commits the response or the
  // probe pass that answers at its decision
  assert property (@(posedge clk) disable iff (!active)
      pin_valid |-> (b3_commit && rsp_valid) || (pass_launch && opcode == OP_PROBE))
  else $error("iv_bank_pin_chk: pin table used by a pass that does not respond");

  assert property (@(posedge clk) disable iff (!active)
      pin_valid && (opcode == OP_PIN || opcode == OP_UNPIN) |-> rsp_result == pin_result)
  else $error("iv_bank_pin_chk: PIN or UNPIN answered %0d, table said %0d", rsp_result, pin_result);

  assert property (@(posedge clk) disable iff (!active)
      rsp_valid && rsp_pin_status != PIN_STATUS_NONE |-> pin_valid)
  else $error("iv_bank_pin_chk: pin status without a table operation");

  assert property (@(posedge clk) disable iff (!active)
      pin_valid && pin_granted && opcode == OP_READ_SHARED |-> rsp_state == MESI_S)
  else $error("iv_bank_pin_chk: ReadShared that pins granted %0d", rsp_state);

  // The engine counts are written at B4, two cycles after the decision.
  // verilog_format: off
  assert property (@(posedge clk) disable iff (!active || !rst_n)
      $changed(engine_count) |-> $past(pin_valid && pin_granted, 2))
  else $error("iv_bank_pin_chk: engine count changed without a granted operation");
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) disable iff (!active) last_unpin);
  cover property (@(posedge clk) disable iff (!active)
      pin_valid && pin_granted && opcode == OP_READ_SHARED);
  cover property (@(posedge clk) disable iff (!active) victim_pick && new_count == NUM_WAYS - 2);

endmodule
