// -----------------------------------------------------------------------------
// iv_ras_sweep_step.sv : B3 decision for one sweep step
// -----------------------------------------------------------------------------

module iv_ras_sweep_step
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
(
    // flit at B3 and its lookup
    input logic             b3_valid,
    // only the op, line, set, entry, token and request fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_flit_t       b3_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             hit,
    input logic [WAY_W-1:0] hit_way,
    input logic             hit_double,
    input logic             locked,

    // line state after the bypass and the job outcome, and the directory
    // decision on it
    input iv_line_state_t       state,
    input logic                 applied,
    input logic                 snoop,
    input iv_snoop_e            snoop_kind,
    input logic [MAX_PORTS-1:0] snoop_targets,

    // free resources
    input logic              free_valid,
    input logic [MSHR_W-1:0] free_entry,
    input logic              wb_free_valid,
    input logic [  WB_W-1:0] wb_free,
    input logic              wb_holds,

    // commands
    output logic                 active,
    output b3_cmd_t              cmd,
    output data_op_t             data_op,
    output logic                 state_write,
    output iv_line_state_t       state_next,
    output logic                 drop,
    output logic                 keep,
    output logic                 arm,
    output logic                 finish_entry,
    output logic    [MSHR_W-1:0] entry,

    // outcome for the sweep unit
    output logic                 scan_valid,
    output logic                 result_valid,
    output sweep_result_e        result,
    output logic                 pinned
);

  // ===========================================================================
  // Flit kind
  // ===========================================================================
  // A scan flit only reads the set's tags for the sweep unit. It is marked by
  // req.last low, because every step flit is a one-beat message.
  logic is_sweep;
  logic step;
  logic second;
  logic op_clean;
  logic op_invalidate;

  assign is_sweep      = b3_valid && (b3_flit.op == BOP_SWEEP);
  assign scan_valid    = is_sweep && !b3_flit.req.last;
  assign step          = is_sweep && b3_flit.req.last;
  assign second        = step && b3_flit.token;
  assign op_clean      = (b3_flit.req.opcode == OP_CLEAN) || (b3_flit.req.opcode == OP_CLEAN_INV);
  assign op_invalidate = (b3_flit.req.opcode == OP_INVALIDATE) ||
      (b3_flit.req.opcode == OP_CLEAN_INV);

  // ===========================================================================
  // Decision
  // ===========================================================================
  // A line with an uncorrectable state is left to the recall of its next
  // request, because its sharers cannot be trusted.
  logic go;
  logic open_job;
  logic finishing;
  logic clean_now;
  logic wb_ok;
  logic move;

  assign go        = step && hit && !locked && !hit_double;
  assign open_job  = go && !second && snoop && free_valid;
  assign finishing = go && (second || !snoop);
  assign clean_now = finishing && op_clean && state.dirty;
  assign wb_ok     = wb_free_valid && !wb_holds && (second || free_valid);
  assign move      = clean_now && wb_ok;

  assign active = step;
  assign entry  = second ? b3_flit.entry : free_entry;
  assign keep   = move && !op_invalidate;
  assign arm    = move;

  always_comb begin
    result_valid = step;
    result       = SWEEP_DONE;
    if (step && hit && locked) result = SWEEP_RETRY;
    else if (go && !second && snoop) result = free_valid ? SWEEP_WAIT : SWEEP_RETRY;
    else if (clean_now && !wb_ok) result = SWEEP_RETRY;
  end

  // The line is finished when its state is written. A pinned line is never
  // dropped, and its dirty data is kept when it is only invalidated.
  assign state_write  = finishing && !(clean_now && !wb_ok);
  assign drop         = state_write && op_invalidate && !state.pinned;
  assign pinned       = state_write && state.pinned;
  assign finish_entry = second && !move && (result == SWEEP_DONE);

  always_comb begin
    state_next = state;
    if (clean_now) state_next.dirty = 1'b0;
    if (drop) state_next = '0;
  end

  // ===========================================================================
  // Transaction entry and data move
  // ===========================================================================
  always_comb begin
    cmd              = '0;
    cmd.valid        = open_job || move || (second && applied && (result == SWEEP_DONE));
    cmd.alloc        = open_job || move;
    cmd.entry        = entry;
    cmd.kind         = KIND_MAINT;
    cmd.line         = b3_flit.line;
    cmd.set          = b3_flit.set;
    cmd.way          = hit_way;
    cmd.victim_line  = b3_flit.line;
    cmd.job          = open_job;
    cmd.job_kind     = snoop_kind;
    cmd.job_targets  = snoop_targets;
    cmd.wb_alloc     = move;
    cmd.wb           = wb_free;
    cmd.wb_dirty     = 1'b1;
    cmd.arm_later    = move;
    // A retried second step leaves the recall outcome with its entry, because
    // the state row does not yet hold the snoop's answer.
    cmd.consume_done = second && applied && (result == SWEEP_DONE);
    // the second step owns its entry's lock, as the head of that lock's list does
    cmd.from_list    = '{kind: LIST_LOCK, index: b3_flit.entry};
  end

  always_comb begin
    data_op          = '0;
    data_op.valid    = move;
    data_op.set      = b3_flit.set;
    data_op.way      = hit_way;
    data_op.dest     = DEST_WB;
    data_op.wb       = wb_free;
    data_op.wb_entry = entry;
    data_op.line     = b3_flit.line;
  end

endmodule
