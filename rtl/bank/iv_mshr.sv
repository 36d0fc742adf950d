// -----------------------------------------------------------------------------
// iv_mshr.sv : transaction table with line locks
// -----------------------------------------------------------------------------

module iv_mshr
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_WAYS  = 16,
    parameter int NUM_MSHRS = 16,
    parameter int RB_SLOTS  = rb_slots(NUM_MSHRS)
) (
    input logic clk,
    input logic rst_n,

    // decide stage
    input  b3_cmd_t                        cmd,
    input  bank_flit_t                     b3_flit,
    // set of the flit in B2, for the set checks of the next cycle
    input  logic           [    SET_W-1:0] b2_set,
    input  logic           [LINE_ADDR_W-1:0] b2_line,
    output logic           [NUM_MSHRS-1:0] lock_match,
    output logic           [NUM_MSHRS-1:0] chain_match,
    output logic           [ NUM_WAYS-1:0] way_locked,
    output logic                           way_owner_valid,
    output logic           [   MSHR_W-1:0] way_owner,
    output logic                           free_valid,
    output logic                           free_spare,
    output logic           [   MSHR_W-1:0] free_entry,
    output logic                           wb_free_valid,
    output logic           [     WB_W-1:0] wb_free,
    output logic                           wb_holds,
    output logic                           park_match,
    output list_id_t                       park_list,
    output logic                           park_any,
    output logic                           park_guard,
    output logic           [    GUARD_W-1:0] park_guard_slot,
    output logic                           park_order,
    output logic                           res_hash_match,
    output logic                           walk_lock,
    output logic                           token_done,
    output iv_snoop_job_t                  token_job,
    output logic                           token_same,
    output iv_snoop_done_t                 token_outcome,
    output logic                           entry_poison,
    output logic                           pf_room,
    output logic                           entry_alloc,

    // what a parking flit leaves in the replay buffer
    input  iv_req_beat_t                   park_req,
    input  walk_t                          park_walk,
    input  logic         [LINE_ADDR_W-1:0] park_line,
    input  logic                           park_line_next,

    // new overflow bucket beats written into an entry's fill buffer
    input  logic                           image_we,
    // entry numbers are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [   MSHR_W-1:0] image_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           drain_done,
    input  logic                           snpwr_done,
    // entry numbers are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [   MSHR_W-1:0] done_entry,
    input  logic                           arm_valid,
    input  logic           [   MSHR_W-1:0] arm_entry,
    input  logic                           rmw_done,
    input  logic           [   MSHR_W-1:0] rmw_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // bucket pass locks and the end of a walk
    input  logic                           pass_clear,
    input  logic           [   MSHR_W-1:0] pass_clear_entry,
    input  logic                           keep_set,
    input  logic         [LINE_ADDR_W-1:0] keep_line_in,
    input  logic                           walk_done,
    input  logic           [   MSHR_W-1:0] walk_done_entry,
    input  logic                           walk_done_late,
    input  logic           [   MSHR_W-1:0] walk_done_late_entry,
    input  logic                           pin_turn_advance,
    // every port's hash operations clear to take effect
    input  logic           [MAX_PORTS-1:0][NUM_IDS-1:0] clear,
    // guards in force, a guard ended, and the guards that waiters name
    input  logic           [GUARD_SLOTS-1:0] guard_active,
    input  logic                           guard_released,
    output logic           [GUARD_SLOTS-1:0] guard_waited_on,
    input  logic                           maint_finish,
    // entry numbers are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [   MSHR_W-1:0] maint_finish_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           wb_keep,
    // a walk parked for its allocation turn may replay
    input  logic           [NUM_MSHRS-1:0] alloc_turn_ready,

    // sweep progress
    output logic           [NUM_MSHRS-1:0] maint_ready,
    output logic           [NUM_MSHRS-1:0] fill_busy,
    output logic         [LINE_ADDR_W-1:0] fill_line [NUM_MSHRS],
    output logic           [ RB_SLOTS-1:0] parked,
    output logic         [LINE_ADDR_W-1:0] parked_line [RB_SLOTS],
    output logic          [WB_ENTRIES-1:0] wb_busy,

    // issue stage
    output logic                         drain_valid,
    output bank_op_e                     drain_op,
    output logic       [     MSHR_W-1:0] drain_entry,
    output logic       [      WAY_W-1:0] drain_way,
    output logic       [LINE_ADDR_W-1:0] drain_line,
    input  logic                         drain_take,
    output logic                         rp_valid,
    output bank_flit_t                   rp_flit,
    input  logic                         rp_take,
    output logic       [         RB_W:0] rb_free,

    // victim beats from the data stage
    input logic              move_we,
    input logic [  WB_W-1:0] move_index,
    input logic              move_beat,
    input logic [BEAT_W-1:0] move_data,
    input logic              move_poison,

    // directory engine
    output logic           job_valid,
    output iv_snoop_job_t  job,
    input  logic           job_ready,
    input  logic           done_valid,
    input  iv_snoop_done_t done,
    input  logic           snoop_valid,
    input  iv_snoop_data_t snoop_data,
    output logic           snoop_to_wb,
    output logic           snoop_wb_ready,

    // memory ports
    iv_bank_mem_if.bank mem
);

  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  // ===========================================================================
  // Entry state
  // ===========================================================================
  logic           [  NUM_MSHRS-1:0] valid;
  logic           [  NUM_MSHRS-1:0] locked;
  logic           [  NUM_MSHRS-1:0] busy;
  entry_kind_e                      kind          [NUM_MSHRS];
  logic           [LINE_ADDR_W-1:0] line          [NUM_MSHRS];
  logic           [      SET_W-1:0] set           [NUM_MSHRS];
  logic           [      WAY_W-1:0] way           [NUM_MSHRS];
  logic           [  NUM_MSHRS-1:0] victim_valid;
  logic           [LINE_ADDR_W-1:0] victim_line   [NUM_MSHRS];

  // A walk's entry keeps the chain lock on the head line, which locks no way,
  // while the entry serves one bucket at a time: as HASH under a bucket pass
  // lock from decide to the rewrite, or as FILL, COHERENT or ALLOC.
  logic           [  NUM_MSHRS-1:0] chain_valid;
  logic           [LINE_ADDR_W-1:0] chain_line    [NUM_MSHRS];
  logic           [  NUM_MSHRS-1:0] keep_valid;
  logic           [LINE_ADDR_W-1:0] keep_line     [NUM_MSHRS];
  logic           [  NUM_MSHRS-1:0] pass_valid;
  logic           [LINE_ADDR_W-1:0] pass_line     [NUM_MSHRS];
  logic           [      SET_W-1:0] pass_set      [NUM_MSHRS];
  logic           [      WAY_W-1:0] pass_way      [NUM_MSHRS];
  logic           [  NUM_MSHRS-1:0] pass_end;

  // snoop job
  logic           [  NUM_MSHRS-1:0] job_armed;
  logic           [  NUM_MSHRS-1:0] job_pending;
  logic           [  NUM_MSHRS-1:0] job_active;
  iv_snoop_e                        job_kind      [NUM_MSHRS];
  logic           [  MAX_PORTS-1:0] job_targets   [NUM_MSHRS];
  logic           [  NUM_MSHRS-1:0] outcome_valid;
  iv_snoop_done_t                   outcome       [NUM_MSHRS];

  // fill
  logic           [  NUM_MSHRS-1:0] rd_pending;
  logic         [ BEAT_COUNT_W-1:0] fill_beats    [NUM_MSHRS];
  logic           [  NUM_MSHRS-1:0] fill_error;
  logic           [  NUM_MSHRS-1:0] has_wb;
  logic           [       WB_W-1:0] wb_index      [NUM_MSHRS];
  logic           [  NUM_MSHRS-1:0] drain_issued;
  logic           [  NUM_MSHRS-1:0] prefetch;

  // snoop data write
  logic           [  NUM_MSHRS-1:0] snpwr_needed;
  logic           [  NUM_MSHRS-1:0] snpwr_issued;

  // lists
  logic           [  NUM_MSHRS-1:0] lock_empty;
  logic           [  NUM_MSHRS-1:0] way_empty;
  logic           [  NUM_MSHRS-1:0] lock_busy;
  logic           [  NUM_MSHRS-1:0] way_busy;
  logic           [  NUM_MSHRS-1:0] lock_push;
  logic           [  NUM_MSHRS-1:0] way_push;
  logic           [  NUM_MSHRS-1:0] lock_ready;
  logic           [  NUM_MSHRS-1:0] way_ready;
  logic           [  NUM_MSHRS-1:0] way_wake;
  logic                             res_event;
  logic           [  NUM_MSHRS-1:0] lock_walker;

  logic           [  NUM_MSHRS-1:0] release_lock;
  logic           [  NUM_MSHRS-1:0] release_entry;
  logic                             wb_freed;
  logic           [   MAX_WAYS-1:0] wb_way_held;
  logic           [  NUM_MSHRS-1:0] line_same;
  logic           [  NUM_MSHRS-1:0] chain_same;

  // ===========================================================================
  // Lookups for the decide stage
  // ===========================================================================
  iv_mshr_lookup #(
      .NUM_WAYS (NUM_WAYS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .b3_flit        (b3_flit),
      .b2_set         (b2_set),
      .b2_line        (b2_line),
      .chain_line     (chain_line),
      .chain_match    (chain_match),
      .chain_valid    (chain_valid),
      .cmd            (cmd),
      .entry_alloc    (entry_alloc),
      .entry_poison   (entry_poison),
      .fill_error     (fill_error),
      .free_entry     (free_entry),
      .free_valid     (free_valid),
      .free_spare     (free_spare),
      .job_kind       (job_kind),
      .job_targets    (job_targets),
      .keep_line      (keep_line),
      .keep_set       (keep_set),
      .keep_entry     (pass_clear_entry),
      .keep_line_in   (keep_line_in),
      .keep_valid     (keep_valid),
      .kind           (kind),
      .line           (line),
      .line_same      (line_same),
      .chain_same     (chain_same),
      .lock_match     (lock_match),
      .locked         (locked),
      .lock_walker    (lock_walker),
      .outcome        (outcome),
      .outcome_valid  (outcome_valid),
      .pass_line      (pass_line),
      .pass_set       (pass_set),
      .pass_valid     (pass_valid),
      .pass_way       (pass_way),
      .pf_room        (pf_room),
      .set            (set),
      .token_done     (token_done),
      .token_job      (token_job),
      .token_same     (token_same),
      .token_outcome  (token_outcome),
      .valid          (valid),
      .victim_line    (victim_line),
      .victim_valid   (victim_valid),
      .walk_lock      (walk_lock),
      .way            (way),
      .way_busy       (way_busy),
      .way_empty      (way_empty),
      .way_locked     (way_locked),
      .way_owner      (way_owner),
      .way_owner_valid(way_owner_valid),
      .wb_way_held    (wb_way_held)
  );

  // ===========================================================================
  // Wait lists and replay buffer
  // ===========================================================================
  // Requests waiting on a walk's chain lock replay only once the walk has
  // ended, but the walk itself replays from the head of its own entry's list.
  logic [NUM_MSHRS-1:0] walk_front;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_ready
    assign lock_ready[e] = (locked[e] && !busy[e] && (!chain_valid[e] || walk_front[e])) ||
        alloc_turn_ready[e];
    assign way_ready[e]  = !locked[e];
  end

  // A victim waiter that parked ahead of a walker leaves the entry's list
  // before the walk starts. A request to its line that followed it there
  // would sit behind the walker until the walk ends, so it waits on the
  // resource list instead, which the waiter wakes as it leaves.
  list_id_t             list_park;
  logic [NUM_MSHRS-1:0] list_foreign;
  logic                 foreign_leave;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_foreign
    assign list_foreign[e] = chain_valid[e] ? !chain_same[e] : (lock_walker[e] && !line_same[e]);
  end

  always_comb begin
    park_list = list_park;
    if (list_park.kind == LIST_LOCK && list_foreign[list_park.index[ENTRY_BITS-1:0]]) begin
      park_list = '{kind: LIST_RES, index: '0};
    end
  end

  assign foreign_leave = cmd.valid && cmd.pop && cmd.from_list.kind == LIST_LOCK &&
      list_foreign[cmd.from_list.index[ENTRY_BITS-1:0]];

  iv_mshr_lists #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .RB_SLOTS (RB_SLOTS)
  ) u_lists (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .b3_req(park_req),
      .b3_walk(park_walk),
      .b3_replay(b3_flit.replay),
      .b3_line(park_line),
      .next_line(b2_line),
      .b3_line_next(park_line_next),
      .b3_skip(b3_flit.walk.hashing),
      .b3_skip_all(b3_flit.walk.hashing && b3_flit.line == b3_flit.walk.head),
      // A walk does not wait for requests parked on its bucket for lack of an
      // entry or a write-back slot. Its own entry serves the bucket's fill or
      // recall, so walks and parked misses never wait on each other.
      .b3_skip_res(b3_flit.walk.hashing),
      .b3_skip_list('{kind: LIST_LOCK, index: b3_flit.walk.entry}),
      .b3_plain_probe(b3_flit.req.opcode == OP_PROBE && !b3_flit.req.pin),
      .b3_turn_walk(b3_flit.walk.hashing && b3_flit.walk.pin_ticketed),
      .b3_writer (b3_flit.req.opcode == OP_WRITE_BACK || b3_flit.req.opcode == OP_ATOMIC ||
                  b3_flit.req.opcode == OP_IO_WRITE),
      .park_match(park_match),
      .park_list(list_park),
      .park_any(park_any),
      .park_guard(park_guard),
      .park_guard_slot(park_guard_slot),
      .park_order(park_order),
      .res_hash_match(res_hash_match),
      .lock_walker(lock_walker),
      // the end of a guard wakes a guarded walk's pass parked on the list
      .res_event(res_event || guard_released),
      .hold_event(walk_done || walk_done_late),
      .pin_turn_event(pin_turn_advance),
      .clear(clear),
      .guard_active(guard_active),
      .guard_waited_on(guard_waited_on),
      .lock_ready(lock_ready),
      .way_ready(way_ready),
      .way_wake(way_wake),
      .lock_empty(lock_empty),
      .way_empty(way_empty),
      .lock_busy(lock_busy),
      .way_busy(way_busy),
      .lock_push(lock_push),
      .way_push(way_push),
      .rb_free(rb_free),
      .parked(parked),
      .parked_line(parked_line),
      .rp_valid(rp_valid),
      .rp_flit(rp_flit),
      .rp_take(rp_take)
  );

  // ===========================================================================
  // Release
  // ===========================================================================
  // A lock ends once its work is done and its wait list is empty. The entry
  // itself stays until requests waiting for a way in its set have replayed.
  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_release
    assign release_lock[e]  = locked[e] && !busy[e] && lock_empty[e] && !lock_busy[e] &&
        !lock_push[e] && !chain_valid[e];
    assign release_entry[e] = valid[e] && (!locked[e] || release_lock[e]) && way_empty[e] &&
        !way_busy[e] && !way_push[e];
  end

  // a walk replays from the front of its own entry's list
  logic walk_front_leave;

  assign walk_front_leave = cmd.valid && cmd.pop && cmd.from_list.kind == LIST_LOCK &&
      b3_flit.walk.hashing && cmd.from_list.index == b3_flit.walk.entry;

  // The end of a walk also frees room for held inserts, and a walk that
  // yields its bucket to a parked hash operation wakes the list it joins.
  // Requests that meet a walk's lock on a bucket other than its head wait on
  // the resource list too, so the end of a pass lock and of a victim lock
  // wake it as well, and so does a walk that leaves the front of its list.
  logic res_other;

  assign res_other = wb_freed || walk_done || walk_done_late ||
      (cmd.valid && cmd.push && cmd.to_list.kind == LIST_RES && b3_flit.walk.hashing) ||
      drain_done || walk_front_leave || foreign_leave;

  // A walk that hands its bucket back lets go of its kept free slot a cycle
  // later, from registers, because the command settles late in decide. A
  // request that still meets the slot in between waits on the resource list,
  // which the hand-back wakes.
  logic                  walk_yield;
  logic                  yield_q;
  logic [ENTRY_BITS-1:0] yield_entry_q;

  assign walk_yield = cmd.valid && cmd.alloc && cmd.own && cmd.kind == KIND_HASH && cmd.push;

  always_ff @(posedge clk) begin
    if (!rst_n) yield_q <= 1'b0;
    else yield_q <= walk_yield;
    yield_entry_q <= cmd.entry[ENTRY_BITS-1:0];
  end

  // ===========================================================================
  // List wakes
  // ===========================================================================
  // Releases and pass ends settle late in decide, so they are registered
  // first and the wakes are formed from the registers a cycle later. The
  // lists count a wake in the cycle it arrives, which is when a registered
  // armed flag would first have shown it, so replays keep their cycles. The
  // set compares are registered beside the events, so the wake meets only an
  // AND and an OR on its way into the replay arbiter.
  logic [NUM_MSHRS-1:0] release_lock_q;
  logic [NUM_MSHRS-1:0] release_entry_q;
  logic [NUM_MSHRS-1:0] pass_end_q;
  logic                 res_other_q;
  logic [NUM_MSHRS-1:0] same_set_q     [NUM_MSHRS];
  logic [NUM_MSHRS-1:0] same_pass_set_q[NUM_MSHRS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_lock_q  <= '0;
      release_entry_q <= '0;
      pass_end_q      <= '0;
      res_other_q     <= 1'b0;
    end else begin
      release_lock_q  <= release_lock;
      release_entry_q <= release_entry;
      pass_end_q      <= pass_end;
      res_other_q     <= res_other;
    end
  end

  assign res_event = (|release_entry_q) || (|pass_end_q) || res_other_q;

  // Requests waiting for a way park on the list of one locked entry of their
  // set, but any lock released in that set may free the way they need.
  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_MSHRS; e++) begin
      for (int f = 0; f < NUM_MSHRS; f++) begin
        same_set_q[e][f]      <= (set[f] == set[e]);
        same_pass_set_q[e][f] <= (pass_set[f] == set[e]) || (pass_set[f] == pass_set[e]);
      end
    end
  end

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_wake
    assign way_wake[e] = ((release_lock_q & same_set_q[e]) != '0) ||
        ((pass_end_q & same_pass_set_q[e]) != '0);
  end

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_pass_end
    assign pass_end[e] = pass_valid[e] && (
        (pass_clear && pass_clear_entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e)) ||
        (walk_done && walk_done_entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e)) ||
        (walk_done_late && walk_done_late_entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e)));
  end

  // ===========================================================================
  // Drain, snoop data write and sweep offers
  // ===========================================================================
  iv_mshr_offer #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_offer (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy         (busy),
      .drain_entry  (drain_entry),
      .drain_issued (drain_issued),
      .drain_line   (drain_line),
      .drain_op     (drain_op),
      .drain_valid  (drain_valid),
      .drain_way    (drain_way),
      .drain_take   (drain_take),
      .fill_beats   (fill_beats),
      .fill_busy    (fill_busy),
      .fill_line    (fill_line),
      .job_active   (job_active),
      .job_armed    (job_armed),
      .job_pending  (job_pending),
      .kind         (kind),
      .line         (line),
      .maint_ready  (maint_ready),
      .outcome_valid(outcome_valid),
      .snpwr_issued (snpwr_issued),
      .snpwr_needed (snpwr_needed),
      .valid        (valid),
      .way          (way)
  );

  // ===========================================================================
  // Snoop jobs, memory reads and promotion
  // ===========================================================================
  logic [ENTRY_BITS-1:0] job_pick;
  logic [ENTRY_BITS-1:0] done_index;
  logic [ENTRY_BITS-1:0] snoop_index;
  logic [ENTRY_BITS-1:0] rd_pick;
  logic                  promote;
  logic [ENTRY_BITS-1:0] promote_index;

  iv_mshr_pick #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem          (mem),
      .cmd          (cmd),
      .done         (done),
      .done_index   (done_index),
      .job          (job),
      .job_kind     (job_kind),
      .job_pending  (job_pending),
      .job_pick     (job_pick),
      .job_ready    (job_ready),
      .job_targets  (job_targets),
      .job_valid    (job_valid),
      .kind         (kind),
      .line         (line),
      .prefetch     (prefetch),
      .promote      (promote),
      .promote_index(promote_index),
      .rd_pending   (rd_pending),
      .rd_pick      (rd_pick),
      .snoop_data   (snoop_data),
      .snoop_index  (snoop_index),
      .snoop_to_wb  (snoop_to_wb),
      .valid        (valid),
      .victim_line  (victim_line)
  );

  // ===========================================================================
  // Write-back buffer
  // ===========================================================================
  logic wb_snoop_we;
  logic wb_job_done;

  assign wb_snoop_we = snoop_valid && snoop_to_wb;
  assign wb_job_done = done_valid && (kind[done_index] == KIND_FILL ||
      kind[done_index] == KIND_ALLOC) && has_wb[done_index];

  iv_mshr_wb u_wb (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (cmd.valid && cmd.alloc && cmd.wb_alloc),
      .alloc_index   (cmd.wb),
      .alloc_line    (cmd.victim_line),
      .alloc_dirty   (cmd.wb_dirty),
      .alloc_wait_job(cmd.job),
      .alloc_keep    (wb_keep),
      .alloc_set     (cmd.set),
      .alloc_way     (cmd.way),
      .next_query_set(b2_set),
      .way_held      (wb_way_held),
      .busy          (wb_busy),
      .free_valid    (wb_free_valid),
      .free_index    (wb_free),
      .next_query_line(b2_line),
      .holds         (wb_holds),
      .move_we       (move_we),
      .move_index    (move_index),
      .move_beat     (move_beat),
      .move_data     (move_data),
      .move_poison   (move_poison),
      .moved         (arm_valid && has_wb[arm_entry[ENTRY_BITS-1:0]]),
      .moved_index   (wb_index[arm_entry[ENTRY_BITS-1:0]]),
      .snoop_we      (wb_snoop_we),
      .snoop_index   (wb_index[snoop_index]),
      .snoop_beat    (snoop_data.beat),
      .snoop_data    (snoop_data.data),
      .snoop_ready   (snoop_wb_ready),
      .job_done      (wb_job_done),
      .job_index     (wb_index[done_index]),
      .job_dirty     (done.dirty),
      .wb_valid      (mem.wb_valid),
      .wb_beat       (mem.wb_beat),
      .wb_ready      (mem.wb_ready),
      .wb_done_valid (mem.wb_done_valid),
      .wb_done       (mem.wb_done),
      .freed         (wb_freed)
  );

  // ===========================================================================
  // Entry updates
  // ===========================================================================
  logic [ENTRY_BITS-1:0] cmd_entry;
  logic [ENTRY_BITS-1:0] fill_index;
  logic [ENTRY_BITS-1:0] arm_index;
  logic [ENTRY_BITS-1:0] done_op_index;

  assign cmd_entry     = cmd.entry[ENTRY_BITS-1:0];
  assign fill_index    = mem.fill.entry[ENTRY_BITS-1:0];
  assign arm_index     = arm_entry[ENTRY_BITS-1:0];
  assign done_op_index = done_entry[ENTRY_BITS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid         <= '0;
      locked        <= '0;
      busy          <= '0;
      victim_valid  <= '0;
      job_armed     <= '0;
      job_pending   <= '0;
      job_active    <= '0;
      outcome_valid <= '0;
      rd_pending    <= '0;
      fill_error    <= '0;
      has_wb        <= '0;
      pass_valid    <= '0;
      chain_valid   <= '0;
      keep_valid    <= '0;
      walk_front    <= '0;
      drain_issued  <= '0;
      snpwr_needed  <= '0;
      snpwr_issued  <= '0;
      prefetch      <= '0;
      for (int e = 0; e < NUM_MSHRS; e++) begin
        kind[e]        <= KIND_FILL;
        fill_beats[e]  <= '0;
        job_kind[e]    <= SNP_INVALIDATE;
        job_targets[e] <= '0;
        outcome[e]     <= '0;
        wb_index[e]    <= '0;
        set[e]         <= '0;
        way[e]         <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (release_lock[e]) locked[e] <= 1'b0;
        if (release_entry[e]) valid[e] <= 1'b0;
      end

      if (promote) prefetch[promote_index] <= 1'b0;

      // allocation, or conversion by the entry's own head
      if (cmd.valid && cmd.alloc) begin
        prefetch[cmd_entry]      <= cmd.prefetch;
        valid[cmd_entry]         <= 1'b1;
        locked[cmd_entry]        <= 1'b1;
        busy[cmd_entry]          <= 1'b1;
        kind[cmd_entry]          <= cmd.kind;
        set[cmd_entry]           <= cmd.set;
        way[cmd_entry]           <= cmd.way;
        victim_valid[cmd_entry]  <= cmd.victim_valid;
        job_kind[cmd_entry]      <= cmd.job_kind;
        job_targets[cmd_entry]   <= cmd.job_targets;
        job_armed[cmd_entry]     <= !cmd.arm_later;
        job_pending[cmd_entry]   <= cmd.job && !cmd.arm_later;
        outcome_valid[cmd_entry] <= 1'b0;
        rd_pending[cmd_entry]    <= (cmd.kind == KIND_FILL);
        fill_beats[cmd_entry]    <= '0;
        fill_error[cmd_entry]    <= 1'b0;
        has_wb[cmd_entry]        <= cmd.wb_alloc;
        wb_index[cmd_entry]      <= cmd.wb;
        drain_issued[cmd_entry]  <= 1'b0;
        snpwr_needed[cmd_entry]  <= 1'b0;
        snpwr_issued[cmd_entry]  <= 1'b0;
      end
      // a walk may apply the outcome of another entry while it converts its own
      if (cmd.valid && cmd.consume_done &&
          !(cmd.alloc && cmd_entry == b3_flit.entry[ENTRY_BITS-1:0])) begin
        outcome_valid[b3_flit.entry[ENTRY_BITS-1:0]] <= 1'b0;
      end

      // victim moved: the back-invalidation may start
      if (arm_valid) begin
        job_armed[arm_index] <= 1'b1;
        if (job_targets[arm_index] != '0 && victim_valid[arm_index]) begin
          job_pending[arm_index] <= 1'b1;
        end
      end

      if (job_valid && job_ready) begin
        job_pending[job_pick] <= 1'b0;
        job_active[job_pick]  <= 1'b1;
      end

      if (done_valid) begin
        job_active[done_index] <= 1'b0;
        if (kind[done_index] == KIND_COHERENT) begin
          outcome_valid[done_index] <= 1'b1;
          outcome[done_index]       <= done;
          if (done.dirty) snpwr_needed[done_index] <= 1'b1;
          else busy[done_index] <= 1'b0;
        end
        // A recall for a sweep keeps its entry busy, so no waiter passes the
        // lock before the sweep's second step has finished the line.
        if (kind[done_index] == KIND_MAINT) begin
          outcome_valid[done_index] <= 1'b1;
          outcome[done_index]       <= done;
          if (done.dirty) snpwr_needed[done_index] <= 1'b1;
        end
      end

      if (mem.rd_valid && mem.rd_ready) rd_pending[rd_pick] <= 1'b0;

      if (mem.fill_valid) begin
        fill_beats[fill_index] <= fill_beats[fill_index] + 1'b1;
        if (mem.fill.error) fill_error[fill_index] <= 1'b1;
      end
      // never in the same cycle as a memory fill beat
      if (image_we) begin
        fill_beats[image_entry[ENTRY_BITS-1:0]] <= fill_beats[image_entry[ENTRY_BITS-1:0]] + 1'b1;
      end

      if (drain_take && drain_op == BOP_DRAIN) drain_issued[drain_entry[ENTRY_BITS-1:0]] <= 1'b1;
      if (drain_take && drain_op == BOP_SNPWR) snpwr_issued[drain_entry[ENTRY_BITS-1:0]] <= 1'b1;
      // Once the new line is in, the victim line is gone from the tags and its
      // lock ends. Its waiters stay in order on this entry's list.
      if (drain_done || (snpwr_done && kind[done_op_index] != KIND_MAINT)) begin
        busy[done_op_index] <= 1'b0;
      end
      if (arm_valid && kind[arm_index] == KIND_MAINT) busy[arm_index] <= 1'b0;
      if (maint_finish) busy[maint_finish_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (rmw_done) busy[rmw_entry[ENTRY_BITS-1:0]] <= 1'b0;

      // bucket pass locks, and the end of a walk
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (pass_end[e]) pass_valid[e] <= 1'b0;
      end
      if (cmd.valid && cmd.pass_lock) pass_valid[cmd.pass_entry[ENTRY_BITS-1:0]] <= 1'b1;
      if (cmd.valid && cmd.alloc && cmd.kind == KIND_HASH && !cmd.own) begin
        chain_valid[cmd_entry] <= 1'b1;
      end
      if (walk_front_leave) begin
        walk_front[cmd.from_list.index[ENTRY_BITS-1:0]] <= 1'b0;
      end
      if (cmd.valid && cmd.push && cmd.push_front && cmd.to_list.kind == LIST_LOCK) begin
        walk_front[cmd.to_list.index[ENTRY_BITS-1:0]] <= 1'b1;
      end
      if (yield_q) keep_valid[yield_entry_q] <= 1'b0;
      if (keep_set) keep_valid[pass_clear_entry[ENTRY_BITS-1:0]] <= 1'b1;
      if (walk_done) keep_valid[walk_done_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (walk_done_late) keep_valid[walk_done_late_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (walk_done) chain_valid[walk_done_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (walk_done_late) chain_valid[walk_done_late_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (walk_done) busy[walk_done_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (walk_done_late) busy[walk_done_late_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (drain_done) victim_valid[done_op_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.valid && cmd.alloc) begin
      // a walk back at HASH serves its head again, the bucket having its pass lock
      line[cmd_entry]        <= (cmd.own && cmd.kind == KIND_HASH) ? chain_line[cmd_entry] :
          cmd.line;
      victim_line[cmd_entry] <= cmd.victim_line;
    end
    if (cmd.valid && cmd.alloc && cmd.kind == KIND_HASH && !cmd.own) begin
      chain_line[cmd_entry] <= cmd.line;
    end
    if (keep_set) keep_line[pass_clear_entry[ENTRY_BITS-1:0]] <= keep_line_in;
    if (cmd.valid && cmd.pass_lock) begin
      pass_line[cmd.pass_entry[ENTRY_BITS-1:0]] <= cmd.line;
      pass_set[cmd.pass_entry[ENTRY_BITS-1:0]]  <= cmd.set;
      pass_way[cmd.pass_entry[ENTRY_BITS-1:0]]  <= cmd.pass_way;
    end
  end

endmodule
