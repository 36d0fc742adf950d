// -----------------------------------------------------------------------------
// iv_bank_decide_outcome.sv : B3 outcome of a request
// -----------------------------------------------------------------------------

module iv_bank_decide_outcome
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    localparam int COUNT_W = $clog2(MAX_MSHRS + 1)
) (
    output action_e                                      action,
    output logic         [    MSHR_W-1:0]                alloc_entry,
    input  logic                                         alloc_hold,
    output logic                                         alloc_miss,
    input  logic                                         alloc_step,
    input  logic                                         alloc_turn_park,
    input  logic                                         applied,
    output logic                                         arrival,
    output logic                                         atomic_go,
    // the outcome reads a few fields of the shared flit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_flit_t                                   b3_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         b3_hit,
    output logic                                         bucket_alloc,
    input  logic         [NUM_TABLES-1:0][  COUNT_W-1:0] counted_now,
    // the outcome reads a few fields of the directory decision
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_dir_out_t                                  dir_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         entry_spare,
    input  logic         [    MSHR_W-1:0]                free_entry,
    input  logic                                         free_valid,
    input  logic                                         from_engine,
    output logic                                         held,
    input  logic         [   MSHR_W+RB_W:0]                held_count,
    input  logic                                         hit_double,
    output logic                                         hit_write,
    input  logic                                         image_room,
    input  logic                                         io_full,
    output logic                                         io_launch,
    output logic                                         io_merge_wait,
    input  logic                                         is_atomic,
    input  logic                                         is_io_write,
    input  logic                                         is_lead,
    input  logic                                         is_prefetch,
    input  logic                                         is_probe,
    input  logic                                         is_update,
    input  logic                                         line_op,
    input  logic         [    MSHR_W-1:0]                lock_entry,
    input  logic                                         locked,
    input  logic                                         no_fetch,
    input  logic                                         own_walk,
    input  list_id_t                                     park_list,
    input  logic                                         park_match,
    output list_id_t                                     park_to,
    output logic                                         passes,
    output logic                                         pin_pass,
    input  logic                                         pin_turn_wait,
    input  logic                                         pin_write,
    input  logic                                         prefetch_fill,
    output logic                                         recall,
    // the outcome reads the opcode and flags of the request
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_req_beat_t                                 req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         res_hash_match,
    output logic                                         respond_data,
    output logic                                         respond_write,
    output logic                                         responds,
    output iv_result_e                                   result,
    input  logic                                         reuse,
    input  logic                                         supported,
    output logic                                         update_alloc,
    output logic                                         update_go,
    input  logic                                         victim_any,
    input  logic                                         victim_wb,
    input  logic                                         walk_lock,
    input  logic         [    MSHR_W-1:0]                way_owner,
    input  logic                                         way_owner_valid,
    input  logic                                         wb_free_valid,
    input  logic                                         wb_holds,
    output logic                                         yield
);

  // ===========================================================================
  // Outcome
  // ===========================================================================
  // Whether the flit responds, and whether a hit rewrites its way, are formed
  // apart from the victim choice so that the response, the state write and
  // the list push do not wait for it.
  logic lead_clear;
  logic pin_probe;
  logic order_waits;
  logic count_full;
  logic hit_entry;
  logic clean_hit;
  logic counted;
  logic io_alloc;
  logic io_merge;
  logic handover;
  logic walk_retry;

  assign handover   = own_walk && b3_flit.token && (b3_flit.entry != b3_flit.walk.entry);
  assign lead_clear = is_lead && supported && !park_match && !locked && !held &&
      !alloc_turn_park && !pin_turn_wait;
  assign recall     = lead_clear && b3_hit && hit_double;

  // A walk serves every bucket, and every fill, recall or new bucket on the
  // way, with its own HASH entry, which keeps the chain lock meanwhile.
  // A walk that replays at the head of another entry's lock list may pass
  // that lock for a bucket pass, but its own entry takes the line only after
  // the other one has let it go, so meanwhile it waits on the resource list.
  assign hit_entry = own_walk ? !handover :
      (reuse || (free_valid && (entry_spare || !is_update)));
  assign clean_hit = lead_clear && b3_hit && !hit_double && dir_out.respond;

  // A walk back from the resource list waits there again for another entry's
  // lock on a later bucket. Requests to the line that arrive after it follow
  // it there, so the entry's list drains. On the list, a younger request
  // could follow the walk back each time it left, and the lock would never
  // be released.
  assign walk_retry = own_walk && b3_flit.replay && (b3_flit.list.kind == LIST_RES) &&
      (b3_flit.line != b3_flit.walk.head);

  // A Probe with the pin flag walks under a HASH entry like an update, so
  // each bucket it reads stays locked until it is rejected or pinned.
  assign pin_probe = is_probe && req.pin && from_engine;
  assign pin_pass  = own_walk && b3_flit.walk.pin_pass;
  assign passes    = clean_hit && is_probe && !pin_probe;
  assign atomic_go = clean_hit && is_atomic && hit_entry;

  // An update takes a HASH entry at its first bucket and keeps it to the end.
  // An insert or upsert is counted as unfinished at its first decide, whatever
  // it then waits for, unless it is held there because the free overflow
  // lines do not exceed the older unfinished ones. Allocation and TABLE_FULL
  // then follow acceptance order.
  assign counted = (req.opcode == OP_INSERT) || (req.opcode == OP_UPSERT_ADD);

  // Once one is held, later ones of every table are held behind it, so the
  // allocation tickets follow acceptance order across tables.
  assign order_waits = held_count != '0;
  assign count_full = counted_now[req.table_id] >= COUNT_W'(MAX_MSHRS - 1);
  assign arrival = is_lead && supported && counted && !b3_flit.walk.counted;
  assign held = arrival && (alloc_hold || count_full || (order_waits && !b3_flit.walk.waited));
  assign update_alloc = clean_hit && (is_update || pin_probe) && !own_walk && hit_entry && !held;

  // A walk that finds an older hash operation parked on its bucket for lack
  // of an entry, once its own entry has filled or recalled the bucket, hands
  // the line back: the entry serves the head again and the walk parks on the
  // resource list behind it, so the parked operation reads the bucket first.
  // The pass that pins a flagged probe's bucket never hands it back, because
  // the bucket must not change between its read and the pin.
  assign yield        = clean_hit && (is_update || pin_probe) && own_walk && res_hash_match &&
      (b3_flit.walk.step == STEP_WALK) && !pin_pass;
  assign update_go    = update_alloc || (clean_hit && (is_update || pin_probe) && own_walk &&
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

  // An atomic or bucket update rewrites the hit way, which leaves the line
  // dirty with no copy in any L1.
  assign hit_write = lead_clear && b3_hit && (hit_double ? hit_entry :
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
      end else if (alloc_turn_park) begin
        // a walk waiting for its allocation turn parks in front of its own
        // entry's waiters, holding only its chain lock
        action  = ACT_PARK;
        park_to = '{kind: LIST_LOCK, index: b3_flit.walk.entry};
      end else if (pin_turn_wait) begin
        action  = ACT_PARK;
        park_to = '{kind: LIST_PIN_TURN, index: '0};
      end else if (park_match) begin
        // Only held inserts and upserts wait on the hold list. A request that
        // follows one of them waits on the resource list instead, which every
        // departure from the hold list wakes, so no counted operation ever
        // queues behind a held one that waits for it to finish.
        action = ACT_PARK;
        // Requests behind a pin request that waits for its turn also wait there.
        park_to = (park_list.kind == LIST_HOLD || park_list.kind == LIST_PIN_TURN) ?
        '{kind: LIST_RES, index: '0}
        : park_list;
      end else if (locked) begin
        // A request that meets another walk's lock on a bucket other than its
        // head waits on the resource list, because the entry's own list
        // replays only at the end of the walk. A Probe of the chain there
        // also has the bucket handed back to it.
        action = ACT_PARK;
        park_to = (walk_lock || walk_retry) ?
        '{kind: LIST_RES, index: '0}
        :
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

endmodule
