// -----------------------------------------------------------------------------
// iv_hash_chk.sv : hash engine pass and decision checks
// -----------------------------------------------------------------------------

module iv_hash_chk
  import iv_pkg::*;
  import iv_hash_pkg::*;
#(
    parameter int LATENCY = 3
) (
    input logic          clk,
    input logic          rst_n,
    input logic          pass_valid,
    input iv_hash_pass_t pass,
    input logic          dec_valid,
    // Field contents beyond these rules are compared by the testbench.
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_hash_dec_t  dec,
    input logic          err_valid,
    input iv_err_event_t err
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int RESERVED_LSB = BKT_NEXT_LSB + BKT_NEXT_W;
  localparam int RESERVED_W = BKT_VERSION_LSB - RESERVED_LSB;

  // ---------------------------------------------------------------------------
  // Pass history
  // ---------------------------------------------------------------------------
  iv_hash_pass_t                  history       [LATENCY];
  logic          [   LATENCY-1:0] history_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  iv_hash_pass_t                  passed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           was_update;
  logic          [HASH_VER_W-1:0] old_version;
  logic                           written;

  always_ff @(posedge clk) begin
    if (!rst_n) history_valid <= '0;
    else history_valid <= {history_valid[LATENCY-2:0], pass_valid};
    history[0] <= pass;
    for (int i = 1; i < LATENCY; i++) history[i] <= history[i-1];
  end

  assign passed      = history[LATENCY-1];
  assign old_version = passed.data[BKT_VERSION_LSB+:HASH_VER_W];
  assign was_update  = (passed.opcode == OP_INSERT) || (passed.opcode == OP_UPSERT_ADD);
  assign written     = (dec.kind == HASH_DONE) && (dec.write_beats != '0);

  // ---------------------------------------------------------------------------
  // Pass contract
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active)
      pass_valid |-> (pass.opcode == OP_PROBE) || (pass.opcode == OP_INSERT) ||
                     (pass.opcode == OP_UPSERT_ADD) || (pass.opcode == OP_DELETE));

  assert property (@(posedge clk) disable iff (!active)
      pass_valid && (pass.mode != HASH_WALK) |->
      ((pass.opcode == OP_INSERT) || (pass.opcode == OP_UPSERT_ADD)) &&
      ((pass.mode == HASH_FILL) || (pass.mode == HASH_LINK)));

  assert property (@(posedge clk) disable iff (!active)
      pass_valid && (pass.mode == HASH_WALK) |-> pass.depth <= pass.chain_limit_m1);

  assert property (@(posedge clk) disable iff (!active)
      pass_valid && ((pass.mode == HASH_FILL) || pass.free_valid) |->
      pass.free_slot < (pass.key16 ? HASH_SLOT_W'(BKT_SLOTS16) : HASH_SLOT_W'(BKT_SLOTS8)));

  assert property (@(posedge clk) disable iff (!active)
      pass_valid && (pass.mode == HASH_FILL) |-> pass.free_line == pass.line);

  // ---------------------------------------------------------------------------
  // Fixed latency, no stall
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active) pass_valid |-> ##LATENCY dec_valid);

  assert property (@(posedge clk) disable iff (!active)
      dec_valid |-> history_valid[LATENCY-1] && (dec.tag == passed.tag));

  // ---------------------------------------------------------------------------
  // Decision rules
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!active)
      dec_valid && (dec.kind == HASH_NEXT) |->
      (dec.result == RES_OK) && (dec.write_beats == '0) &&
      (dec.depth == passed.depth + HASH_DEPTH_W'(1)) && (passed.mode == HASH_WALK));

  assert property (@(posedge clk) disable iff (!active)
      dec_valid && (dec.kind == HASH_REVISIT) |->
      passed.free_valid && (dec.line == passed.free_line) && (dec.write_beats == '0) &&
      was_update);

  assert property (@(posedge clk) disable iff (!active)
      dec_valid && (dec.kind == HASH_NEW_BUCKET) |->
      was_update && (dec.write_beats == 2'b11) &&
      (dec.data[BKT_VERSION_LSB+:HASH_VER_W] == HASH_VER_W'(1)) &&
      (dec.data[BKT_NEXT_LSB+:BKT_NEXT_W] == '0));

  assert property (@(posedge clk) disable iff (!active)
      dec_valid && (dec.write_beats != '0) |-> dec.write_beats[0]);

  assert property (@(posedge clk) disable iff (!active)
      dec_valid && (passed.opcode == OP_PROBE) |-> (dec.write_beats == '0));

  assert property (@(posedge clk) disable iff (!active)
      dec_valid && (passed.poison != '0) |-> (dec.result == RES_POISON));

  assert property (@(posedge clk) disable iff (!active)
      dec_valid && (dec.result == RES_POISON) |->
      (dec.kind == HASH_DONE) && (dec.write_beats == '0) &&
      (dec.payload == '0) && (dec.version == '0));

  assert property (@(posedge clk) disable iff (!active)
      dec_valid && written |->
      (dec.data[BKT_VERSION_LSB+:HASH_VER_W] == old_version + HASH_VER_W'(1)) &&
      (dec.data[RESERVED_LSB+:RESERVED_W] == passed.data[RESERVED_LSB+:RESERVED_W]) &&
      (dec.data[BKT_OCC_LSB+BKT_SLOTS8+:32-BKT_SLOTS8] ==
       passed.data[BKT_OCC_LSB+BKT_SLOTS8+:32-BKT_SLOTS8]));

  assert property (@(posedge clk) disable iff (!active)
      err_valid |-> dec_valid && (dec.result == RES_POISON) &&
      (err.code == ERR_CORRUPT_CHAIN) && (err.addr[LINE_OFF_W-1:0] == '0));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) disable iff (!active) dec_valid && (dec.kind == HASH_NEXT));
  cover property (@(posedge clk) disable iff (!active) dec_valid && (dec.kind == HASH_REVISIT));
  cover property (@(posedge clk) disable iff (!active) dec_valid && (dec.kind == HASH_NEW_BUCKET));
  cover property (@(posedge clk) disable iff (!active) err_valid);
  cover property (@(posedge clk) disable iff (!active) dec_valid && written && (old_version == '1));
  cover property (@(posedge clk) disable iff (!active) pass_valid ##1 pass_valid ##1 pass_valid);

endmodule
