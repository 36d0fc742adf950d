// -----------------------------------------------------------------------------
// iv_ras_chk.sv : scrub queue and error injection checks
// -----------------------------------------------------------------------------

module iv_ras_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int DEPTH     = 4,
    parameter int NUM_MSHRS = 16
) (
    input logic clk,
    input logic rst_n,

    // scrub queue
    input logic [      DEPTH-1:0] slot_valid,
    input logic [LINE_ADDR_W-1:0] slot_line  [DEPTH],
    input logic                   push,
    input logic [$clog2(DEPTH)-1:0] push_slot,
    input logic                   step_valid,
    input logic                   step_take,
    input logic                   step_go,
    input logic                   step_drop,
    input logic                   step_retry,
    input logic [      WAY_W-1:0] step_way,
    input logic [     MSHR_W-1:0] step_entry,

    // decide stage and transaction table
    input logic                 b3_scrub,
    input logic [    WAY_W-1:0] b3_hit_way,
    input logic [    SET_W-1:0] b3_set,
    input logic [NUM_MSHRS-1:0] entry_locked,
    input entry_kind_e          entry_kind   [NUM_MSHRS],

    // scrub rewrite and the other late writers
    input logic             scrub_we,
    input logic [SET_W-1:0] scrub_set,
    input logic [WAY_W-1:0] scrub_way,
    input logic             scrub_done,
    input logic [MSHR_W-1:0] scrub_entry,
    input logic             atomic_we,
    input logic             hash_we,
    input logic             io_we,
    input logic             b4_data_valid,
    input logic             b5_second_access,

    // injection
    input logic               arm,
    input logic               done,
    input logic               tag_we,
    input logic               state_we,
    input logic               data_we,
    input logic               tag_flipped,
    input logic               state_flipped,
    input logic               data_flipped
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ---------------------------------------------------------------------------
  // Scrub queue
  // ---------------------------------------------------------------------------
  a_scrub_push_free :
  assert property (@(posedge clk) disable iff (!active) push |-> !slot_valid[push_slot]);

  for (genvar i = 0; i < DEPTH; i++) begin : g_pair
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_other
      a_scrub_no_duplicate :
      assert property (@(posedge clk) disable iff (!active)
          (slot_valid[i] && slot_valid[j]) |-> slot_line[i] != slot_line[j]);
    end
  end

  a_scrub_take_valid :
  assert property (@(posedge clk) disable iff (!active) step_take |-> step_valid);

  a_scrub_outcome_once :
  assert property (@(posedge clk) disable iff (!active) $onehot0({step_go, step_drop, step_retry}));

  a_scrub_outcome_at_decide :
  assert property (@(posedge clk) disable iff (!active)
      step_take |-> ##3 (b3_scrub && (step_go || step_drop || step_retry)));

  // ---------------------------------------------------------------------------
  // Scrub rewrite
  // ---------------------------------------------------------------------------
  // A scrub writes only the way it read, both beats, under its own entry.
  a_scrub_go_same_way :
  assert property (@(posedge clk) disable iff (!active) step_go |-> b3_hit_way == step_way);

  // verilog_format: off
  a_scrub_writes_read_way :
  assert property (@(posedge clk) disable iff (!active)
      step_go |-> ##7 (scrub_we && scrub_way == $past(b3_hit_way, 7) &&
      scrub_set == $past(b3_set, 7)) ##1 (scrub_we && scrub_done &&
      scrub_way == $past(b3_hit_way, 8) && scrub_entry == $past(step_entry, 8)));
  // verilog_format: on

  a_scrub_done_with_last_write :
  assert property (@(posedge clk) disable iff (!active) scrub_done |-> scrub_we && $past(scrub_we));

  // verilog_format: off
  a_scrub_writes_only_after_go :
  assert property (@(posedge clk) disable iff (!active)
      scrub_we |-> ($past(step_go, 7) || $past(step_go, 8)));

  a_scrub_under_lock :
  assert property (@(posedge clk) disable iff (!active)
      scrub_we |-> entry_locked[scrub_entry[$clog2(NUM_MSHRS)-1:0]] &&
      entry_kind[scrub_entry[$clog2(NUM_MSHRS)-1:0]] == KIND_MAINT);
  // verilog_format: on

  a_scrub_write_alone :
  assert property (@(posedge clk) disable iff (!active)
      scrub_we |-> !atomic_we && !hash_we && !io_we && !b4_data_valid && !b5_second_access);

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------
  // One corrupted write per arming, reported in the next cycle, and nothing
  // flipped once it has been reported until ARM falls.
  logic reported;
  logic corrupted;

  assign corrupted = (tag_we && tag_flipped) || (state_we && state_flipped) ||
      (data_we && data_flipped);

  always_ff @(posedge clk) begin
    if (!rst_n || !arm) reported <= 1'b0;
    else if (done) reported <= 1'b1;
  end

  a_inject_needs_arm :
  assert property (@(posedge clk) disable iff (!active) corrupted |-> arm);

  a_inject_done_follows :
  assert property (@(posedge clk) disable iff (!active) corrupted |=> done);

  a_inject_done_after_write :
  assert property (@(posedge clk) disable iff (!active) done |-> $past(corrupted));

  a_inject_once :
  assert property (@(posedge clk) disable iff (!active)
      (reported || done) |-> !tag_flipped && !state_flipped && !data_flipped);

endmodule
