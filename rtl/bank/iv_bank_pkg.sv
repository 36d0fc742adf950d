// -----------------------------------------------------------------------------
// iv_bank_pkg.sv : bank pipeline flits and commands
// -----------------------------------------------------------------------------

package iv_bank_pkg;
  import iv_pkg::*;

  localparam int RB_W = 5;  // replay slot index, up to 32 slots
  localparam int REQ_W = $bits(iv_req_beat_t);
  localparam int RSP_W = $bits(iv_rsp_beat_t);
  localparam int DCODE_W = WORDS_PER_BEAT * WORD_CODE_W;
  localparam int BEAT_COUNT_W = $clog2(BEATS_PER_LINE + 1);  // zero to a whole line of beats

  // byte offset within a word and within a beat
  localparam int WORD_OFF_W = $clog2(WORD_W / 8);
  localparam int BEAT_OFF_W = WORD_INDEX_W + WORD_OFF_W;

  // response beats reserved at issue and returned at decide
  localparam logic [BEAT_COUNT_W-1:0] RSP_BEATS_NONE = '0;
  localparam logic [BEAT_COUNT_W-1:0] RSP_BEATS_ONE = BEAT_COUNT_W'(1);
  localparam logic [BEAT_COUNT_W-1:0] RSP_BEATS_LINE = BEAT_COUNT_W'(BEATS_PER_LINE);

  // replay slots: one per transaction entry and a spare set for new flits
  localparam int RB_SPARE_SLOTS = 8;

  function automatic int rb_slots(int num_mshrs);
    return num_mshrs + RB_SPARE_SLOTS;
  endfunction

  // lines guarded by Probes that read them before their port cleared them
  localparam int GUARD_SLOTS = 32;
  localparam int GUARD_W = $clog2(GUARD_SLOTS);

  // tag array: each way holds its tag, a valid bit and a parity bit
  localparam int TAG_META_W = 2;

  function automatic int tag_entry_w(int tag_w);
    return tag_w + TAG_META_W;
  endfunction

  function automatic int tag_row_w(int num_ways, int tag_w);
    return num_ways * tag_entry_w(tag_w);
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed offsets from issue
  // ---------------------------------------------------------------------------
  // A line operation moves its beats at issue plus 4 and 5 and answers at 5
  // and 6. A bucket pass is decided by the hash engine at 9 and rewrites its
  // bucket at 10 and 11. An atomic reads one beat at 4, answers at 7 and
  // writes the beat back at 8. Responses are committed at decide (3), a
  // bucket pass when it is decided.
  localparam int DATA_OFFSET = 4;
  localparam int TAGW_OFFSET = 3;
  localparam int COMMIT_OFFSET = 3;
  localparam int LINE_RSP_OFFSET = 5;
  localparam int ATOMIC_RSP_OFFSET = 7;
  localparam int ATOMIC_WRITE_OFFSET = 8;
  localparam int HASH_DEC_OFFSET = 9;
  localparam int HASH_WRITE_OFFSET = 10;
  // a partial host write reads its line at 4 and 5 and writes it back at 8 and 9
  localparam int IO_WRITE_OFFSET = 8;
  localparam int HORIZON = HASH_WRITE_OFFSET + 2;

  // bucket pass stages from issue to decide, and from decide to the hash
  // engine once both beats of the bucket are read
  localparam int HASH_ISSUE_STAGES = COMMIT_OFFSET;
  localparam int HASH_READ_STAGES = DATA_OFFSET + BEATS_PER_LINE - COMMIT_OFFSET;

  // bucket passes in flight beyond decide, and recirculation buffer depth
  localparam int RC_DEPTH = 6;
  localparam int RC_CNT_W = $clog2(RC_DEPTH + 1);
  localparam int CTX_TAGS = 8;
  localparam int CTX_W = $clog2(CTX_TAGS);

  // ---------------------------------------------------------------------------
  // Operations through the lookup pipeline
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BOP_NONE   = 3'd0,
    BOP_REQ    = 3'd1,  // request flit, new or replayed
    BOP_DRAIN  = 3'd2,  // fill buffer into the data array, tag and state write
    BOP_SNPWR  = 3'd3,  // snoop data from the fill buffer into the data array
    BOP_TAGFIX = 3'd4,  // invalidate a way whose tag failed parity
    BOP_SCRUB  = 3'd5,  // rewrite a corrected line in place
    BOP_SWEEP  = 3'd6   // one line of a clean or invalidate sweep
  } bank_op_e;

  // ---------------------------------------------------------------------------
  // Wait lists, linked through the replay buffer
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LIST_LOCK     = 3'd0,  // waiters on an entry's line lock
    LIST_WAY      = 3'd1,  // waiters for a free way in the entry's set
    LIST_RES      = 3'd2,  // waiters for a free entry or write-back slot
    LIST_HOLD     = 3'd3,  // updates waiting for older ones to finish, in arrival order
    LIST_PIN_TURN = 3'd4,  // pin requests waiting for their turn, in ticket order
    LIST_ORDER    = 3'd5   // hash operations waiting for their port's turn, unlinked
  } list_kind_e;

  typedef struct packed {
    list_kind_e        kind;
    logic [MSHR_W-1:0] index;
  } list_id_t;

  // ---------------------------------------------------------------------------
  // Transaction entry kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    KIND_FILL     = 3'd0,
    KIND_COHERENT = 3'd1,
    KIND_HASH     = 3'd2,
    KIND_ALLOC    = 3'd3,
    KIND_IO       = 3'd4,
    KIND_MAINT    = 3'd5,
    KIND_ATOMIC   = 3'd6
  } entry_kind_e;

  // ---------------------------------------------------------------------------
  // Request classes, by their use of data slots and response slots
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CLS_LINE   = 2'd0,  // coherent request or one answered ERROR
    CLS_PROBE  = 2'd1,  // bucket pass without a write
    CLS_ATOMIC = 2'd2,
    CLS_UPDATE = 2'd3   // bucket pass that may rewrite its bucket
  } req_class_e;

  // Hash operations and atomics come from engine ports only.
  function automatic req_class_e req_class(logic from_engine, iv_opcode_e opcode);
    req_class_e cls;
    cls = CLS_LINE;
    if (from_engine && is_hash_op(opcode)) cls = (opcode == OP_PROBE) ? CLS_PROBE : CLS_UPDATE;
    if (from_engine && opcode == OP_ATOMIC) cls = CLS_ATOMIC;
    return cls;
  endfunction

  // ---------------------------------------------------------------------------
  // Chain walk state, carried by the flit and parked with it
  // ---------------------------------------------------------------------------
  // Pin turn tickets. At most one ticket per replay slot is waiting, and the
  // holder may be in flight besides.
  localparam int PIN_TICKET_W = RB_W + 1;

  // steps of a walk: reading the chain, writing the free slot found earlier,
  // installing a new overflow bucket and linking the tail to it
  typedef enum logic [1:0] {
    STEP_WALK    = 2'd0,
    STEP_REVISIT = 2'd1,
    STEP_ALLOC   = 2'd2,
    STEP_LINK    = 2'd3
  } walk_step_e;

  typedef struct packed {
    logic                     counted;         // an insert or upsert counted as unfinished
    logic                     waited;          // held at its arrival, not counted yet
    logic                     pin_pass;        // a flagged probe back at the bucket it hit
    logic                     hashing;         // holds a HASH entry and its chain lock
    logic [MSHR_W-1:0]        entry;
    logic [LINE_ADDR_W-1:0]   head;
    logic [CHAIN_LIMIT_W-1:0] depth;           // buckets passed before this one
    walk_step_e               step;
    logic [LINE_ADDR_W-1:0]   other;           // tail line to link, or the new bucket
    logic                     free_valid;      // first free slot in walk order
    logic [LINE_ADDR_W-1:0]   free_line;
    logic [BKT_SLOT_W-1:0]    free_slot;
    logic                     rewrite;         // back at a bucket it must write, with write slots
    logic [MSHR_W-1:0]        alloc_ticket;    // counting order of the bank's inserts and upserts
    logic                     alloc_resolved;  // has taken its overflow line or TABLE_FULL
    logic                     alloc_wait;      // needs a line and waits for every older ticket
    logic                     pin_ticketed;    // a pin request that holds a turn ticket
    logic [PIN_TICKET_W-1:0]  pin_ticket;
  } walk_t;

  localparam int WALK_W = $bits(walk_t);

  // A later bucket pass of an update claims no rewrite slots. A pass that then
  // finds it must write comes back to the bucket once, with them.
  function automatic req_class_e pass_class(req_class_e cls, logic hashing, walk_step_e step,
                                            logic rewrite);
    if (cls == CLS_UPDATE && hashing && step == STEP_WALK && !rewrite) return CLS_PROBE;
    return cls;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline flit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bank_op_e                op;
    logic                    replay;       // came from the replay buffer
    logic [RB_W-1:0]         slot;         // its replay slot
    list_id_t                list;         // the list it is the head of
    logic                    token;        // head of its own entry's lock list
    logic                    pair;         // first flit of a two-beat message
    logic                    follower;     // second flit of a two-beat message
    logic                    last_flit;    // ends the replayed message
    logic [BEAT_COUNT_W-1:0] rsp_credits;  // response beats reserved at issue
    logic                    new_slot;     // replay slot reserved at issue
    logic [MSHR_W-1:0]       entry;        // drain, snoop data write, token
    logic [WAY_W-1:0]        way;          // drain and tag fix
    logic [SET_W-1:0]        set;
    logic [LINE_ADDR_W-1:0]  line;
    walk_t                   walk;
    iv_req_beat_t            req;
  } bank_flit_t;

  // ---------------------------------------------------------------------------
  // Decide stage to transaction table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    // lists
    logic                   pop;           // head of from_list leaves it
    list_id_t               from_list;
    logic                   push;          // flit parks at the tail of to_list
    list_id_t               to_list;
    logic                   new_slot;      // flit is written into a fresh slot
    logic                   slot_valid_replay;  // flit came from its own replay slot
    logic                   push_new;      // push of a new flit, free of the victim
    logic                   push_front;    // a walk parks ahead of its own entry's waiters
    logic [RB_W-1:0]        slot;          // its slot when already parked
    logic                   release_list;  // replayed message has passed
    logic                   stay;          // replayed head waits in place
    // entries
    logic                   alloc;         // take a free entry or convert the token's
    logic [MSHR_W-1:0]      entry;
    entry_kind_e            kind;
    logic [LINE_ADDR_W-1:0] line;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
    logic                   victim_valid;
    logic [LINE_ADDR_W-1:0] victim_line;
    logic                   job;
    iv_snoop_e              job_kind;
    logic [MAX_PORTS-1:0]   job_targets;
    logic                   wb_alloc;
    logic [WB_W-1:0]        wb;
    logic                   wb_dirty;
    logic                   consume_done;  // token applied its job outcome
    logic                   prefetch;      // fill opened by a prefetch
    // bucket pass lock of a HASH entry, on the flit's line and set
    logic                   pass_lock;
    logic [MSHR_W-1:0]      pass_entry;
    logic [WAY_W-1:0]       pass_way;
    logic                   arm_later;     // a victim moves out before the job starts
    logic                   own;           // a walk converts its own HASH entry
    // an order list waiter launched by the end of a guard, or once the
    // youngest order waiter ahead of it on its line has been launched
    logic                   guard_wait;
    logic [GUARD_W-1:0]     guard_slot;
    logic                   follow_wait;
  } b3_cmd_t;

  // ---------------------------------------------------------------------------
  // Data array operation, from the decide stage
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DEST_NONE = 2'd0,
    DEST_RSP  = 2'd1,
    DEST_WB   = 2'd2,
    DEST_RMW  = 2'd3   // bucket pass or atomic
  } data_dest_e;

  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic                    from_fill;  // write data comes from the fill buffer
    logic                    poison;     // write the poison pattern
    logic                    single;     // one beat only, an atomic
    logic                    beat;       // that beat
    logic [WORD_INDEX_W-1:0] word;       // the atomic's word in the beat
    logic [SET_W-1:0]        set;
    logic [WAY_W-1:0]        way;
    logic [MSHR_W-1:0]       entry;
    data_dest_e              dest;
    logic [WB_W-1:0]         wb;
    logic [MSHR_W-1:0]       wb_entry;   // entry whose victim is moved
    logic [LINE_ADDR_W-1:0]  line;       // line moved or answered, for error events
  } data_op_t;

  typedef struct packed {
    logic                   valid;
    logic                   two_beats;
    logic                   with_data;
    logic [LINE_ADDR_W-1:0] line;
    iv_rsp_beat_t           beat;       // header, data filled in later
  } rsp_op_t;

  // B3 outcome of a request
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

endpackage
