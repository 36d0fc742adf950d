// -----------------------------------------------------------------------------
// iv_mshr_lists.sv : replay buffer and wait lists
// -----------------------------------------------------------------------------

module iv_mshr_lists
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_MSHRS = 16,
    parameter int RB_SLOTS  = rb_slots(NUM_MSHRS)
) (
    input logic clk,
    input logic rst_n,

    // decide stage
    // the list fields of the command
    /* verilator lint_off UNUSEDSIGNAL */
    input  b3_cmd_t                        cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  iv_req_beat_t                   b3_req,
    input  walk_t                          b3_walk,
    input  logic                           b3_replay,
    // the line the flit parks under (another than its own for a walk that
    // parks to link a new bucket)
    input  logic         [LINE_ADDR_W-1:0] b3_line,
    // the line of the flit behind, and the parked line against it
    input  logic         [LINE_ADDR_W-1:0] next_line,
    input  logic                           b3_line_next,
    // a walk does not wait for the requests parked on its own entry, nor for
    // any request parked on its head, which all came after it took the chain
    input  logic                           b3_skip,
    input  logic                           b3_skip_all,
    input  logic                           b3_skip_res,
    input  list_id_t                       b3_skip_list,
    // a Probe without the pin flag, which reads past pin requests waiting
    // for their turn
    input  logic                           b3_plain_probe,
    // the walk of a flagged Probe, which holds the pin turn
    input  logic                           b3_turn_walk,
    // a WriteBack, atomic or host write, which passes PIN and UNPIN requests
    // waiting for their turn
    input  logic                           b3_writer,
    output logic                           park_match,
    output list_id_t                       park_list,
    // any older request parked on the line, whatever it waits for, and the
    // guard that the youngest of them waits for on the order list
    output logic                           park_any,
    output logic                           park_guard,
    output logic         [      GUARD_W-1:0] park_guard_slot,
    // the youngest of them waits on the order list for anything but a guard
    output logic                           park_order,
    output logic                           res_hash_match,
    // a hash update or flagged Probe waits on the entry's lock list
    output logic         [  NUM_MSHRS-1:0] lock_walker,

    // list state for the transaction table
    // res_event and way_wake carry the events of the previous cycle
    input  logic                 res_event,
    input  logic                 hold_event,
    input  logic                 pin_turn_event,
    // every port's hash operations clear to take effect
    input  logic [MAX_PORTS-1:0][NUM_IDS-1:0] clear,
    // guards in force, and those that order list waiters name
    input  logic [GUARD_SLOTS-1:0] guard_active,
    output logic [GUARD_SLOTS-1:0] guard_waited_on,
    input  logic [NUM_MSHRS-1:0] lock_ready,
    input  logic [NUM_MSHRS-1:0] way_ready,
    input  logic [NUM_MSHRS-1:0] way_wake,
    output logic [NUM_MSHRS-1:0] lock_empty,
    output logic [NUM_MSHRS-1:0] way_empty,
    output logic [NUM_MSHRS-1:0] lock_busy,
    output logic [NUM_MSHRS-1:0] way_busy,
    output logic [NUM_MSHRS-1:0] lock_push,
    output logic [NUM_MSHRS-1:0] way_push,
    output logic [       RB_W:0] rb_free,

    // parked requests, for sweeps
    output logic [   RB_SLOTS-1:0] parked,
    output logic [LINE_ADDR_W-1:0] parked_line [RB_SLOTS],

    // replays into the issue stage
    output logic       rp_valid,
    output bank_flit_t rp_flit,
    input  logic       rp_take
);

  localparam int NUM_LISTS = 2 * NUM_MSHRS + 4;
  localparam int RES_LIST = 2 * NUM_MSHRS;
  localparam int HOLD_LIST = 2 * NUM_MSHRS + 1;
  localparam int PIN_TURN_LIST = 2 * NUM_MSHRS + 2;
  localparam int ORDER_LIST = 2 * NUM_MSHRS + 3;
  localparam int SLOT_BITS = $clog2(RB_SLOTS);
  localparam int SLOT_DEPTH = 1 << SLOT_BITS;

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [NUM_LISTS-1:0] list_set_t;

  // Lists are handled as one-hot selects, so that no list or slot array is
  // indexed past its end and the late target list of decide only meets
  // parallel compares.
  function automatic list_set_t list_select(list_id_t id);
    list_set_t select;
    select = '0;
    case (id.kind)
      LIST_LOCK: for (int owner = 0; owner < NUM_MSHRS; owner++) select[owner] = (id.index == MSHR_W'(owner));
      LIST_WAY:  for (int owner = 0; owner < NUM_MSHRS; owner++) select[NUM_MSHRS+owner] = (id.index == MSHR_W'(owner));
      LIST_HOLD: select[HOLD_LIST] = 1'b1;
      LIST_PIN_TURN: select[PIN_TURN_LIST] = 1'b1;
      LIST_ORDER: select[ORDER_LIST] = 1'b1;
      default:   select[RES_LIST] = 1'b1;
    endcase
    return select;
  endfunction

  function automatic list_id_t list_id(list_set_t select);
    list_id_t id;
    id = '0;
    for (int owner = 0; owner < NUM_MSHRS; owner++) begin
      if (select[owner]) id = '{kind: LIST_LOCK, index: MSHR_W'(owner)};
      if (select[NUM_MSHRS+owner]) id = '{kind: LIST_WAY, index: MSHR_W'(owner)};
    end
    if (select[RES_LIST]) id = '{kind: LIST_RES, index: '0};
    if (select[HOLD_LIST]) id = '{kind: LIST_HOLD, index: '0};
    if (select[PIN_TURN_LIST]) id = '{kind: LIST_PIN_TURN, index: '0};
    if (select[ORDER_LIST]) id = '{kind: LIST_ORDER, index: '0};
    return id;
  endfunction

  // ===========================================================================
  // Slot and list state
  // ===========================================================================
  // Slot arrays have a power-of-two depth. Slots from RB_SLOTS up are never
  // written and stay empty.
  logic      [ SLOT_DEPTH-1:0] slot_valid;
  logic      [ SLOT_DEPTH-1:0] slot_tail;
  logic      [LINE_ADDR_W-1:0] slot_line  [SLOT_DEPTH];
  // slot_line against the decide flit's line
  logic      [ SLOT_DEPTH-1:0] slot_same;
  list_id_t                    slot_list  [SLOT_DEPTH];
  slot_t                       slot_next  [SLOT_DEPTH];
  // older[i][j]: slot i arrived before slot j
  logic      [ SLOT_DEPTH-1:0] older      [SLOT_DEPTH];

  slot_t                       head       [ NUM_LISTS];
  list_set_t                   filled;
  list_set_t                   inflight;
  logic                        res_armed;
  logic                        res_wake_q;
  logic                        rb_taken_q;
  logic                        rb_given_q;
  logic      [         RB_W:0] rb_count;
  logic                        hold_armed;
  logic                        pin_turn_armed;
  logic      [  NUM_MSHRS-1:0] way_armed;

  // ===========================================================================
  // Parked request match
  // ===========================================================================
  // Only requests that arrived before this flit count. The flit follows the
  // youngest of them, so requests to one line keep their arrival order
  // however the older ones move between lists.
  logic      [ SLOT_DEPTH-1:0] same_line;
  logic      [ SLOT_DEPTH-1:0] ahead;
  logic      [ SLOT_DEPTH-1:0] res_hash;
  logic      [ SLOT_DEPTH-1:0] slot_hash;
  logic      [ SLOT_DEPTH-1:0] slot_blocked;
  logic      [ SLOT_DEPTH-1:0] slot_steady;
  logic      [ SLOT_DEPTH-1:0] probe_pass;
  logic      [ SLOT_DEPTH-1:0] slot_pin_op;
  logic      [ SLOT_DEPTH-1:0] slot_side;
  logic      [ SLOT_DEPTH-1:0] slot_walker;
  logic      [ SLOT_DEPTH-1:0] writer_pass;
  logic      [ SLOT_DEPTH-1:0] youngest;
  slot_t                       own_slot;

  assign own_slot = cmd.slot[SLOT_BITS-1:0];

  // A plain Probe reads past a pin request waiting for its turn, and past a
  // request behind one that changes no data. Its answer is the same on either
  // side of them, so it does not wait for the pin turn.
  for (genvar i = 0; i < SLOT_DEPTH; i++) begin : g_pass
    assign probe_pass[i] = b3_plain_probe && (slot_list[i].kind == LIST_PIN_TURN ||
        (slot_blocked[i] && slot_steady[i]));
  end

  // A write passes a waiting PIN or UNPIN, whose outcome does not depend on
  // the data, so the Probes behind it are not held behind the pin turn.
  for (genvar i = 0; i < SLOT_DEPTH; i++) begin : g_write_pass
    assign writer_pass[i] = b3_writer && slot_list[i].kind == LIST_PIN_TURN && slot_pin_op[i];
  end

  // The walk of a flagged Probe holds the pin turn, so every blocked flit
  // waits for a younger waiter and was accepted after the walk. The walk
  // reads the bucket before it and never hands the bucket back to it, or it
  // would wait for its own turn.
  for (genvar i = 0; i < SLOT_DEPTH; i++) begin : g_match
    assign same_line[i] = slot_valid[i] && slot_same[i];
    assign ahead[i]     = same_line[i] && (!b3_replay || older[i][own_slot]) &&
        !(b3_skip && slot_list[i] == b3_skip_list) && !b3_skip_all &&
        !(b3_skip_res && (slot_list[i].kind == LIST_RES ||
        slot_list[i].kind == LIST_PIN_TURN || slot_list[i].kind == LIST_ORDER)) &&
        !probe_pass[i] && !writer_pass[i];
    assign youngest[i]  = ahead[i] && ((ahead & older[i]) == '0);
    assign res_hash[i]  = same_line[i] && (!b3_replay || older[i][own_slot]) && !b3_skip_all &&
        slot_hash[i] && slot_list[i].kind == LIST_RES && !(b3_turn_walk && slot_blocked[i]);
  end

  assign res_hash_match = |res_hash;

  always_comb begin
    park_any = 1'b0;
    for (int i = 0; i < SLOT_DEPTH; i++) begin
      if (same_line[i] && (!b3_replay || older[i][own_slot])) park_any = 1'b1;
    end
  end

  // A walk parked in front of its own list for a bucket other than its head
  // leaves that list long before the walk ends, and its waiters replay only
  // at the end. A request that follows such a walk waits on the resource
  // list instead, which the walk wakes as it leaves.
  always_comb begin
    park_match = |ahead;
    park_list  = '0;
    for (int i = 0; i < SLOT_DEPTH; i++) begin
      if (youngest[i]) park_list = park_list | slot_list[i];
    end
    if ((youngest & slot_side) != '0) park_list = '{kind: LIST_RES, index: '0};
  end

  // ===========================================================================
  // List update
  // ===========================================================================
  logic                       res_pop;
  logic                       hold_leave;
  logic                       hold_clear_rise;
  logic                       pin_turn_leave;
  logic                       do_pop;
  logic                       do_push;
  list_set_t                  pop_select;
  list_set_t                  push_select;
  slot_t                      free_slot;
  slot_t                      push_slot;
  logic                       rb_write;
  logic                       rb_free_any;
  logic                       rb_store;
  logic      [SLOT_DEPTH-1:0] push_onehot;
  logic      [SLOT_DEPTH-1:0] new_onehot;
  logic      [  RB_SLOTS-1:0] restore_onehot;
  logic      [SLOT_DEPTH-1:0] tail_hit;
  logic                       own_tail;
  logic                       link_valid_q;
  list_id_t                   link_list_q;
  slot_t                      link_slot_q;

  always_comb begin
    free_slot = '0;
    for (int i = RB_SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid[i]) free_slot = slot_t'(i);
    end
  end

  // The order list is a set, not a linked list, so it takes no part in the
  // head and tail updates below.
  localparam list_set_t LINKED = ~(list_set_t'(1) << ORDER_LIST);

  logic order_push;
  logic order_leave;

  assign do_pop      = cmd.valid && cmd.pop;
  assign do_push     = cmd.valid && cmd.push;
  assign pop_select  = list_select(cmd.from_list) & LINKED;
  assign push_select = do_push ? (list_select(cmd.to_list) & LINKED) : '0;
  assign order_push  = do_push && (cmd.to_list.kind == LIST_ORDER);
  assign order_leave = do_pop && (cmd.from_list.kind == LIST_ORDER);
  assign push_slot   = cmd.new_slot ? free_slot : own_slot;
  assign rb_write    = cmd.valid && cmd.push_new;
  assign rb_free_any = !(&slot_valid[RB_SLOTS-1:0]);
  // The replay RAM is written like the slot fields below, whether or not the
  // flit parks, because the park is known too late for its write enable. A
  // replayed flit rewrites its own slot, because its walk state may have
  // moved on. A full buffer has no free slot to write.
  assign rb_store    = cmd.valid && (cmd.slot_valid_replay || (cmd.new_slot && rb_free_any));
  assign own_tail    = slot_tail[own_slot] && !tail_hit[own_slot];

  // The slot that is the tail of the target list takes the new link a cycle
  // after the push, because the target list is known late in decide. Until
  // then the list has two tails, and the one just pushed is not the target.
  // The pop and the follower fetch read the pending link through the bypass.
  // The slot fields are written whether or not the flit parks, because the
  // park is known late. The free slot is empty until a new flit takes it, and
  // a replayed flit's own slot is either kept for it or freed, so neither
  // write can change a parked request.
  for (genvar i = 0; i < SLOT_DEPTH; i++) begin : g_push
    if (i < RB_SLOTS) begin : g_used
      assign push_onehot[i]    = do_push && (push_slot == slot_t'(i));
      assign new_onehot[i]     = !slot_valid[i] && (free_slot == slot_t'(i));
      assign restore_onehot[i] = cmd.valid && cmd.slot_valid_replay && (own_slot == slot_t'(i));
      assign tail_hit[i]       = link_valid_q && slot_valid[i] && slot_tail[i] &&
          (slot_list[i] == link_list_q) && (link_slot_q != slot_t'(i));
    end else begin : g_unused
      assign push_onehot[i] = 1'b0;
      assign new_onehot[i]  = 1'b0;
      assign tail_hit[i]    = 1'b0;
    end
  end

  assign lock_push      = push_select[NUM_MSHRS-1:0];
  assign way_push       = push_select[2*NUM_MSHRS-1:NUM_MSHRS];
  assign res_pop        = do_pop && pop_select[RES_LIST];
  assign hold_leave     = do_pop && pop_select[HOLD_LIST];
  assign pin_turn_leave = do_pop && pop_select[PIN_TURN_LIST];

  // ---------------------------------------------------------------------------
  // Replay launch
  // ---------------------------------------------------------------------------
  list_set_t    eligible;
  list_set_t    grant;
  logic [RB_SLOTS-1:0] order_ready;
  slot_t        order_pick;
  logic         launch;
  logic         launch_follower;
  logic         rp_from_ram;
  logic         rp_held;
  bank_flit_t   rp_hold;
  slot_t        rp_slot_q;
  list_id_t     rp_list_q;
  slot_t        read_slot;
  slot_t        grant_head;
  slot_t        grant_front;
  iv_req_beat_t read_req;
  walk_t        read_walk;

  always_comb begin
    eligible = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      eligible[e] = filled[e] && !inflight[e] && lock_ready[e];
      eligible[NUM_MSHRS+e] = filled[NUM_MSHRS+e] && !inflight[NUM_MSHRS+e] &&
          (way_ready[e] || way_armed[e] || way_wake[e]);
    end
    eligible[RES_LIST] = filled[RES_LIST] && !inflight[RES_LIST] &&
        (res_armed || res_wake_q || res_event);
    eligible[HOLD_LIST] = filled[HOLD_LIST] && !inflight[HOLD_LIST] && hold_armed;
    eligible[PIN_TURN_LIST] = filled[PIN_TURN_LIST] && !inflight[PIN_TURN_LIST] &&
        pin_turn_armed;
    eligible[ORDER_LIST] = |order_ready;
  end

  iv_rr_arb #(
      .N(NUM_LISTS)
  ) u_launch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .grant  (grant),
      .advance(launch)
  );

  always_comb begin
    grant_head = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (grant[l] && l != ORDER_LIST) grant_head = grant_head | head[l];
    end
    if (grant[ORDER_LIST]) grant_head = order_pick;
  end

  // the current head of the list a walk parks in front of
  always_comb begin
    grant_front = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (push_select[l]) grant_front = grant_front | head[l];
    end
  end

  // next slot of a list, with the pending link
  slot_t link_next[SLOT_DEPTH];

  for (genvar i = 0; i < SLOT_DEPTH; i++) begin : g_link_next
    assign link_next[i] = tail_hit[i] ? link_slot_q : slot_next[i];
  end

  // A second flit is fetched as its first issues, so it is offered in the
  // next cycle as the issue stage expects.
  assign launch_follower = rp_take && rp_flit.pair;
  assign launch = !launch_follower && (|eligible) && (!rp_valid || rp_take);
  assign read_slot = launch_follower ? link_next[rp_flit.slot[SLOT_BITS-1:0]] : grant_head;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid     <= '0;
      slot_tail      <= '0;
      link_valid_q   <= 1'b0;
      filled         <= '0;
      inflight       <= '0;
      res_armed      <= 1'b0;
      res_wake_q     <= 1'b0;
      hold_armed     <= 1'b0;
      pin_turn_armed <= 1'b0;
      way_armed      <= '0;
      rb_count       <= (RB_W + 1)'(RB_SLOTS);
      rb_taken_q     <= 1'b0;
      rb_given_q     <= 1'b0;
      for (int l = 0; l < NUM_LISTS; l++) head[l] <= '0;
      for (int i = 0; i < SLOT_DEPTH; i++) begin
        slot_next[i] <= '0;
        slot_list[i] <= '0;
        older[i]     <= '0;
      end
    end else begin
      // pop the head of the list the flit was replayed from, which is the
      // flit's own slot
      if (do_pop) begin
        for (int l = 0; l < NUM_LISTS; l++) begin
          if (pop_select[l]) begin
            // a sole member that parks again on its own list stays in it
            if (own_tail && !push_select[l]) filled[l] <= 1'b0;
            else if (!own_tail) head[l] <= link_next[own_slot];
          end
        end
        if (!do_push) slot_valid[own_slot] <= 1'b0;
      end

      // append at the tail of the target list, or at its head for a walk
      // that waits on its own entry
      for (int l = 0; l < NUM_LISTS; l++) begin
        if (push_select[l] && (!filled[l] || cmd.push_front)) begin
          head[l]   <= push_slot;
          filled[l] <= 1'b1;
        end
      end
      link_valid_q <= do_push && !cmd.push_front && !order_push;
      link_list_q  <= cmd.to_list;
      link_slot_q  <= push_slot;
      for (int i = 0; i < RB_SLOTS; i++) begin
        if (tail_hit[i]) begin
          slot_next[i] <= link_slot_q;
          slot_tail[i] <= 1'b0;
        end
        if (push_onehot[i]) begin
          slot_valid[i] <= 1'b1;
          slot_tail[i]  <= !(cmd.push_front && (push_select & filled) != '0) && !order_push;
          slot_list[i]  <= cmd.to_list;
          if (cmd.push_front) slot_next[i] <= grant_front;
        end
      end
      for (int i = 0; i < RB_SLOTS; i++) begin
        for (int j = 0; j < RB_SLOTS; j++) begin
          if (new_onehot[j]) older[i][j] <= slot_valid[i];
          if (new_onehot[i]) older[i][j] <= 1'b0;
        end
      end

      // replay in flight from launch until its last flit passes decide
      inflight <= (inflight & ~((cmd.valid && cmd.release_list) ? pop_select : '0)) |
          (launch ? (grant & LINKED) : '0);

      // The resource list replays once per freed resource or departure. A head
      // that parks again goes to the tail and lets the next one try. Requests
      // that follow a held update or a waiting pin request wait there too, so a
      // departure from the hold or turn list also wakes it. Events and
      // departures are known late in decide, so a wake is registered first and
      // counts as armed a cycle later, which is when the armed flag would have
      // shown it.
      res_wake_q <= (res_pop && !(own_tail && push_select[RES_LIST])) || hold_leave ||
          pin_turn_leave || order_leave;
      if (launch && grant[RES_LIST]) res_armed <= 1'b0;
      else if (res_wake_q || res_event) res_armed <= 1'b1;
      // the hold list replays its head once per finished walk or departure,
      // and once when its port clears it
      if (hold_event || hold_leave || hold_clear_rise) hold_armed <= 1'b1;
      else if (launch && grant[HOLD_LIST]) hold_armed <= 1'b0;
      // the turn list replays its head, the next ticket, once per advance
      if (pin_turn_event) pin_turn_armed <= 1'b1;
      else if (launch && grant[PIN_TURN_LIST]) pin_turn_armed <= 1'b0;

      // a way list also replays once per lock released in its set
      way_armed <= (way_armed | way_wake) & ~(launch ? grant[2*NUM_MSHRS-1:NUM_MSHRS] : '0);

      // slots taken and given back, counted a cycle later off the decide path
      rb_taken_q <= rb_write;
      rb_given_q <= do_pop && !do_push;
      rb_count   <= rb_free;
    end
  end

  // A replayed flit that parks again keeps its slot, and rewrites its line
  // with the one it now parks under. Each slot's line is compared with the
  // line of the flit behind and registered, so the decide flit's line meets
  // no compare. A line written now is compared as it is written.
  for (genvar i = 0; i < SLOT_DEPTH; i++) begin : g_line
    if (i < RB_SLOTS) begin : g_used
      always_ff @(posedge clk) begin
        if (new_onehot[i]) slot_line[i] <= b3_line;
        if (restore_onehot[i]) slot_line[i] <= b3_line;
      end

      always_ff @(posedge clk) begin
        slot_same[i] <= (new_onehot[i] || restore_onehot[i]) ? b3_line_next :
            (slot_line[i] == next_line);
      end
    end else begin : g_unused
      assign slot_line[i] = '0;
      assign slot_same[i] = 1'b0;
    end
  end

  // hash operations among the parked flits
  logic store_hash;

  assign store_hash = is_hash_op(b3_req.opcode);

  // A flit parked behind a pin request that waits for its turn, directly or
  // through other parked flits, is blocked. Only the plain Probe's pass of
  // steady requests reads the flag.
  logic store_blocked;

  assign store_blocked = park_match && (park_list.kind == LIST_PIN_TURN ||
      ((youngest & slot_blocked) != '0));

  // a walk parked in front of its own list away from its head
  logic store_side;

  assign store_side = cmd.valid && cmd.push && cmd.push_front && cmd.to_list.kind == LIST_LOCK &&
      (b3_line != b3_walk.head);

  // requests that leave the line's data as it is
  logic store_steady;

  assign store_steady = (b3_req.opcode == OP_READ_SHARED) || (b3_req.opcode == OP_READ_UNIQUE) ||
      (b3_req.opcode == OP_UPGRADE) || (b3_req.opcode == OP_EVICT) ||
      (b3_req.opcode == OP_PROBE) || (b3_req.opcode == OP_PIN) || (b3_req.opcode == OP_UNPIN) ||
      (b3_req.opcode == OP_IO_READ);

  // hash operations that walk under a HASH entry, all but the plain Probe
  logic store_walker;

  assign store_walker = store_hash && !(b3_req.opcode == OP_PROBE && !b3_req.pin);

  for (genvar i = 0; i < SLOT_DEPTH; i++) begin : g_hash
    if (i < RB_SLOTS) begin : g_used
      always_ff @(posedge clk) begin
        if (new_onehot[i] || restore_onehot[i]) begin
          slot_hash[i]    <= store_hash;
          slot_blocked[i] <= store_blocked;
          slot_steady[i]  <= store_steady;
          slot_pin_op[i]  <= (b3_req.opcode == OP_PIN) || (b3_req.opcode == OP_UNPIN);
          slot_side[i]    <= store_side;
          slot_walker[i]  <= store_walker;
        end
      end
    end else begin : g_unused
      assign slot_hash[i]    = 1'b0;
      assign slot_blocked[i] = 1'b0;
      assign slot_steady[i]  = 1'b0;
      assign slot_pin_op[i]  = 1'b0;
      assign slot_side[i]    = 1'b0;
      assign slot_walker[i]  = 1'b0;
    end
  end

  // An operation that may take an entry over for a walk, found on that
  // entry's lock list. Only the slot registers are read, so the flags settle
  // early in decide.
  always_comb begin
    lock_walker = '0;
    for (int i = 0; i < RB_SLOTS; i++) begin
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (slot_valid[i] && slot_walker[i] && slot_list[i].kind == LIST_LOCK &&
            slot_list[i].index == MSHR_W'(e)) begin
          lock_walker[e] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Order list
  // ===========================================================================
  // A hash operation that is not clear to take effect waits here, holding
  // nothing. It is launched once its port shows it clear, which stays so
  // until it settles, so it never waits here twice and waiters of different
  // ports never wait for each other. A request that meets a guarded line
  // waits here too, and is launched once that guard has ended.
  logic [ RB_SLOTS-1:0] order_launched;
  logic [ RB_SLOTS-1:0] order_member;
  logic [   PORT_W-1:0] order_port     [RB_SLOTS];
  logic [     ID_W-1:0] order_id       [RB_SLOTS];
  logic [ RB_SLOTS-1:0] order_guard;
  logic [ RB_SLOTS-1:0] order_first;
  logic [ RB_SLOTS-1:0] order_ready_q;
  logic [ RB_SLOTS-1:0] order_follow;
  logic [ RB_SLOTS-1:0] follow_seen;
  slot_t                follow_slot    [RB_SLOTS];
  slot_t                park_slot;
  logic [  GUARD_W-1:0] order_slot     [RB_SLOTS];

  // the head of the hold list, cleared by its port
  logic hold_head_clear;
  logic hold_head_clear_q;

  // Clear bit of each slot's operation. Only the ports of the build are
  // decoded, so the tied-off bits of absent ports drive nothing.
  logic [RB_SLOTS-1:0] slot_clear;

  always_comb begin
    for (int i = 0; i < RB_SLOTS; i++) begin
      slot_clear[i] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (order_port[i] == PORT_W'(p)) slot_clear[i] = clear[p][order_id[i]];
      end
      if (order_guard[i]) slot_clear[i] = !guard_active[order_slot[i]];
      if (order_follow[i]) slot_clear[i] = follow_seen[i];
    end
  end

  // A follower is ready once the waiter it follows has been launched or has
  // left, which it records, because the waiter's slot may be taken again.
  always_ff @(posedge clk) begin
    for (int i = 0; i < RB_SLOTS; i++) begin
      if (!rst_n || new_onehot[i] || restore_onehot[i]) begin
        follow_seen[i] <= 1'b0;
      end else if (!(order_member[follow_slot[i]] && !order_launched[follow_slot[i]])) begin
        follow_seen[i] <= 1'b1;
      end
    end
  end

  always_comb begin
    park_guard      = 1'b0;
    park_guard_slot = '0;
    park_order      = 1'b0;
    park_slot       = '0;
    for (int i = 0; i < RB_SLOTS; i++) begin
      if (youngest[i]) park_slot = slot_t'(i);
      if (youngest[i] && order_member[i] && order_guard[i]) begin
        park_guard      = 1'b1;
        park_guard_slot = order_slot[i];
      end
      if (youngest[i] && order_member[i] && !order_guard[i]) park_order = 1'b1;
    end
  end

  always_comb begin
    guard_waited_on = '0;
    for (int i = 0; i < RB_SLOTS; i++) begin
      if (order_member[i] && order_guard[i]) guard_waited_on[order_slot[i]] = 1'b1;
    end
  end

  always_comb begin
    hold_head_clear = 1'b0;
    for (int i = 0; i < RB_SLOTS; i++) begin
      if (head[HOLD_LIST] == slot_t'(i)) hold_head_clear = slot_clear[i];
    end
    hold_head_clear = hold_head_clear && filled[HOLD_LIST];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hold_head_clear_q <= 1'b0;
    else hold_head_clear_q <= hold_head_clear;
  end

  assign hold_clear_rise = hold_head_clear && !hold_head_clear_q;

  for (genvar i = 0; i < RB_SLOTS; i++) begin : g_order
    always_ff @(posedge clk) begin
      if (new_onehot[i] || restore_onehot[i]) begin
        order_port[i] <= b3_req.src[PORT_W-1:0];
        order_id[i]   <= b3_req.id;
        order_slot[i] <= cmd.guard_slot;
        follow_slot[i] <= park_slot;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) order_follow[i] <= 1'b0;
      else if (new_onehot[i] || restore_onehot[i]) order_follow[i] <= cmd.valid && cmd.follow_wait;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) order_guard[i] <= 1'b0;
      else if (new_onehot[i] || restore_onehot[i]) order_guard[i] <= cmd.valid && cmd.guard_wait;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        order_launched[i] <= 1'b0;
      end else if (push_onehot[i] || restore_onehot[i]) begin
        order_launched[i] <= 1'b0;
      end else if (launch && grant[ORDER_LIST] && order_pick == slot_t'(i)) begin
        order_launched[i] <= 1'b1;
      end
    end

    assign order_member[i] = slot_valid[i] && (slot_list[i].kind == LIST_ORDER);
    assign order_ready[i]  = order_member[i] && !order_launched[i] && order_ready_q[i];
  end

  // A waiter's clear bit or guard end is registered before the pick, which
  // keeps the clear bits off the launch path. A waiter stays ready until it
  // is launched, so the added cycle only delays it.
  always_ff @(posedge clk) begin
    for (int i = 0; i < RB_SLOTS; i++) begin
      if (!rst_n) order_ready_q[i] <= 1'b0;
      else order_ready_q[i] <= order_member[i] && !order_launched[i] && slot_clear[i];
    end
  end

  // The oldest ready waiter goes first, so a request that waits for a guard
  // behind another one of its line replays after it.
  always_comb begin
    order_pick = '0;
    for (int i = 0; i < RB_SLOTS; i++) begin
      order_first[i] = order_ready[i];
      for (int j = 0; j < RB_SLOTS; j++) begin
        if (order_ready[j] && older[j][i]) order_first[i] = 1'b0;
      end
      if (order_first[i]) order_pick = slot_t'(i);
    end
  end

  // ===========================================================================
  // Replay buffer storage
  // ===========================================================================
  iv_ram_1r1w #(
      .WIDTH(WALK_W + REQ_W),
      .DEPTH(SLOT_DEPTH)
  ) u_replay_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (launch || launch_follower),
      .raddr(read_slot),
      .rdata({read_walk, read_req}),
      .we   (rb_store),
      .waddr(push_slot),
      .wdata({b3_walk, b3_req})
  );

  // ---------------------------------------------------------------------------
  // Replay offer
  // ---------------------------------------------------------------------------
  // The RAM output is offered the cycle after the read and copied into a
  // holding register if the issue stage does not take it at once.
  bank_flit_t ram_flit;

  always_comb begin
    ram_flit           = '0;
    ram_flit.op        = BOP_REQ;
    ram_flit.replay    = 1'b1;
    ram_flit.slot      = RB_W'(rp_slot_q);
    ram_flit.list      = rp_list_q;
    ram_flit.token     = (rp_list_q.kind == LIST_LOCK);
    ram_flit.entry     = rp_list_q.index;
    ram_flit.pair      = (read_req.beat == 1'b0) && !read_req.last;
    ram_flit.follower  = (read_req.beat == 1'b1);
    ram_flit.last_flit = read_req.last;
    ram_flit.line      = read_req.line;
    ram_flit.walk      = read_walk;
    ram_flit.req       = read_req;
  end

  assign rp_flit = rp_held ? rp_hold : ram_flit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rp_valid    <= 1'b0;
      rp_from_ram <= 1'b0;
      rp_held     <= 1'b0;
      rp_slot_q   <= '0;
      rp_list_q   <= '0;
    end else begin
      if (launch || launch_follower) begin
        rp_valid    <= 1'b1;
        rp_from_ram <= 1'b1;
        rp_held     <= 1'b0;
        rp_slot_q   <= read_slot;
        rp_list_q   <= launch_follower ? rp_flit.list : list_id(grant);
      end else if (rp_take) begin
        rp_valid <= 1'b0;
        rp_held  <= 1'b0;
      end else if (rp_valid && rp_from_ram) begin
        rp_held     <= 1'b1;
        rp_from_ram <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rp_valid && rp_from_ram && !rp_take) rp_hold <= ram_flit;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign rb_free = rb_count - (RB_W + 1)'(rb_taken_q) + (RB_W + 1)'(rb_given_q);

  for (genvar i = 0; i < RB_SLOTS; i++) begin : g_parked
    assign parked[i]      = slot_valid[i];
    assign parked_line[i] = slot_line[i];
  end

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_out
    assign lock_empty[e] = !filled[e];
    assign way_empty[e]  = !filled[NUM_MSHRS+e];
    assign lock_busy[e]  = inflight[e];
    assign way_busy[e]   = inflight[NUM_MSHRS+e];
  end

endmodule
