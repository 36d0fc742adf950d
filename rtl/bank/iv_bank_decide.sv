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

    // stage B2 requester, for its class mask
    input logic [SRC_W-1:0] b2_src,

    // stage B3 from the lookup
    input logic                                     b3_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_flit_t                               b3_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [     NUM_WAYS*(TAG_W+2)-1:0] b3_tag_row,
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
    input iv_snoop_done_t                 token_outcome,
    input logic                           entry_poison,
    input logic                           pf_room,
    input logic                           entry_alloc,
    input logic                           alloc_hold,
    input logic                           finish_valid,
    input logic           [  TABLE_W-1:0] finish_table,
    input logic                           image_room,
    // a host write whose strobes cover the whole line
    input logic                           io_full,
    // a flagged probe's walk ended without a pin pass
    input logic                           pin_turn_walk_end,

    // transaction table commands
    output b3_cmd_t              cmd,
    output logic                 drain_done,
    output logic                 snpwr_done,
    output logic    [MSHR_W-1:0] done_entry,
    output logic                 arm_valid,
    output logic    [MSHR_W-1:0] arm_entry,

    // array writes
    output logic                               tag_we,
    output logic [       $clog2(NUM_SETS)-1:0] tag_set,
    output logic [     NUM_WAYS*(TAG_W+2)-1:0] tag_wrow,
    output logic                               state_we,
    output logic [       $clog2(NUM_SETS)-1:0] state_set,
    output logic [NUM_WAYS*(STATE_CODE_W)-1:0] state_wrow,
    output logic [                 PLRU_W-1:0] plru_wrow,

    // data stage
    output data_op_t b4_data_op,
    output rsp_op_t  b4_rsp_op,

    // directory engine and response accounting
    output logic              commit_valid,
    output logic [PORT_W-1:0] commit_port,

    // bucket pass and atomic launch, with the way they read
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

    // unfinished inserts and upserts
    output logic               start_valid,
    output logic [TABLE_W-1:0] start_table,
    output logic [TABLE_W-1:0] check_table,
    output logic             atomic_launch,
    output logic [WAY_W-1:0] launch_way,
    output logic [       1:0] rsp_return,
    // strobe merge of a partial host write
    output logic              io_launch,
    output logic              b3_new,

    // tag repair
    output logic                   tagfix_req,
    output logic [LINE_ADDR_W-1:0] tagfix_line,
    output logic [      WAY_W-1:0] tagfix_way,
    output logic                   tagfix_done,

    // scrub step outcome, and the state entry written for error injection
    output logic                   scrub_go,
    output logic                   scrub_drop,
    output logic                   scrub_retry,
    output logic                   state_way_we,
    output logic [$clog2(NUM_WAYS)-1:0] state_way,

    // sweep steps
    output logic                sweep_scan,
    output logic                sweep_result_valid,
    output sweep_result_e       sweep_result,
    output logic [MSHR_W-1:0]   sweep_entry,
    output logic                sweep_pinned,
    output logic                sweep_finish,
    output logic                sweep_keep,

    // error event
    output logic          err_valid,
    output iv_err_event_t err_event,

    // the pin turn moved on
    output logic pin_turn_advance
);

  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int ST_ROW_W = NUM_WAYS * STATE_CODE_W;
  localparam logic [MAX_PORTS-1:0] ALL_PORTS = MAX_PORTS'((1 << NUM_PORTS) - 1);

  // ===========================================================================
  // State row bypass
  // ===========================================================================
  // The flit now in B4 wrote its row last cycle, after this flit's read. The
  // written row keeps the stored check bits of the ways it did not rewrite,
  // so their uncorrectable flags travel with it.
  logic                          b4_state_we;
  logic           [ST_ROW_W-1:0] b4_state_wrow;
  logic           [  PLRU_W-1:0] b4_plru_wrow;
  logic           [NUM_WAYS-1:0] b4_double;
  logic           [SET_BITS-1:0] set;
  logic           [ST_ROW_W-1:0] code_row;
  logic           [  PLRU_W-1:0] plru_bits;
  logic                          row_bypassed;
  iv_line_state_t                way_state     [NUM_WAYS];
  logic           [NUM_WAYS-1:0] single_error;
  logic           [NUM_WAYS-1:0] double_error;

  assign set          = b3_flit.set[SET_BITS-1:0];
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
  // A request reaches the table on the pass that commits its response. The
  // plain hit_pinned of the hit way is for operations that must keep a
  // pinned line in place.
  logic                   pin_op;
  logic                   unpin;
  logic                   no_fetch;
  logic                   flag_granted;
  // left for sweeps and host writes, which must not drop a pinned line
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   hit_pinned;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   pin_answers;
  logic                   pin_write;
  logic                   pin_answers_any;
  logic                   pin_new_pinned;
  logic [PIN_INDEX_W-1:0] pin_new_index;
  iv_result_e             pin_result;
  iv_pin_status_e         pin_status;
  iv_line_state_t         pin_next;
  logic [   NUM_WAYS-1:0] way_pinned;
  logic                   pin_probe;
  logic                   pin_pass;
  // read by the turn checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    pin_turn_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    pin_turn_wait;
  logic                    pin_turn_ticketed;
  logic [PIN_TICKET_W-1:0] pin_turn_ticket;

  // ===========================================================================
  // Request classification
  // ===========================================================================
  // hash, atomic and host fields of the request are not used by this stage
  /* verilator lint_off UNUSEDSIGNAL */
  iv_req_beat_t req;
  /* verilator lint_on UNUSEDSIGNAL */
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

  assign req = b3_flit.req;
  assign is_req = b3_valid && (b3_flit.op == BOP_REQ);
  assign is_scrub = b3_valid && (b3_flit.op == BOP_SCRUB);
  assign is_lead = is_req && !b3_flit.follower;
  assign from_engine = (req.src < SRC_W'(NUM_PORTS));
  assign is_read     = (req.opcode == OP_READ_SHARED) || (req.opcode == OP_READ_UNIQUE) ||
      (req.opcode == OP_UPGRADE);
  assign is_release = (req.opcode == OP_WRITE_BACK) || (req.opcode == OP_EVICT);
  assign is_probe = (req.opcode == OP_PROBE);
  assign is_atomic = (req.opcode == OP_ATOMIC);
  assign is_update = (req.opcode == OP_INSERT) || (req.opcode == OP_UPSERT_ADD) ||
      (req.opcode == OP_DELETE);
  assign own_walk = b3_flit.walk.hashing;
  assign alloc_step = own_walk && (b3_flit.walk.step == STEP_ALLOC);
  assign line_op = !is_probe && !is_atomic && !is_update;
  assign from_host = (req.src == SRC_IO);
  assign is_io_write = from_host && (req.opcode == OP_IO_WRITE);
  assign supported = (from_engine && (is_read || is_release || is_probe || is_atomic || is_update ||
      pin_op)) || (from_host && (req.opcode == OP_IO_READ || req.opcode == OP_IO_WRITE));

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
    if (b3_flit.token) lock_other[b3_flit.entry[$clog2(NUM_MSHRS)-1:0]] = 1'b0;
    // a walk passes its own chain and bucket locks, and no other request
    // passes a chain lock
    if (own_walk) lock_other[b3_flit.walk.entry[$clog2(NUM_MSHRS)-1:0]] = 1'b0;
    chain_other = chain_match;
    if (own_walk) chain_other[b3_flit.walk.entry[$clog2(NUM_MSHRS)-1:0]] = 1'b0;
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

  assign reuse = b3_flit.token && (token_job.line == b3_flit.line);

  // ===========================================================================
  // Coherence decision on the hit line
  // ===========================================================================
  iv_line_state_t hit_state;
  iv_line_state_t applied_state;
  iv_line_state_t dir_state;
  logic           applied;
  iv_dir_in_t     dir_in;
  // the snoop flag is implied by neither responding
  /* verilator lint_off UNUSEDSIGNAL */
  iv_dir_out_t    dir_out;
  /* verilator lint_on UNUSEDSIGNAL */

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
  /* verilator lint_off UNUSEDSIGNAL */
  iv_dir_out_t dir_out_plain;
  iv_dir_out_t dir_out_pinned;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .b2_src        (b2_src),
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
  // Outcome
  // ===========================================================================
  // The previous flit's list action, copied by a follower.
  logic     prev_push;
  list_id_t prev_list;
  logic     prev_stay;

  typedef enum logic [3:0] {
    ACT_NONE,      // not a lookup of a request
    ACT_RESPOND,   // response committed now
    ACT_PARK,      // wait on a list
    ACT_COHERENT,  // open or convert an entry for a snoop job, then wait
    ACT_FILL,      // open or convert an entry for a fill, then wait
    ACT_PASS,      // bucket pass into the hash engine
    ACT_ATOMIC,    // take or convert an entry and run the atomic
    ACT_UPDATE,    // bucket pass of an update under its HASH entry
    ACT_ALLOC,     // install a new overflow bucket, then link it
    ACT_MERGE      // take or convert an entry and merge a partial host write
  } action_e;

  action_e                 action;
  list_id_t                park_to;
  iv_result_e              result;
  logic                    respond_data;
  logic                    respond_write;
  logic       [MSHR_W-1:0] alloc_entry;

  // Whether the flit responds, and whether a hit rewrites its way, are formed
  // apart from the victim choice so that the response, the state write and
  // the list push do not wait for it.
  logic                    lead_clear;
  logic                    responds;
  logic                    hit_entry;
  logic                    hit_write;
  logic                    recall;
  logic                    passes;
  logic                    atomic_go;
  logic                    clean_hit;
  logic                    update_go;
  logic                    update_alloc;
  logic                    counted;
  logic                    arrival;
  logic                    held;
  logic                    bucket_alloc;
  logic                    alloc_miss;
  logic                    io_alloc;
  logic                    io_merge;
  logic                    io_merge_wait;

  logic                    handover;

  assign handover   = own_walk && b3_flit.token && (b3_flit.entry != b3_flit.walk.entry);
  assign lead_clear = is_lead && supported && !park_match && !locked && !held &&
      !pin_turn_wait;
  assign recall = lead_clear && b3_hit && hit_double;
  // A walk serves every bucket, and every fill, recall or new bucket on the
  // way, with its own HASH entry, which keeps the chain lock meanwhile.
  // A walk that replays at the head of another entry's lock list may pass
  // that lock for a bucket pass, but its own entry takes the line only after
  // the other one has let it go, so meanwhile it waits on the resource list.
  assign hit_entry = own_walk ? !handover : (reuse || free_valid);
  assign clean_hit = lead_clear && b3_hit && !hit_double && dir_out.respond;
  // A Probe with the pin flag walks under a HASH entry like an update, so
  // each bucket it reads stays locked until it is rejected or pinned.
  assign pin_probe = is_probe && req.pin && from_engine;
  assign pin_pass  = own_walk && b3_flit.walk.pin_pass;
  assign passes = clean_hit && is_probe && !pin_probe;
  assign atomic_go = clean_hit && is_atomic && hit_entry;
  // An update takes a HASH entry at its first bucket and keeps it to the end.
  // An insert or upsert is counted as unfinished at its first decide, whatever
  // it then waits for, unless it is held there because the free overflow
  // lines do not exceed the older unfinished ones. Allocation and TABLE_FULL
  // then follow acceptance order.
  assign counted = (req.opcode == OP_INSERT) || (req.opcode == OP_UPSERT_ADD);
  // Once one is held, later ones of the table are held behind it, so none is
  // counted ahead of an older one.
  logic [NUM_TABLES-1:0][MSHR_W+RB_W:0] held_count;
  logic                                  table_waits;

  // The allocation unit counts at most MAX_MSHRS - 1 unfinished operations
  // of a table, so one more arrival is held until one of them finishes.
  localparam int COUNT_W = $clog2(MAX_MSHRS + 1);
  logic [NUM_TABLES-1:0][COUNT_W-1:0] counted_now;
  logic                               count_full;

  assign table_waits = held_count[req.table_id] != '0;
  assign count_full = counted_now[req.table_id] >= COUNT_W'(MAX_MSHRS - 1);
  assign arrival = is_lead && supported && counted && !b3_flit.walk.counted;
  assign held = arrival && (alloc_hold || count_full || (table_waits && !b3_flit.walk.waited));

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
      held_count[req.table_id] <= held_count[req.table_id] + 1'b1;
    end else if (arrival && !held && b3_flit.walk.waited) begin
      held_count[req.table_id] <= held_count[req.table_id] - 1'b1;
    end
  end
  assign update_alloc = clean_hit && (is_update || pin_probe) && !own_walk && hit_entry && !held;
  // A walk that finds an older hash operation parked on its bucket for lack
  // of an entry, once its own entry has filled or recalled the bucket, hands
  // the line back: the entry serves the head again and the walk parks on the
  // resource list behind it, so the parked operation reads the bucket first.
  logic yield;

  // The pass that pins a flagged probe's bucket never hands it back, because
  // the bucket must not change between its read and the pin.
  assign yield = clean_hit && (is_update || pin_probe) && own_walk && res_hash_match &&
      (b3_flit.walk.step == STEP_WALK) && !pin_pass;
  assign update_go = update_alloc || (clean_hit && (is_update || pin_probe) && own_walk &&
      !alloc_step && !yield);
  assign bucket_alloc = (action == ACT_ALLOC);
  // A host write that covers the line is allocated without a fetch. A partial
  // one is merged under its own entry, which it waits for if none is free.
  assign io_alloc      = is_io_write && io_full;
  assign io_merge      = clean_hit && is_io_write && !io_full;
  assign io_merge_wait = io_merge && !hit_entry;
  assign io_launch     = (action == ACT_MERGE);
  assign alloc_miss = bucket_alloc && !b3_hit;
  assign responds   = is_lead && !is_prefetch && (!supported ||
      (lead_clear && (b3_hit ? (!hit_double && dir_out.respond && line_op && !io_merge_wait) :
      no_fetch)));
  // An atomic leaves its line dirty with no copy in any L1.
  assign hit_write  = lead_clear && b3_hit && (hit_double ? hit_entry :
      (dir_out.respond ? ((is_atomic || is_update) ? (atomic_go || update_go || (yield && applied)) :
      ((dir_out.state_write || applied || pin_write) && !io_merge_wait)) :
      (hit_entry && applied)));

  always_comb begin
    action        = ACT_NONE;
    park_to       = '0;
    result        = RES_OK;
    respond_data  = 1'b0;
    respond_write = 1'b0;
    alloc_entry   = own_walk ? b3_flit.walk.entry : (reuse ? b3_flit.entry : free_entry);

    if (is_prefetch) begin
      if (prefetch_fill) action = ACT_FILL;
    end else if (is_lead) begin
      if (!supported) begin
        action = ACT_RESPOND;
        result = RES_ERROR;
      end else if (held) begin
        action  = ACT_PARK;
        park_to = '{kind: LIST_HOLD, index: '0};
      end else if (pin_turn_wait) begin
        action  = ACT_PARK;
        park_to = '{kind: LIST_PIN_TURN, index: '0};
      end else if (park_match) begin
        // Only held inserts and upserts wait on the hold list. A request that
        // follows one of them waits on the resource list instead, which every
        // departure from the hold list wakes, so no counted operation ever
        // queues behind a held one that waits for it to finish.
        action  = ACT_PARK;
        // Requests behind a pin request that waits for its turn also wait there.
        park_to = (park_list.kind == LIST_HOLD || park_list.kind == LIST_PIN_TURN) ?
            '{kind: LIST_RES, index: '0} : park_list;
      end else if (locked) begin
        // A Probe that meets a walk's entry on one of the walk's buckets waits
        // on the resource list, because the entry's own list replays only at
        // the end of the walk, and the walk hands the bucket back to it first.
        action  = ACT_PARK;
        park_to = (is_probe && walk_lock) ? '{kind: LIST_RES, index: '0} :
            '{kind: LIST_LOCK, index: lock_entry};
      end else if (b3_hit) begin
        if (hit_double) begin
          // an uncorrectable state is recalled before any request is served
          action  = hit_entry ? ACT_COHERENT : ACT_PARK;
          park_to = '{kind: LIST_RES, index: '0};
        end else if (dir_out.respond && is_probe && !pin_probe) begin
          action = ACT_PASS;
        end else if (dir_out.respond && is_atomic) begin
          action  = hit_entry ? ACT_ATOMIC : ACT_PARK;
          park_to = '{kind: LIST_RES, index: '0};
        end else if (dir_out.respond && alloc_step) begin
          // the new bucket was cached already, so it is overwritten in place
          action  = (hit_entry && image_room) ? ACT_ALLOC : ACT_PARK;
          park_to = '{kind: LIST_RES, index: '0};
        end else if (dir_out.respond && (is_update || pin_probe)) begin
          // an update with no free entry waits on the resource list
          action  = update_go ? ACT_UPDATE : ACT_PARK;
          park_to = '{kind: LIST_RES, index: '0};
        end else if (dir_out.respond && io_merge) begin
          action  = hit_entry ? ACT_MERGE : ACT_PARK;
          park_to = '{kind: LIST_RES, index: '0};
        end else if (dir_out.respond) begin
          action        = ACT_RESPOND;
          respond_data  = dir_out.with_data;
          respond_write = dir_out.take_data;
        end else if (hit_entry) begin
          action = ACT_COHERENT;
        end else begin
          action  = ACT_PARK;
          park_to = '{kind: LIST_RES, index: '0};
        end
      end else if (no_fetch) begin
        // a stale write-back or evict of a line the cache no longer holds, or
        // an UNPIN of a missing line
        action = ACT_RESPOND;
      end else if (wb_holds || !hit_entry) begin
        action  = ACT_PARK;
        park_to = '{kind: LIST_RES, index: '0};
      end else if (!victim_any) begin
        action = ACT_PARK;
        park_to = way_owner_valid ?
        '{kind: LIST_WAY, index: way_owner}
        :
        '{kind: LIST_RES, index: '0};
      end else if ((victim_wb && !wb_free_valid) || ((alloc_step || io_alloc) && !image_room)) begin
        action  = ACT_PARK;
        park_to = '{kind: LIST_RES, index: '0};
      end else begin
        // a new overflow bucket or a whole host line is allocated without a fetch
        action = (alloc_step || io_alloc) ? ACT_ALLOC : ACT_FILL;
      end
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
      .advance    (pin_turn_advance)
  );

  assign no_fetch    = is_release || unpin;
  assign pin_answers = pin_answers_any && pin_op;

  always_comb begin
    pin_next = dir_out.next_state;
    if (pin_write) begin
      pin_next.pinned    = pin_new_pinned;
      pin_next.pin_index = pin_new_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Transaction table command
  // ---------------------------------------------------------------------------
  logic     waits;
  list_id_t wait_list;
  logic     stays;

  always_comb begin
    waits     = is_lead && !responds && !passes && !atomic_go && !update_go && !is_prefetch;
    wait_list = park_to;
    if (is_req && b3_flit.follower) begin
      waits     = prev_push || prev_stay;
      wait_list = prev_list;
    end else if (action == ACT_COHERENT || action == ACT_FILL || action == ACT_ALLOC) begin
      wait_list = '{kind: LIST_LOCK, index: alloc_entry};
    end
  end

  // A replayed flit that waits again on its own list keeps its place, unless
  // it waits for an older request to its line that was queued behind it
  // there. It then moves to the tail, behind that request.
  logic requeue;

  assign requeue = (action == ACT_PARK) && park_match && b3_flit.replay && !held &&
      !pin_turn_wait && (park_list == b3_flit.list);
  // a follower repeats exactly what its first flit did
  // The resource list is served from its head, so a head that must wait
  // again goes to the tail, behind requests that the freed resource may suit.
  assign stays   = b3_flit.follower ? prev_stay :
      (waits && b3_flit.replay && (wait_list == b3_flit.list) && !requeue &&
      (wait_list.kind != LIST_RES));

  always_comb begin
    cmd = '0;
    // a scrub step that does not go ahead leaves every command field clear
    cmd.valid = is_req || is_scrub;
    cmd.from_list = b3_flit.list;
    cmd.to_list = wait_list;
    cmd.slot = b3_flit.slot;
    cmd.new_slot = !b3_flit.replay;
    cmd.slot_valid_replay = b3_flit.replay;
    cmd.stay = is_req && stays;
    cmd.pop = is_req && b3_flit.replay && !stays;
    cmd.push = is_req && waits && !stays;
    cmd.push_new = is_req && waits && !b3_flit.replay;
    cmd.push_front = own_walk && (action == ACT_COHERENT || action == ACT_FILL ||
        action == ACT_ALLOC);
    cmd.release_list = is_req && b3_flit.replay && b3_flit.last_flit;

    cmd.alloc = (action == ACT_COHERENT) || (action == ACT_FILL) || (action == ACT_ATOMIC) ||
        update_go || bucket_alloc || (action == ACT_MERGE) || yield || scrub_go;
    cmd.own = own_walk;
    cmd.entry = alloc_entry;
    if (action == ACT_FILL) cmd.kind = KIND_FILL;
    else if (action == ACT_ATOMIC) cmd.kind = KIND_ATOMIC;
    else if (update_go || yield) cmd.kind = KIND_HASH;
    else if (bucket_alloc) cmd.kind = KIND_ALLOC;
    else if (action == ACT_MERGE) cmd.kind = KIND_IO;
    else if (scrub_go) cmd.kind = KIND_MAINT;
    else cmd.kind = KIND_COHERENT;
    cmd.line = b3_flit.line;
    cmd.set = b3_flit.set;
    cmd.way = (action == ACT_FILL || alloc_miss) ? victim_way : b3_hit_way;
    cmd.victim_valid = (action == ACT_FILL || alloc_miss) && victim_valid;
    cmd.victim_line = victim_line;
    cmd.job = (action == ACT_COHERENT) || ((action == ACT_FILL || alloc_miss) && victim_snoop);
    cmd.job_kind = (action == ACT_FILL || alloc_miss || recall) ? SNP_INVALIDATE :
        dir_out.snoop_kind;
    cmd.job_targets  = (action == ACT_FILL || alloc_miss) ? victim_targets :
        (recall ? ALL_PORTS : dir_out.targets);
    cmd.wb_alloc = (action == ACT_FILL || alloc_miss) && victim_wb;
    cmd.arm_later = (action == ACT_FILL) || alloc_miss;
    cmd.wb = wb_free;
    cmd.wb_dirty = victim_dirty;
    cmd.consume_done = applied && (action == ACT_RESPOND || action == ACT_COHERENT ||
        action == ACT_PASS || action == ACT_ATOMIC || action == ACT_UPDATE ||
        action == ACT_ALLOC || action == ACT_MERGE || yield);
    cmd.pass_lock = update_go;
    cmd.pass_entry = update_alloc ? alloc_entry : b3_flit.walk.entry;
    cmd.pass_way = b3_hit_way;
    cmd.prefetch = is_prefetch;
    if (sweep_active) cmd = sweep_cmd;
  end

  assign b3_new = b3_valid && b3_flit.new_slot;

  // ---------------------------------------------------------------------------
  // Other operations
  // ---------------------------------------------------------------------------
  logic is_drain;
  logic is_snpwr;
  logic is_tagfix;
  logic fix_now;

  assign is_drain = b3_valid && (b3_flit.op == BOP_DRAIN);
  assign is_snpwr = b3_valid && (b3_flit.op == BOP_SNPWR);
  assign is_tagfix = b3_valid && (b3_flit.op == BOP_TAGFIX);
  assign fix_now    = is_tagfix && b3_tag_error[b3_flit.way[WAY_BITS-1:0]] &&
      !way_locked[b3_flit.way[WAY_BITS-1:0]];

  assign drain_done = is_drain;
  assign snpwr_done = is_snpwr;
  assign done_entry = b3_flit.entry;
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

  assign plru_touch = (responds && is_read && b3_hit) || is_drain;

  iv_bank_write #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_WAYS (NUM_WAYS),
      .NUM_SETS (NUM_SETS),
      .TAG_W    (TAG_W),
      .PLRU_W   (PLRU_W)
  ) u_write (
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
      .state_set     (state_set),
      .state_wrow    (state_wrow),
      .plru_wrow     (plru_wrow),
      .tag_we        (tag_we),
      .tag_set       (tag_set),
      .tag_wrow      (tag_wrow)
  );

  assign state_way_we = state_we && way_write;
  assign state_way    = write_way;

  // ===========================================================================
  // Responses and directory commit
  // ===========================================================================
  logic [1:0] beats_used;

  // a bucket pass or an atomic keeps one credit for its later answer
  assign beats_used   = (passes || atomic_go || update_go) ? 2'd1 :
      (!responds ? 2'd0 : (respond_data ? 2'd2 : 2'd1));
  assign rsp_return   = is_req ? (b3_flit.rsp_credits - beats_used) : 2'd0;
  assign commit_valid = (responds || atomic_go) && from_engine;
  assign pass_launch = passes || update_go;
  assign launch_pin_status = pin_status;

  always_comb begin
    launch_walk = b3_flit.walk;
    if (update_alloc) begin
      launch_walk            = '0;
      launch_walk.hashing    = 1'b1;
      launch_walk.entry      = alloc_entry;
      launch_walk.head       = b3_flit.line;
      launch_walk.counted    = b3_flit.walk.counted || arrival;
    end
    launch_walk.pin_ticketed = pin_turn_ticketed;
    launch_walk.pin_ticket   = pin_turn_ticket;
  end

  // The flit that installs a new bucket parks on that bucket's entry as the
  // pass that links the tail to it, and replays once the bucket is written.
  always_comb begin
    park_req  = req;
    park_walk = b3_flit.walk;
    if (arrival && !held) park_walk.counted = 1'b1;
    if (held) park_walk.waited = 1'b1;
    park_walk.pin_ticketed = pin_turn_ticketed;
    park_walk.pin_ticket   = pin_turn_ticket;
    park_line = b3_flit.line;
    if (bucket_alloc && own_walk) begin
      park_req.line  = b3_flit.walk.other;
      park_walk.step = STEP_LINK;
      park_walk.other = b3_flit.line;
      park_line      = b3_flit.walk.other;
    end
  end

  assign image_valid = bucket_alloc;
  assign image_entry = alloc_entry;
  assign start_valid = arrival && !held;
  assign start_table = req.table_id;
  assign check_table = req.table_id;
  assign atomic_launch = atomic_go;
  assign launch_way = b3_hit_way;
  assign commit_port  = req.src[PORT_W-1:0];

  rsp_op_t  rsp_op;
  data_op_t data_op;

  always_comb begin
    rsp_op                 = '0;
    rsp_op.valid           = responds;
    rsp_op.two_beats       = respond_data;
    rsp_op.with_data       = respond_data;
    rsp_op.line            = b3_flit.line;
    rsp_op.beat.dst        = req.src;
    rsp_op.beat.bank       = BANK_W'(BANK_INDEX);
    rsp_op.beat.id         = req.id;
    rsp_op.beat.opcode     = req.opcode;
    rsp_op.beat.result     = pin_answers ? pin_result : result;
    rsp_op.beat.state      = (rsp_op.beat.result == RES_OK) ? dir_out.grant : MESI_I;
    rsp_op.beat.pin_status = pin_status;
  end

  always_comb begin
    data_op          = '0;
    data_op.set      = b3_flit.set;
    data_op.entry    = b3_flit.entry;
    data_op.wb       = wb_free;
    data_op.wb_entry = alloc_entry;
    data_op.line     = (action == ACT_FILL || alloc_miss) ? victim_line : b3_flit.line;
    if (responds && respond_data) begin
      data_op.valid = 1'b1;
      data_op.way   = b3_hit_way;
      data_op.dest  = DEST_RSP;
    end else if (passes || atomic_go || update_go) begin
      data_op.valid  = 1'b1;
      data_op.way    = b3_hit_way;
      data_op.dest   = DEST_RMW;
      data_op.single = atomic_go;
      data_op.beat   = req.offset[LINE_OFF_W-1];
      data_op.word   = req.offset[LINE_OFF_W-2:3];
    end else if (action == ACT_MERGE) begin
      data_op.valid = 1'b1;
      data_op.way   = b3_hit_way;
      data_op.dest  = DEST_RMW;
    end else if (responds && respond_write) begin
      data_op.valid = 1'b1;
      data_op.write = 1'b1;
      data_op.way   = b3_hit_way;
    end else if ((action == ACT_FILL || alloc_miss) && victim_wb) begin
      data_op.valid = 1'b1;
      data_op.way   = victim_way;
      data_op.dest  = DEST_WB;
    end else if (is_drain || is_snpwr) begin
      data_op.valid     = 1'b1;
      data_op.write     = 1'b1;
      data_op.from_fill = 1'b1;
      data_op.poison    = is_drain && entry_poison;
      data_op.way       = b3_flit.way;
    end else if (scrub_go) begin
      data_op.valid = 1'b1;
      data_op.way   = b3_hit_way;
    end
    if (sweep_data_op.valid) data_op = sweep_data_op;
  end

  // ===========================================================================
  // Error events
  // ===========================================================================
  logic           [NUM_WAYS-1:0] any_tag_error;
  logic           [   WAY_W-1:0] error_way;
  /* verilator lint_off UNUSEDSIGNAL */
  iv_line_state_t                error_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          error_held;

  assign any_tag_error = is_lead ? b3_tag_error : '0;

  always_comb begin
    error_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (any_tag_error[w]) error_way = WAY_W'(w);
    end
  end

  assign error_state = way_state[error_way[WAY_BITS-1:0]];
  // a state that cannot be decoded may hide any of these
  assign error_held  = (error_state.sharers != '0) || error_state.exclusive ||
      error_state.dirty || error_state.pinned || double_error[error_way[WAY_BITS-1:0]];

  // A corrected state entry is logged and its row rewritten by the lookup
  // that finds it, unless that lookup logs a tag or uncorrectable error.
  assign state_fix = (is_lead || is_drain || is_tagfix) && (single_error != '0) &&
      (any_tag_error == '0) && !(is_lead && double_error != '0);

  assign tagfix_req = (any_tag_error != '0);
  assign tagfix_line = b3_flit.line;
  assign tagfix_way = error_way;

  always_comb begin
    err_valid      = 1'b0;
    err_event      = '0;
    err_event.unit = ERR_UNIT_BANK + 5'(BANK_INDEX);
    err_event.addr = {b3_flit.line, LINE_OFF_W'(0)};
    err_event.code = ERR_TAG_PARITY;
    if (any_tag_error != '0) begin
      err_valid      = 1'b1;
      err_event.code = error_held ? ERR_TAG_UNCORR : ERR_TAG_PARITY;
      err_event.info = 16'(error_way);
    end else if (is_lead && double_error != '0) begin
      err_valid      = 1'b1;
      err_event.code = ERR_STATE_UNCORR;
    end else if (state_fix) begin
      err_valid      = 1'b1;
      err_event.code = ERR_STATE_CORRECTED;
    end else if ((action == ACT_FILL || alloc_miss) && widened) begin
      err_valid      = 1'b1;
      err_event.code = ERR_PART_WIDENED;
      err_event.info = 16'(req.src);
    end else if (sweep_pinned) begin
      err_valid      = 1'b1;
      err_event.code = ERR_PINNED_IN_SWEEP;
    end
  end

  // ===========================================================================
  // Stage B4 registers
  // ===========================================================================
  logic              arm_d1;
  logic              arm_d2;
  logic [MSHR_W-1:0] arm_entry_d1;
  logic [MSHR_W-1:0] arm_entry_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b4_state_we <= 1'b0;
      b4_data_op  <= '0;
      b4_rsp_op   <= '0;
      prev_push   <= 1'b0;
      prev_stay   <= 1'b0;
      prev_list   <= '0;
      arm_d1      <= 1'b0;
      arm_d2      <= 1'b0;
      arm_valid   <= 1'b0;
    end else begin
      b4_state_we <= state_we;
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
    b4_state_wrow <= state_wrow;
    b4_double     <= double_error & ~(way_write ? NUM_WAYS'(1) << write_way : '0);
    b4_plru_wrow  <= plru_wrow;
    arm_entry_d1  <= sweep_arm ? sweep_entry : alloc_entry;
    arm_entry_d2  <= arm_entry_d1;
    arm_entry     <= arm_entry_d2;
  end

endmodule
