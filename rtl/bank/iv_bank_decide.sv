// -----------------------------------------------------------------------------
// iv_bank_decide.sv : B3 hit, miss, allocation and state write
// -----------------------------------------------------------------------------

module iv_bank_decide
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_PORTS  = 16,
    parameter int NUM_BANKS  = 8,
    parameter int NUM_WAYS   = 16,
    parameter int NUM_MSHRS  = 16,
    parameter int NUM_SETS   = 256,
    parameter int TAG_W      = 23,
    parameter int PLRU_W     = 15
) (
    input logic clk,
    input logic rst_n,

    iv_cfg_if.user cfg,
    iv_pin_if.bank pin,

    // stage B2, for the decodes registered ahead of B3
    input logic       b2_valid,
    // the decodes read a few fields of the flit
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_flit_t b2_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // stage B3 from the lookup
    input logic                                     b3_valid,
    input bank_flit_t                               b3_flit,
    input logic   [ tag_row_w(NUM_WAYS, TAG_W)-1:0] b3_tag_row,
    input logic       [NUM_WAYS*(STATE_CODE_W)-1:0] b3_state_code,
    input logic       [                 PLRU_W-1:0] b3_plru,
    input logic                                     b3_same_set,
    input logic       [               NUM_WAYS-1:0] b3_tag_valid,
    input logic       [               NUM_WAYS-1:0] b3_tag_error,
    input logic       [               NUM_WAYS-1:0] b3_state_single,
    input logic       [               NUM_WAYS-1:0] b3_state_double,
    input logic                                     b3_hit,
    input logic       [                  WAY_W-1:0] b3_hit_way,

    // transaction table, looked up with the B3 line
    input logic           [NUM_MSHRS-1:0] lock_match,
    input logic           [NUM_MSHRS-1:0] chain_match,
    input logic           [ NUM_WAYS-1:0] way_locked,
    input logic                           way_owner_valid,
    input logic           [   MSHR_W-1:0] way_owner,
    input logic                           free_valid,
    input logic                           free_spare,
    input logic           [   MSHR_W-1:0] free_entry,
    input logic                           wb_free_valid,
    input logic           [     WB_W-1:0] wb_free,
    input logic                           wb_holds,
    input logic                           park_match,
    input logic                           res_hash_match,
    input logic                           walk_lock,
    input list_id_t                       park_list,
    input logic                           token_done,
    input iv_snoop_job_t                  token_job,
    // the token entry's line against the flit's
    input logic                           token_same,
    input iv_snoop_done_t                 token_outcome,
    input logic                           entry_poison,
    input logic                           pf_room,
    input logic                           entry_alloc,
    input logic                           alloc_hold,
    input logic                           finish_valid,
    input logic           [  TABLE_W-1:0] finish_table,
    input logic                           image_room,
    // overflow allocation turns
    input logic           [   MSHR_W-1:0] alloc_start_ticket,
    input logic                           alloc_turn_park,
    // a host write whose strobes cover the whole line
    input logic                           io_full,
    // a flagged probe's walk ended without a pin pass
    input logic                           pin_turn_walk_end,
    // every port's hash operations clear to take effect
    input logic [MAX_PORTS-1:0][NUM_IDS-1:0] clear,

    // lines guarded by Probes read before their port cleared them, and a
    // request older than the flit parked on its line, whatever it waits for
    input  logic               guard_room,
    input  logic               guard_hit,
    input  logic [GUARD_W-1:0] guard_hit_slot,
    input  logic               park_any,
    input  logic               park_guard,
    input  logic [GUARD_W-1:0] park_guard_slot,
    input  logic               park_order,
    output logic               guard_take,
    output logic               guard_clear,
    output logic               guard_after,

    // transaction table commands
    output b3_cmd_t              cmd,
    output logic                 drain_done,
    output logic                 snpwr_done,
    output logic    [MSHR_W-1:0] done_entry,
    output logic                 arm_valid,
    output logic    [MSHR_W-1:0] arm_entry,

    // array writes, the tag row at B3 and the state row at B4
    output logic                                   tag_we,
    output logic [           $clog2(NUM_SETS)-1:0] tag_set,
    output logic [ tag_row_w(NUM_WAYS, TAG_W)-1:0] tag_wrow,
    output logic [           $clog2(NUM_WAYS)-1:0] tag_way,
    output logic                                   tag_fill,
    output logic                                   b4_state_we,
    output logic [           $clog2(NUM_SETS)-1:0] b4_state_set,
    output logic     [NUM_WAYS*(STATE_CODE_W)-1:0] b4_state_wrow,
    output logic [                     PLRU_W-1:0] b4_plru_wrow,

    // data stage
    output data_op_t b4_data_op,
    output rsp_op_t  b4_rsp_op,

    // directory engine and response accounting
    output logic              commit_valid,
    output logic [PORT_W-1:0] commit_port,

    // bucket pass launch
    output logic             pass_launch,
    output walk_t            launch_walk,
    output iv_pin_status_e   launch_pin_status,

    // a new overflow bucket installed without a fetch, and the flit that parks
    // to link it
    output logic                   image_valid,
    output logic [     MSHR_W-1:0] image_entry,
    output iv_req_beat_t           park_req,
    output walk_t                  park_walk,
    output logic [LINE_ADDR_W-1:0] park_line,
    output logic                   park_line_next,

    // unfinished inserts and upserts
    output logic               start_valid,
    output logic [TABLE_W-1:0] start_table,
    output logic [TABLE_W-1:0] check_table,

    // atomic launch, and the way that a launch reads
    output logic             atomic_launch,
    output logic [WAY_W-1:0] launch_way,

    // response credits returned unused
    output logic [BEAT_COUNT_W-1:0] rsp_return,

    // strobe merge of a partial host write
    output logic io_launch,

    // new flit in B3, for the parking-space count
    output logic b3_new,

    // tag repair
    output logic                   tagfix_req,
    output logic [LINE_ADDR_W-1:0] tagfix_line,
    output logic [      WAY_W-1:0] tagfix_way,
    output logic                   tagfix_done,

    // scrub step outcome, and the state entry written for error injection
    output logic                        scrub_go,
    output logic                        scrub_drop,
    output logic                        scrub_retry,
    output logic                        state_way_we,
    output logic [$clog2(NUM_WAYS)-1:0] state_way,

    // sweep steps
    output logic                sweep_scan,
    output logic                sweep_result_valid,
    output sweep_result_e       sweep_result,
    output logic [MSHR_W-1:0]   sweep_entry,
    output logic                sweep_pinned,
    output logic                sweep_finish,
    output logic                sweep_keep,

    // error events
    output logic          err_valid,
    output iv_err_event_t err_event,
    output logic          count_valid,
    output iv_err_event_t count_event,

    // the pin turn moved on
    output logic pin_turn_advance,

    // a hash operation's effect is fixed, or a Probe guards the last bucket
    // it may read
    output logic              settle_valid,
    output logic [PORT_W-1:0] settle_port,
    output logic [  ID_W-1:0] settle_id,

    // the state row as this flit reads it, for the owner count
    output logic [NUM_WAYS*(STATE_CODE_W)-1:0] b3_state_row
);

  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);
  localparam int ST_ROW_W = NUM_WAYS * STATE_CODE_W;

  // ===========================================================================
  // State row bypass
  // ===========================================================================
  // The flit now in B4 writes its row, after this flit's read. The written
  // row keeps the stored check bits of the ways it did not rewrite, so their
  // uncorrectable flags travel with it.
  logic           [NUM_WAYS-1:0] b4_double;
  logic           [SET_BITS-1:0] set;
  logic           [ST_ROW_W-1:0] code_row;
  logic           [  PLRU_W-1:0] plru_bits;
  logic                          row_bypassed;
  iv_line_state_t                way_state     [NUM_WAYS];
  logic           [NUM_WAYS-1:0] single_error;
  logic           [NUM_WAYS-1:0] double_error;

  assign set          = b3_flit.set[SET_BITS-1:0];
  assign b3_state_row = code_row;
  assign row_bypassed = b4_state_we && b3_same_set;
  assign code_row     = row_bypassed ? b4_state_wrow : b3_state_code;
  assign plru_bits    = row_bypassed ? b4_plru_wrow : b3_plru;
  assign single_error = row_bypassed ? '0 : b3_state_single;
  assign double_error = row_bypassed ? b4_double : b3_state_double;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way_state
    assign way_state[w] = iv_line_state_t'(code_row[w*STATE_CODE_W+:STATE_W]);
  end

  // ===========================================================================
  // Pin table requests
  // ===========================================================================
  // A request reaches the table on the pass that commits its response.
  logic                    pin_op;
  logic                    unpin;
  logic                    no_fetch;
  logic                    flag_granted;
  // the pinned flag of the hit way is formed but not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    hit_pinned;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    pin_answers;
  logic                    pin_write;
  logic                    pin_answers_any;
  logic                    pin_new_pinned;
  logic  [PIN_INDEX_W-1:0] pin_new_index;
  iv_result_e              pin_result;
  iv_pin_status_e          pin_status;
  iv_line_state_t          pin_next;
  logic [    NUM_WAYS-1:0] way_pinned;
  logic                    pin_pass;
  // read by the turn checker
  logic                    pin_turn_request;
  logic                    pin_turn_wait;
  logic                    pin_turn_ticketed;
  logic [PIN_TICKET_W-1:0] pin_turn_ticket;
  logic                    pin_turn_pending;
  logic                    entry_spare;

  // ===========================================================================
  // Request classification
  // ===========================================================================
  iv_req_beat_t req;
  logic         is_req;
  logic         is_scrub;
  logic         is_lead;
  logic         from_engine;
  logic         supported;
  logic         is_probe;
  logic         is_atomic;
  logic         is_update;
  logic         own_walk;
  logic         alloc_step;
  logic         line_op;
  logic         is_read;
  logic         is_release;
  logic         from_host;
  logic         is_io_write;

  // The class of the flit is decoded at B2 and registered beside it, so the
  // decision starts from flags that fan out at once. B3 takes every B2 flit
  // a cycle later, and the reset values are those of the reset flit.
  typedef struct packed {
    logic req;
    logic scrub;
    logic drain;
    logic snpwr;
    logic tagfix;
    logic lead;
    logic engine;
    logic read;
    logic release_op;
    logic probe;
    logic atomic;
    logic update;
    logic host;
    logic io_write;
    logic supported;
  } flit_class_t;

  // the class reads the operation, follower flag, source and opcode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic flit_class_t flit_class(logic valid, bank_flit_t flit);
    flit_class_t fc;
    fc.req        = valid && (flit.op == BOP_REQ);
    fc.scrub      = valid && (flit.op == BOP_SCRUB);
    fc.drain      = valid && (flit.op == BOP_DRAIN);
    fc.snpwr      = valid && (flit.op == BOP_SNPWR);
    fc.tagfix     = valid && (flit.op == BOP_TAGFIX);
    fc.lead       = fc.req && !flit.follower;
    fc.engine     = (flit.req.src < SRC_W'(NUM_PORTS));
    fc.read       = (flit.req.opcode == OP_READ_SHARED) || (flit.req.opcode == OP_READ_UNIQUE) ||
        (flit.req.opcode == OP_UPGRADE);
    fc.release_op = (flit.req.opcode == OP_WRITE_BACK) || (flit.req.opcode == OP_EVICT);
    fc.probe      = (flit.req.opcode == OP_PROBE);
    fc.atomic     = (flit.req.opcode == OP_ATOMIC);
    fc.update     = (flit.req.opcode == OP_INSERT) || (flit.req.opcode == OP_UPSERT_ADD) ||
        (flit.req.opcode == OP_DELETE);
    fc.host       = (flit.req.src == SRC_IO);
    fc.io_write   = fc.host && (flit.req.opcode == OP_IO_WRITE);
    fc.supported  = (fc.engine && (fc.read || fc.release_op || fc.probe || fc.atomic ||
        fc.update || (flit.req.opcode == OP_PIN) || (flit.req.opcode == OP_UNPIN))) ||
        (fc.host && (flit.req.opcode == OP_IO_READ || flit.req.opcode == OP_IO_WRITE));
    return fc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  flit_class_t b3_class;

  always_ff @(posedge clk) begin
    if (!rst_n) b3_class <= flit_class(1'b0, '0);
    else b3_class <= flit_class(b2_valid, b2_flit);
  end

  assign req         = b3_flit.req;
  assign is_req      = b3_class.req;
  assign is_scrub    = b3_class.scrub;
  assign is_lead     = b3_class.lead;
  assign from_engine = b3_class.engine;
  assign is_read     = b3_class.read;
  assign is_release  = b3_class.release_op;
  assign is_probe    = b3_class.probe;
  assign is_atomic   = b3_class.atomic;
  assign is_update   = b3_class.update;
  assign own_walk    = b3_flit.walk.hashing;
  assign alloc_step  = own_walk && (b3_flit.walk.step == STEP_ALLOC);
  assign line_op     = !is_probe && !is_atomic && !is_update;
  assign from_host   = b3_class.host;
  assign is_io_write = b3_class.io_write;
  assign supported   = b3_class.supported;

  // ===========================================================================
  // Hash order
  // ===========================================================================
  // A hash operation takes effect only while its port shows it clear: every
  // older hash operation of the port is settled or can no longer take effect
  // late. Until then it parks on the order list before any lock, entry or
  // fill, so it holds nothing that an older operation may need. A walk under
  // a HASH entry is not checked again after its first pass.
  logic              order_check;
  logic              order_turn;
  logic              order_late;
  logic              order_wait;
  logic [PORT_W-1:0] order_port;

  assign order_port  = req.src[PORT_W-1:0];
  assign order_check = is_lead && from_engine && is_hash_op(req.opcode) && !own_walk;

  // The clear bit is read at B2, which keeps its decode off the decision. A
  // clear bit stays set until its operation settles, so a bit read a cycle
  // early only delays a flit whose operation was cleared in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_turn <= 1'b0;
    end else begin
      order_turn <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (b2_flit.req.src[PORT_W-1:0] == PORT_W'(p)) order_turn <= clear[p][b2_flit.req.id];
      end
    end
  end
  assign order_late = order_check && !order_turn;
  assign order_wait = order_late && !guard_take;

  // An insert or upsert that is not clear is held uncounted on the hold list,
  // like one held for its allocation, so no walk that keeps an entry waits
  // for its allocation ticket while it waits for its port.

  // ===========================================================================
  // Locks and parked requests
  // ===========================================================================
  // A request that arrived after a parked one to the same line follows it,
  // whatever it waits for, before any lock is considered. A head replayed by
  // its own entry passes that entry's lock.
  logic [NUM_MSHRS-1:0] lock_other;
  logic [NUM_MSHRS-1:0] chain_other;
  logic                 locked;
  logic [   MSHR_W-1:0] lock_entry;

  always_comb begin
    lock_other = lock_match;
    if (b3_flit.token) lock_other[b3_flit.entry[ENTRY_BITS-1:0]] = 1'b0;
    // a walk passes its own chain and bucket locks, and no other request
    // passes a chain lock
    if (own_walk) lock_other[b3_flit.walk.entry[ENTRY_BITS-1:0]] = 1'b0;
    chain_other = chain_match;
    if (own_walk) chain_other[b3_flit.walk.entry[ENTRY_BITS-1:0]] = 1'b0;
    lock_other = lock_other | chain_other;
    lock_entry = '0;
    for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
      if (lock_other[e]) lock_entry = MSHR_W'(e);
    end
  end

  assign locked = |lock_other;

  // Every head of an entry's lock list passes that lock, but only a head for
  // the entry's own line may convert the entry. Heads waiting for the
  // entry's victim line take an entry of their own.
  logic reuse;

  assign reuse = b3_flit.token && token_same;

  // ===========================================================================
  // Coherence decision on the hit line
  // ===========================================================================
  iv_line_state_t hit_state;
  iv_line_state_t applied_state;
  iv_line_state_t dir_state;
  logic           applied;
  iv_dir_in_t     dir_in;
  iv_dir_out_t    dir_out;

  logic           hit_double;

  assign hit_state  = way_state[b3_hit_way[WAY_BITS-1:0]];
  assign hit_double = double_error[b3_hit_way[WAY_BITS-1:0]];
  assign applied    = reuse && token_done;

  iv_dir_apply u_apply (
      .state(hit_state),
      .job  (token_job),
      .done (token_outcome),
      .next (applied_state)
  );

  assign dir_state     = applied ? applied_state : hit_state;
  assign dir_in.opcode = req.opcode;
  assign dir_in.src    = req.src;
  assign dir_in.hit    = b3_hit;
  assign dir_in.state  = dir_state;

  iv_dir_in_t  dir_in_pinned;
  iv_dir_out_t dir_out_plain;
  iv_dir_out_t dir_out_pinned;

  iv_dir_decide u_decide (
      .in (dir_in),
      .out(dir_out_plain)
  );

  // A flagged read decides as on a pinned line when the table would grant its
  // pin. The grant settles late, so both decisions are formed and it selects.
  always_comb begin
    dir_in_pinned              = dir_in;
    dir_in_pinned.state.pinned = 1'b1;
  end

  iv_dir_decide u_decide_pinned (
      .in (dir_in_pinned),
      .out(dir_out_pinned)
  );

  assign dir_out = flag_granted ? dir_out_pinned : dir_out_plain;

  // ===========================================================================
  // Victim choice
  // ===========================================================================
  logic                   victim_any;
  logic                   widened;
  logic [      WAY_W-1:0] victim_way;
  logic                   victim_valid;
  logic [LINE_ADDR_W-1:0] victim_line;
  logic                   victim_wb;
  logic                   victim_dirty;
  logic                   victim_snoop;
  logic [  MAX_PORTS-1:0] victim_targets;

  iv_bank_victim #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_BANKS (NUM_BANKS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_SETS  (NUM_SETS),
      .TAG_W     (TAG_W),
      .PLRU_W    (PLRU_W)
  ) u_victim (
      .clk           (clk),
      .cfg           (cfg),
      .b2_src        (b2_flit.req.src),
      .set           (set),
      .tag_row       (b3_tag_row),
      .tag_valid     (b3_tag_valid),
      .way_state     (way_state),
      .double_error  (double_error),
      .plru_bits     (plru_bits),
      .way_locked    (way_locked),
      .victim_any    (victim_any),
      .widened       (widened),
      .victim_way    (victim_way),
      .victim_valid  (victim_valid),
      .victim_line   (victim_line),
      .victim_wb     (victim_wb),
      .victim_dirty  (victim_dirty),
      .victim_snoop  (victim_snoop),
      .victim_targets(victim_targets)
  );

  // ===========================================================================
  // Sweep steps
  // ===========================================================================
  logic           sweep_active;
  b3_cmd_t        sweep_cmd;
  data_op_t       sweep_data_op;
  logic           sweep_write;
  iv_line_state_t sweep_state;
  logic           sweep_drop;
  logic           sweep_arm;

  iv_ras_sweep_step u_sweep_step (
      .b3_valid     (b3_valid),
      .b3_flit      (b3_flit),
      .hit          (b3_hit),
      .hit_way      (b3_hit_way),
      .hit_double   (hit_double),
      .locked       (locked),
      .state        (dir_state),
      .applied      (applied),
      .snoop        (dir_out.snoop),
      .snoop_kind   (dir_out.snoop_kind),
      .snoop_targets(dir_out.targets),
      .free_valid   (free_valid),
      .free_entry   (free_entry),
      .wb_free_valid(wb_free_valid),
      .wb_free      (wb_free),
      .wb_holds     (wb_holds),
      .active       (sweep_active),
      .cmd          (sweep_cmd),
      .data_op      (sweep_data_op),
      .state_write  (sweep_write),
      .state_next   (sweep_state),
      .drop         (sweep_drop),
      .keep         (sweep_keep),
      .arm          (sweep_arm),
      .finish_entry (sweep_finish),
      .entry        (sweep_entry),
      .scan_valid   (sweep_scan),
      .result_valid (sweep_result_valid),
      .result       (sweep_result),
      .pinned       (sweep_pinned)
  );

  // ===========================================================================
  // Prefetch
  // ===========================================================================
  // A prefetch opens a fill only on a clean miss with four entries free.
  // Otherwise it is dropped: it parks nowhere and sends no response.
  logic is_prefetch;
  logic prefetch_fill;

  assign is_prefetch = is_lead && (req.opcode == OP_PREFETCH) && (req.src == SRC_PREFETCH);
  assign prefetch_fill = is_prefetch && pf_room && !park_match && !locked && !b3_hit &&
      !wb_holds && free_valid && victim_any && !(victim_wb && !wb_free_valid);

  // ===========================================================================
  // Guarded lines
  // ===========================================================================
  // A Probe without the pin flag that is not clear reads a resident bucket
  // anyway when nothing older waits on the line and no L1 must be recalled.
  // The line is guarded from then until the port clears the Probe, so the
  // Probe takes effect at its clear with the data it read. A later Probe of
  // the line reads it too and guards it behind the older guards, and takes
  // effect after them. Every other request to the line waits for the guards
  // on the order list, except the later passes of walks already under way,
  // whose chains entered through their heads before the guard. A pinned line
  // is never guarded, so its reads do not queue behind the Probes of its
  // chain. Only what arrived after a guard waits for it, so a guard never
  // waits for an operation that waits for it.
  logic plain_probe;
  logic guard_ok;
  logic guard_exempt;
  logic guard_wait;
  logic later_pass;

  assign plain_probe  = is_probe && !req.pin && from_engine;
  assign later_pass   = b3_flit.walk.depth != '0;

  // The test reads the exclusive, sharer and pinned fields of the state row
  // as the lookup left it, before the bypass of the write at B4, and a flit
  // that needs that bypass does not guard. The test then settles early in
  // decide, beside the parked-request match.
  /* verilator lint_off UNUSEDSIGNAL */
  iv_line_state_t guard_state;
  /* verilator lint_on UNUSEDSIGNAL */

  assign guard_state = iv_line_state_t'(b3_state_code[b3_hit_way[WAY_BITS-1:0]*STATE_CODE_W+:
      STATE_W]);
  assign guard_ok    = plain_probe && (b3_flit.walk.step == STEP_WALK) && !park_any &&
      !locked && b3_hit && !row_bypassed && !b3_state_double[b3_hit_way[WAY_BITS-1:0]] &&
      !guard_state.pinned && !(guard_state.exclusive && (guard_state.sharers != '0)) &&
      !b3_flit.token && guard_room;
  assign guard_take   = (order_late || (guard_hit && !later_pass)) && guard_ok;
  assign guard_exempt = own_walk || later_pass || is_prefetch || !supported;
  assign guard_wait   = is_lead && guard_hit && !guard_exempt && !guard_take;
  assign guard_clear  = !order_late;
  assign guard_after  = guard_hit && !later_pass;

  // ===========================================================================
  // Outcome
  // ===========================================================================
  // The previous flit's list action, copied by a follower.
  logic     prev_push;
  list_id_t prev_list;
  logic     prev_stay;

  action_e                 action;
  list_id_t                park_to;
  list_id_t                park_to_base;
  iv_result_e              result;
  logic                    respond_data;
  logic                    respond_write;
  logic       [MSHR_W-1:0] alloc_entry;
  logic                    responds;
  logic                    hit_write;
  logic                    recall;
  logic                    passes;
  logic                    atomic_go;
  logic                    update_go;
  logic                    update_alloc;
  logic                    arrival;
  logic                    held;
  logic                    bucket_alloc;
  logic                    alloc_miss;
  // sampled by the host bench coverage
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    io_merge_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    yield;

  // Held inserts and upserts of the bank, and counted ones of each table. The
  // allocation unit counts at most MAX_MSHRS - 1 unfinished operations of a
  // table, so one more arrival is held until one of them finishes.
  localparam int COUNT_W = $clog2(MAX_MSHRS + 1);

  logic [                MSHR_W+RB_W:0] held_count;
  logic [NUM_TABLES-1:0][  COUNT_W-1:0] counted_now;

  // Order waits share the outcome's pin turn branch and move to their own
  // list. A request behind an order waiter on its line waits on the resource
  // list, which every departure from the order list wakes.
  logic     turn_park;
  list_id_t park_list_seen;

  // A later pass of a guarded walk that must wait for its port waits on the
  // resource list instead, where an update walking the chain behind it
  // hands the bucket back to it. The end of its head's guard wakes the list.
  // A two-beat message waits for a guard there too, because the order list
  // keeps no links for its second flit.
  assign turn_park      = pin_turn_wait || order_wait || guard_wait;
  assign park_list_seen = (park_list.kind == LIST_ORDER && !park_guard && !park_order) ?
      '{kind: LIST_RES, index: '0} : park_list;

  always_comb begin
    park_to = park_to_base;
    if (park_to_base.kind == LIST_ORDER && b3_flit.pair) park_to = '{kind: LIST_RES, index: '0};
    if ((order_wait || guard_wait) && !pin_turn_wait && park_to_base.kind == LIST_PIN_TURN) begin
      park_to = ((order_wait && later_pass) || (!order_wait && b3_flit.pair)) ?
      '{kind: LIST_RES, index: '0}
      :
      '{kind: LIST_ORDER, index: '0};
    end
  end

  iv_bank_decide_outcome u_outcome (
      .action         (action),
      .alloc_entry    (alloc_entry),
      .alloc_hold     (alloc_hold || order_wait),
      .alloc_miss     (alloc_miss),
      .alloc_step     (alloc_step),
      .alloc_turn_park(alloc_turn_park),
      .applied        (applied),
      .arrival        (arrival),
      .atomic_go      (atomic_go),
      .b3_flit        (b3_flit),
      .b3_hit         (b3_hit),
      .bucket_alloc   (bucket_alloc),
      .counted_now    (counted_now),
      .dir_out        (dir_out),
      .entry_spare    (entry_spare),
      .free_entry     (free_entry),
      .free_valid     (free_valid),
      .from_engine    (from_engine),
      .held           (held),
      .held_count     (held_count),
      .hit_double     (hit_double),
      .hit_write      (hit_write),
      .image_room     (image_room),
      .io_full        (io_full),
      .io_launch      (io_launch),
      .io_merge_wait  (io_merge_wait),
      .is_atomic      (is_atomic),
      .is_io_write    (is_io_write),
      .is_lead        (is_lead),
      .is_prefetch    (is_prefetch),
      .is_probe       (is_probe),
      .is_update      (is_update),
      .line_op        (line_op),
      .lock_entry     (lock_entry),
      .locked         (locked),
      .no_fetch       (no_fetch),
      .own_walk       (own_walk),
      .park_list      (park_list_seen),
      .park_match     (park_match),
      .park_to        (park_to_base),
      .passes         (passes),
      .pin_pass       (pin_pass),
      .pin_turn_wait  (turn_park),
      .pin_write      (pin_write),
      .prefetch_fill  (prefetch_fill),
      .recall         (recall),
      .req            (req),
      .res_hash_match (res_hash_match),
      .respond_data   (respond_data),
      .respond_write  (respond_write),
      .responds       (responds),
      .result         (result),
      .reuse          (reuse),
      .supported      (supported),
      .update_alloc   (update_alloc),
      .update_go      (update_go),
      .victim_any     (victim_any),
      .victim_wb      (victim_wb),
      .walk_lock      (walk_lock),
      .way_owner      (way_owner),
      .way_owner_valid(way_owner_valid),
      .wb_free_valid  (wb_free_valid),
      .wb_holds       (wb_holds),
      .yield          (yield)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_now <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        if (start_valid && start_table == TABLE_W'(t) &&
            !(finish_valid && finish_table == TABLE_W'(t))) begin
          counted_now[t] <= counted_now[t] + 1'b1;
        end else if (finish_valid && finish_table == TABLE_W'(t) &&
                     !(start_valid && start_table == TABLE_W'(t))) begin
          counted_now[t] <= counted_now[t] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else if (held && !b3_flit.walk.waited) begin
      held_count <= held_count + 1'b1;
    end else if (arrival && !held && b3_flit.walk.waited) begin
      held_count <= held_count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pin table
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way_pinned
    assign way_pinned[w] = b3_tag_valid[w] && way_state[w].pinned;
  end

  iv_bank_pin #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_WAYS (NUM_WAYS)
  ) u_pin_req (
      .lead         (is_lead),
      .opcode       (req.opcode),
      .src          (req.src),
      .line         (b3_flit.line),
      .flag         (req.pin),
      .pin_pass     (pin_pass),
      .hit          (b3_hit),
      .hit_pinned_in(hit_state.pinned),
      .hit_index    (hit_state.pin_index),
      .way_pinned   (way_pinned),
      .commit       (responds || (update_go && pin_pass)),
      .pin_op       (pin_op),
      .unpin        (unpin),
      .flag_granted (flag_granted),
      .hit_pinned   (hit_pinned),
      .taken        (pin_answers_any),
      .state_write  (pin_write),
      .new_pinned   (pin_new_pinned),
      .new_pin_index(pin_new_index),
      .result       (pin_result),
      .status       (pin_status),
      .pin          (pin)
  );

  // ---------------------------------------------------------------------------
  // Pin turn
  // ---------------------------------------------------------------------------
  // A pin request that does not hold the turn parks before any lock, entry
  // or walk, so the holder never waits for it.
  iv_bank_pin_turn u_pin_turn (
      .clk        (clk),
      .rst_n      (rst_n),
      .lead       (is_lead),
      .from_engine(from_engine),
      .opcode     (req.opcode),
      .flag       (req.pin),
      .ticketed_in(b3_flit.walk.pin_ticketed),
      .ticket_in  (b3_flit.walk.pin_ticket),
      .pin_commit (pin_answers_any),
      .walk_end   (pin_turn_walk_end),
      .pin_request(pin_turn_request),
      .turn_wait  (pin_turn_wait),
      .ticketed   (pin_turn_ticketed),
      .ticket     (pin_turn_ticket),
      .advance    (pin_turn_advance),
      .pending    (pin_turn_pending)
  );

  // While pin requests wait for their turn, a new hash update leaves one
  // entry free, so the holder always finds one even when every other entry
  // holds a walk that waits for a request behind the turn.
  assign entry_spare = free_spare || !pin_turn_pending;

  // ---------------------------------------------------------------------------
  // Settle notices
  // ---------------------------------------------------------------------------
  // A Probe's effect is fixed when it reads the last bucket its chain limit
  // allows with nothing to wait for. A guarded Probe there holds no younger
  // operation back any more, but it takes effect at its clear. An update or
  // flagged Probe on a chain limited to its head is fixed when it takes its
  // HASH entry, because the chain lock keeps the head until its rewrite or
  // pin and it can wait for nothing else. On a deeper chain an update is
  // settled by its answer at the port, because a later bucket it found is
  // unlocked until its rewrite pass. The same notice tells the port that a
  // read has been granted, after which any E it took counts among the
  // bank's owners.
  logic hash_settle;
  logic head_settle;
  logic read_commit;

  assign hash_settle = is_lead && from_engine && is_hash_op(req.opcode) && passes &&
      (b3_flit.walk.step == STEP_WALK) && !b3_flit.walk.rewrite && !b3_flit.walk.pin_pass &&
      (b3_flit.walk.depth == req.chain_limit_m1) && !(guard_take && guard_hit);
  assign head_settle = update_alloc && from_engine && (req.chain_limit_m1 == '0);
  assign read_commit = responds && from_engine && is_read;
  assign settle_valid = hash_settle || head_settle || read_commit;
  assign settle_port = order_port;
  assign settle_id = req.id;

  assign no_fetch    = is_release || unpin;
  assign pin_answers = pin_answers_any && pin_op;

  always_comb begin
    pin_next = dir_out.next_state;
    if (pin_write) begin
      pin_next.pinned    = pin_new_pinned;
      pin_next.pin_index = pin_new_index;
    end
  end

  // ===========================================================================
  // List actions and table command
  // ===========================================================================
  list_id_t wait_list;
  b3_cmd_t  cmd_base;

  iv_bank_decide_cmd #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cmd (
      .action         (action),
      .alloc_entry    (alloc_entry),
      .alloc_miss     (alloc_miss),
      .alloc_turn_park(alloc_turn_park),
      .applied        (applied),
      .atomic_go      (atomic_go),
      .b3_flit        (b3_flit),
      .b3_hit_way     (b3_hit_way),
      .b3_new         (b3_new),
      .b3_valid       (b3_valid),
      .bucket_alloc   (bucket_alloc),
      .cmd            (cmd_base),
      .dir_out        (dir_out),
      .held           (held),
      .is_lead        (is_lead),
      .is_prefetch    (is_prefetch),
      .is_req         (is_req),
      .is_scrub       (is_scrub),
      .own_walk       (own_walk),
      .park_list      (park_list_seen),
      .park_match     (park_match),
      .park_to        (park_to),
      .passes         (passes),
      .pin_turn_wait  (turn_park),
      .prev_list      (prev_list),
      .prev_push      (prev_push),
      .prev_stay      (prev_stay),
      .recall         (recall),
      .responds       (responds),
      .scrub_go       (scrub_go),
      .sweep_active   (sweep_active),
      .sweep_cmd      (sweep_cmd),
      .update_alloc   (update_alloc),
      .update_go      (update_go),
      .victim_dirty   (victim_dirty),
      .victim_line    (victim_line),
      .victim_snoop   (victim_snoop),
      .victim_targets (victim_targets),
      .victim_valid   (victim_valid),
      .victim_way     (victim_way),
      .victim_wb      (victim_wb),
      .wait_list      (wait_list),
      .wb_free        (wb_free),
      .yield          (yield)
  );

  // A waiter for a guard names the guard's slot on the order list, and so
  // does a request that follows such a waiter on its line. A request that
  // follows any other order list waiter is launched once that one has been
  // launched.
  logic guard_follow;
  logic order_follow;

  assign guard_follow = is_lead && !turn_park && park_match && park_guard &&
      (park_list.kind == LIST_ORDER) && !held && !alloc_turn_park;
  assign order_follow = is_lead && !turn_park && park_match && park_order &&
      (park_list.kind == LIST_ORDER) && !held && !alloc_turn_park;

  always_comb begin
    cmd             = cmd_base;
    cmd.guard_wait  = (guard_wait && !order_wait && !pin_turn_wait || guard_follow) && is_req &&
        (park_to.kind == LIST_ORDER);
    cmd.guard_slot  = guard_follow ? park_guard_slot : guard_hit_slot;
    cmd.follow_wait = order_follow && is_req && (park_to.kind == LIST_ORDER);
  end

  // ---------------------------------------------------------------------------
  // Other operations
  // ---------------------------------------------------------------------------
  logic is_drain;
  logic is_snpwr;
  logic is_tagfix;
  logic fix_now;

  assign is_drain  = b3_class.drain;
  assign is_snpwr  = b3_class.snpwr;
  assign is_tagfix = b3_class.tagfix;
  assign fix_now   = is_tagfix && b3_tag_error[b3_flit.way[WAY_BITS-1:0]] &&
      !way_locked[b3_flit.way[WAY_BITS-1:0]];

  assign drain_done  = is_drain;
  assign snpwr_done  = is_snpwr;
  assign done_entry  = b3_flit.entry;
  assign tagfix_done = is_tagfix;

  // A scrub rewrites its line under a MAINT entry, and only while the line is
  // still valid in the way that was read. A locked line is tried again later.
  logic scrub_same;

  assign scrub_same  = b3_hit && (b3_hit_way == b3_flit.way) && !hit_double;
  assign scrub_go    = is_scrub && scrub_same && !locked && !park_match && free_valid;
  assign scrub_drop  = is_scrub && !scrub_same;
  assign scrub_retry = is_scrub && scrub_same && !scrub_go;

  // ===========================================================================
  // Array writes
  // ===========================================================================
  logic                plru_touch;
  logic                state_fix;
  logic [WAY_BITS-1:0] write_way;
  logic                way_write;
  logic                state_we;

  assign plru_touch = (responds && is_read && b3_hit) || is_drain;

  iv_bank_write #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_WAYS (NUM_WAYS),
      .NUM_SETS (NUM_SETS),
      .TAG_W    (TAG_W),
      .PLRU_W   (PLRU_W)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .set           (set),
      .line          (b3_flit.line),
      .flit_way      (b3_flit.way),
      .hit_way       (b3_hit_way),
      .is_drain      (is_drain),
      .fix_now       (fix_now),
      .entry_alloc   (entry_alloc),
      .hit_write     (hit_write),
      .recall        (recall),
      .rmw_go        (atomic_go || (update_go && !is_probe)),
      .dir_write     (dir_out.respond && (dir_out.state_write || pin_write)),
      .dir_next      (pin_next),
      .applied_state (applied_state),
      .dir_state     (dir_state),
      .plru_touch    (plru_touch),
      .rewrite_row   (state_fix),
      .plru_bits     (plru_bits),
      .sweep_write   (sweep_write),
      .sweep_state   (sweep_state),
      .sweep_drop    (sweep_drop),
      .code_row      (code_row),
      .tag_row       (b3_tag_row),
      .way_write     (way_write),
      .write_way     (write_way),
      .state_we      (state_we),
      .b4_state_we   (b4_state_we),
      .b4_state_set  (b4_state_set),
      .b4_state_wrow (b4_state_wrow),
      .b4_plru_wrow  (b4_plru_wrow),
      .tag_we        (tag_we),
      .tag_set       (tag_set),
      .tag_wrow      (tag_wrow),
      .tag_way       (tag_way),
      .tag_fill      (tag_fill)
  );

  assign state_way_we = state_we && way_write;
  assign state_way    = write_way;

  // ===========================================================================
  // Responses and directory commit
  // ===========================================================================
  rsp_op_t  rsp_op;
  data_op_t data_op;

  iv_bank_decide_rsp #(
      .BANK_INDEX(BANK_INDEX)
  ) u_rsp (
      .action            (action),
      .alloc_entry       (alloc_entry),
      .alloc_miss        (alloc_miss),
      .alloc_start_ticket(alloc_start_ticket),
      .arrival           (arrival),
      .atomic_go         (atomic_go),
      .atomic_launch     (atomic_launch),
      .b3_flit           (b3_flit),
      .b3_hit_way        (b3_hit_way),
      .bucket_alloc      (bucket_alloc),
      .check_table       (check_table),
      .commit_port       (commit_port),
      .commit_valid      (commit_valid),
      .data_op           (data_op),
      .dir_out           (dir_out),
      .entry_poison      (entry_poison),
      .from_engine       (from_engine),
      .held              (held),
      .image_entry       (image_entry),
      .image_valid       (image_valid),
      .is_drain          (is_drain),
      .is_req            (is_req),
      .is_snpwr          (is_snpwr),
      .launch_pin_status (launch_pin_status),
      .launch_walk       (launch_walk),
      .launch_way        (launch_way),
      .own_walk          (own_walk),
      .park_line         (park_line),
      .next_line         (b2_flit.line),
      .park_line_next    (park_line_next),
      .park_req          (park_req),
      .park_walk         (park_walk),
      .pass_launch       (pass_launch),
      .passes            (passes),
      .pin_answers       (pin_answers),
      .pin_result        (pin_result),
      .pin_status        (pin_status),
      .pin_turn_ticket   (pin_turn_ticket),
      .pin_turn_ticketed (pin_turn_ticketed),
      .req               (req),
      .respond_data      (respond_data),
      .respond_write     (respond_write),
      .responds          (responds),
      .result            (result),
      .rsp_op            (rsp_op),
      .rsp_return        (rsp_return),
      .scrub_go          (scrub_go),
      .start_table       (start_table),
      .start_valid       (start_valid),
      .sweep_data_op     (sweep_data_op),
      .update_alloc      (update_alloc),
      .update_go         (update_go),
      .victim_line       (victim_line),
      .victim_way        (victim_way),
      .victim_wb         (victim_wb),
      .wb_free           (wb_free),
      .yield             (yield)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================
  iv_bank_decide_err #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_WAYS  (NUM_WAYS)
  ) u_err (
      .action      (action),
      .alloc_miss  (alloc_miss),
      .b3_flit     (b3_flit),
      .b3_tag_error(b3_tag_error),
      .double_error(double_error),
      .err_event   (err_event),
      .err_valid   (err_valid),
      .count_event (count_event),
      .count_valid (count_valid),
      .is_drain    (is_drain),
      .is_lead     (is_lead),
      .is_tagfix   (is_tagfix),
      .req         (req),
      .single_error(single_error),
      .state_fix   (state_fix),
      .sweep_pinned(sweep_pinned),
      .tagfix_line (tagfix_line),
      .tagfix_req  (tagfix_req),
      .tagfix_way  (tagfix_way),
      .way_state   (way_state),
      .widened     (widened)
  );

  // ===========================================================================
  // Stage B4 registers
  // ===========================================================================
  logic              arm_d1;
  logic              arm_d2;
  logic [MSHR_W-1:0] arm_entry_d1;
  logic [MSHR_W-1:0] arm_entry_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b4_data_op  <= '0;
      b4_rsp_op   <= '0;
      prev_push   <= 1'b0;
      prev_stay   <= 1'b0;
      prev_list   <= '0;
      arm_d1      <= 1'b0;
      arm_d2      <= 1'b0;
      arm_valid   <= 1'b0;
    end else begin
      b4_data_op  <= data_op;
      b4_rsp_op   <= rsp_op;
      prev_push   <= cmd.push;
      prev_stay   <= cmd.stay;
      prev_list   <= wait_list;
      // a fill's victim job starts once its victim has moved to the
      // write-back buffer, three cycles after allocation
      arm_d1      <= (action == ACT_FILL) || alloc_miss || sweep_arm;
      arm_d2      <= arm_d1;
      arm_valid   <= arm_d2;
    end
  end

  always_ff @(posedge clk) begin
    b4_double     <= double_error & ~(way_write ? NUM_WAYS'(1) << write_way : '0);
    arm_entry_d1  <= sweep_arm ? sweep_entry : alloc_entry;
    arm_entry_d2  <= arm_entry_d1;
    arm_entry     <= arm_entry_d2;
  end

endmodule
