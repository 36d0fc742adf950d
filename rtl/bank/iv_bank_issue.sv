// -----------------------------------------------------------------------------
// iv_bank_issue.sv : B0 issue select and slot reservation
// -----------------------------------------------------------------------------

module iv_bank_issue
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_BANKS = 8,
    parameter int NUM_SETS  = 256,
    parameter int IN_DEPTH  = 4,
    parameter int RSP_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // new requests
    input  logic                                  in_valid,
    input  iv_req_beat_t                          in_head,
    input  logic         [$clog2(IN_DEPTH+1)-1:0] in_count,
    output logic                                  in_pop,

    // fill drains and snoop data writes
    input  logic                       drain_valid,
    input  bank_op_e                   drain_op,
    input  logic     [     MSHR_W-1:0] drain_entry,
    input  logic     [      WAY_W-1:0] drain_way,
    input  logic     [LINE_ADDR_W-1:0] drain_line,
    output logic                       drain_take,

    // tag repair request from the decide stage
    input logic                   tagfix_req,
    input logic [LINE_ADDR_W-1:0] tagfix_line,
    input logic [      WAY_W-1:0] tagfix_way,
    input logic                   tagfix_done,

    // scrub steps
    input  logic                   scrub_valid,
    input  logic [LINE_ADDR_W-1:0] scrub_line,
    input  logic [      WAY_W-1:0] scrub_way,
    output logic                   scrub_take,

    // sweep steps
    input  logic       sweep_valid,
    input  bank_flit_t sweep_flit,
    output logic       sweep_take,

    // prefetches from the memory unit
    input  logic                   pf_valid,
    input  logic [LINE_ADDR_W-1:0] pf_line,
    output logic                   pf_ready,

    // replays and completions
    input  logic       rp_valid,
    input  bank_flit_t rp_flit,
    output logic       rp_take,

    // chain walks to their next bucket
    input  logic                rc_valid,
    input  bank_flit_t          rc_flit,
    output logic                rc_take,
    input  logic [RC_CNT_W-1:0] hash_live,

    // parking space and response queue
    input  logic                  [RB_W:0] rb_free,
    input  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_credits,
    output logic        [BEAT_COUNT_W-1:0] rsp_reserve,

    // lookup read
    output logic                        rd_en,
    output logic [$clog2(NUM_SETS)-1:0] rd_set,

    // stage B1
    output logic       b1_valid,
    output bank_flit_t b1_flit,
    input  logic       b2_new,
    input  logic       b3_new
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 1);

  typedef logic [HORIZON-1:0] slots_t;

  slots_t                       data_busy_q;
  slots_t                       tagw_busy_q;
  slots_t                       rsp_busy_q;
  slots_t                       commit_busy_q;
  slots_t                       data_claim;
  slots_t                       tagw_claim;
  slots_t                       rsp_claim;
  slots_t                       commit_claim;

  logic                         follower_queue_q;
  logic                         follower_replay_q;

  logic                         tagfix_pending_q;
  logic       [LINE_ADDR_W-1:0] tagfix_line_q;
  logic       [      WAY_W-1:0] tagfix_way_q;
  logic                         tagfix_issued_q;

  logic                         data_free;
  logic                         tag_read_free;
  logic                         tag_write_free;
  logic       [         RB_W:0] rb_reserved;
  logic                         new_pair;
  logic       [         RB_W:0] new_need;

  logic                         pick_follow_queue;
  logic                         pick_follow_replay;
  logic                         pick_drain;
  logic                         pick_tagfix;
  logic                         pick_scrub;
  logic                         pick_sweep;
  logic                         pick_replay;
  logic                         pick_recirc;
  logic                         pick_new;
  logic                         pick_prefetch;

  bank_flit_t                   flit;
  logic                         issue;
  logic                         uses_data;
  logic                         writes_tag;
  logic                         reads_tag;

  // ---------------------------------------------------------------------------
  // Reservation table
  // ---------------------------------------------------------------------------
  // Each request class claims its data-array slots, its response push slots
  // and its commit slot at fixed offsets from issue. A request that parks
  // leaves its claims unused, so no other operation ever meets it there.
  function automatic slots_t slot(int offset);
    return slots_t'(1) << offset;
  endfunction

  function automatic slots_t data_mask(req_class_e cls);
    unique case (cls)
      // An atomic that misses moves a dirty victim in two beats, so it holds
      // both read slots although a hit reads one beat.
      CLS_ATOMIC: return slot(DATA_OFFSET) | slot(DATA_OFFSET + 1) | slot(ATOMIC_WRITE_OFFSET);
      CLS_UPDATE: return slot(DATA_OFFSET) | slot(DATA_OFFSET + 1) | slot(HASH_WRITE_OFFSET) |
          slot(HASH_WRITE_OFFSET + 1);
      default:    return slot(DATA_OFFSET) | slot(DATA_OFFSET + 1);
    endcase
  endfunction

  function automatic slots_t rsp_mask(req_class_e cls);
    unique case (cls)
      CLS_PROBE, CLS_UPDATE: return slot(HASH_DEC_OFFSET);
      CLS_ATOMIC: return slot(ATOMIC_RSP_OFFSET);
      default:    return slot(LINE_RSP_OFFSET) | slot(LINE_RSP_OFFSET + 1);
    endcase
  endfunction

  function automatic slots_t commit_mask(req_class_e cls);
    unique case (cls)
      CLS_PROBE, CLS_UPDATE: return slot(HASH_DEC_OFFSET);
      default:   return slot(COMMIT_OFFSET);
    endcase
  endfunction

  function automatic logic is_hash_class(req_class_e cls);
    return (cls == CLS_PROBE) || (cls == CLS_UPDATE);
  endfunction

  function automatic logic request_free(req_class_e cls, slots_t data_q, slots_t rsp_q,
                                        slots_t commit_q);
    return ((data_q & data_mask(cls)) == '0) && ((rsp_q & rsp_mask(cls)) == '0) &&
        ((commit_q & commit_mask(cls)) == '0);
  endfunction

  // Every host write holds the late write slots of a partial merge, because
  // whether it merges is known only at decide.
  function automatic slots_t io_mask(logic [SRC_W-1:0] src, iv_opcode_e opcode);
    if (src == SRC_IO && opcode == OP_IO_WRITE) begin
      return slot(IO_WRITE_OFFSET) | slot(IO_WRITE_OFFSET + 1);
    end
    return '0;
  endfunction

  req_class_e                         new_class;
  req_class_e                         replay_class;
  req_class_e                         recirc_class;
  req_class_e                         flit_class;
  logic                               new_free;
  logic                               replay_free;
  logic                               recirc_free;
  logic                               prefetch_free;
  logic       [           RC_CNT_W:0] hash_pipe;
  logic       [HASH_ISSUE_STAGES-1:0] hash_stage_q;
  logic                               hash_room;
  logic                               is_hash_flit;
  logic                               replay_room;
  logic                               new_room;
  logic                               scrub_free;

  assign new_class    = req_class(in_head.src < SRC_W'(NUM_PORTS), in_head.opcode);
  assign replay_class = pass_class(req_class(rp_flit.req.src < SRC_W'(NUM_PORTS),
                                            rp_flit.req.opcode), rp_flit.walk.hashing,
                                  rp_flit.walk.step, rp_flit.walk.rewrite);
  assign recirc_class = pass_class(req_class(rc_flit.req.src < SRC_W'(NUM_PORTS),
                                            rc_flit.req.opcode), rc_flit.walk.hashing,
                                  rc_flit.walk.step, rc_flit.walk.rewrite);
  assign new_free     = request_free(new_class, data_busy_q, rsp_busy_q, commit_busy_q) &&
      ((data_busy_q & io_mask(in_head.src, in_head.opcode)) == '0);
  assign replay_free  = rp_flit.follower ||
      (request_free(replay_class, data_busy_q, rsp_busy_q, commit_busy_q) &&
      ((data_busy_q & io_mask(rp_flit.req.src, rp_flit.req.opcode)) == '0));
  assign recirc_free  = request_free(recirc_class, data_busy_q, rsp_busy_q, commit_busy_q);
  assign prefetch_free = request_free(CLS_LINE, data_busy_q, rsp_busy_q, commit_busy_q);

  assign data_free      = !data_busy_q[DATA_OFFSET] && !data_busy_q[DATA_OFFSET+1];
  assign tag_read_free  = !tagw_busy_q[0];
  assign tag_write_free = !tagw_busy_q[TAGW_OFFSET];

  // A bucket pass holds a recirculation slot from issue until it is decided
  // or its next pass issues, so the buffer can never overflow.
  assign hash_pipe = (RC_CNT_W + 1)'(hash_live) + (RC_CNT_W + 1)'($countones(hash_stage_q));
  assign hash_room = hash_pipe < (RC_CNT_W + 1)'(RC_DEPTH);

  assign replay_room = !is_hash_class(replay_class) || rp_flit.follower || hash_room;
  assign new_room    = !is_hash_class(new_class) || hash_room;
  assign scrub_free  = (data_busy_q & data_mask(CLS_UPDATE)) == '0;

  always_comb begin
    data_claim   = '0;
    tagw_claim   = '0;
    rsp_claim    = '0;
    commit_claim = '0;
    if (issue && uses_data) begin
      if (flit.op == BOP_REQ) begin
        data_claim   = data_mask(flit_class) | io_mask(flit.req.src, flit.req.opcode);
        rsp_claim    = rsp_mask(flit_class);
        commit_claim = commit_mask(flit_class);
      end else if (flit.op == BOP_SCRUB) begin
        data_claim = data_mask(CLS_UPDATE);
      end else begin
        data_claim = data_mask(CLS_LINE);
      end
    end
    if (issue && writes_tag) tagw_claim[TAGW_OFFSET] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_busy_q   <= '0;
      tagw_busy_q   <= '0;
      rsp_busy_q    <= '0;
      commit_busy_q <= '0;
      hash_stage_q  <= '0;
    end else begin
      data_busy_q   <= (data_busy_q | data_claim) >> 1;
      tagw_busy_q   <= (tagw_busy_q | tagw_claim) >> 1;
      rsp_busy_q    <= (rsp_busy_q | rsp_claim) >> 1;
      commit_busy_q <= (commit_busy_q | commit_claim) >> 1;
      hash_stage_q  <= {hash_stage_q[HASH_ISSUE_STAGES-2:0], issue && is_hash_flit};
    end
  end

  // ---------------------------------------------------------------------------
  // Parking space
  // ---------------------------------------------------------------------------
  // New flits in B1 to B3 may each still take a replay slot at decide.
  assign rb_reserved = (RB_W + 1)'(b1_valid && b1_flit.new_slot) + (RB_W + 1)'(b2_new) +
      (RB_W + 1)'(b3_new) + (RB_W + 1)'(hash_live);
  assign new_pair = !in_head.last;
  assign new_need = new_pair ? (RB_W + 1)'(2) : (RB_W + 1)'(1);

  // ---------------------------------------------------------------------------
  // Tag repair request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tagfix_pending_q <= 1'b0;
      tagfix_issued_q  <= 1'b0;
      tagfix_line_q    <= '0;
      tagfix_way_q     <= '0;
    end else begin
      if (tagfix_done) begin
        tagfix_pending_q <= 1'b0;
        tagfix_issued_q  <= 1'b0;
      end else if (pick_tagfix) begin
        tagfix_issued_q <= 1'b1;
      end else if (tagfix_req && !tagfix_pending_q) begin
        tagfix_pending_q <= 1'b1;
        tagfix_line_q    <= tagfix_line;
        tagfix_way_q     <= tagfix_way;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch holding register
  // ---------------------------------------------------------------------------
  // The ready is registered so no issue decision reaches the memory unit in
  // the same cycle. A held prefetch waits for a free lookup slot.
  logic                   prefetch_held;
  logic [LINE_ADDR_W-1:0] prefetch_line;

  assign pf_ready = !prefetch_held;

  always_ff @(posedge clk) begin
    if (!rst_n) prefetch_held <= 1'b0;
    else if (!prefetch_held) prefetch_held <= pf_valid;
    else if (pick_prefetch) prefetch_held <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!prefetch_held && pf_valid) prefetch_line <= pf_line;
  end

  // ---------------------------------------------------------------------------
  // Source select in fixed priority
  // ---------------------------------------------------------------------------
  // The second flit of a two-beat message always issues in the cycle after
  // its first, so its data reaches the array in the slot the first reserved.
  always_comb begin
    logic blocked;
    pick_follow_queue  = 1'b0;
    pick_follow_replay = 1'b0;
    pick_drain         = 1'b0;
    pick_tagfix        = 1'b0;
    pick_scrub         = 1'b0;
    pick_sweep         = 1'b0;
    pick_replay        = 1'b0;
    pick_recirc        = 1'b0;
    pick_new           = 1'b0;
    pick_prefetch      = 1'b0;
    blocked            = 1'b0;

    if (follower_queue_q) begin
      pick_follow_queue = 1'b1;
      blocked           = 1'b1;
    end else if (follower_replay_q) begin
      pick_follow_replay = 1'b1;
      blocked            = 1'b1;
    end

    // fill drains and snoop data writes
    if (!blocked && drain_valid && data_free &&
        (drain_op == BOP_SNPWR || (tag_read_free && tag_write_free))) begin
      pick_drain = 1'b1;
      blocked    = 1'b1;
    end

    // transaction replays and completions
    if (!blocked && rp_valid && data_free && tag_read_free &&
        rsp_credits >= RSP_CNT_W'(RSP_BEATS_LINE) && replay_free && replay_room) begin
      pick_replay = 1'b1;
      blocked     = 1'b1;
    end

    // chain walks, which already hold their response credit
    if (!blocked && rc_valid && tag_read_free && recirc_free) begin
      pick_recirc = 1'b1;
      blocked     = 1'b1;
    end

    // tag repair and maintenance steps
    if (!blocked && tagfix_pending_q && !tagfix_issued_q && tag_read_free && tag_write_free) begin
      pick_tagfix = 1'b1;
      blocked     = 1'b1;
    end
    if (!blocked && scrub_valid && tag_read_free && scrub_free) begin
      pick_scrub = 1'b1;
      blocked    = 1'b1;
    end
    if (!blocked && sweep_valid && data_free && tag_read_free && tag_write_free) begin
      pick_sweep = 1'b1;
      blocked    = 1'b1;
    end

    // new requests
    if (!blocked && init_done && in_valid && data_free && tag_read_free &&
        rsp_credits >= RSP_CNT_W'(RSP_BEATS_LINE) && (rb_free >= rb_reserved + new_need) &&
        (!new_pair || in_count >= 2) && new_free && new_room) begin
      pick_new = 1'b1;
      blocked  = 1'b1;
    end

    // prefetches
    if (!blocked && init_done && prefetch_held && tag_read_free && prefetch_free) begin
      pick_prefetch = 1'b1;
    end
  end

  assign issue      = pick_follow_queue || pick_follow_replay || pick_drain || pick_tagfix ||
      pick_scrub || pick_replay || pick_recirc || pick_new || pick_prefetch || pick_sweep;
  assign in_pop     = pick_new || pick_follow_queue;
  assign rp_take    = pick_replay || pick_follow_replay;
  assign drain_take = pick_drain;
  assign rc_take    = pick_recirc;
  assign scrub_take = pick_scrub;
  assign sweep_take = pick_sweep;

  // ---------------------------------------------------------------------------
  // Issued flit
  // ---------------------------------------------------------------------------
  always_comb begin
    flit      = '0;
    flit.op   = BOP_NONE;
    flit.list = '0;
    if (pick_follow_replay || pick_replay) begin
      flit = rp_flit;
    end else if (pick_recirc) begin
      flit = rc_flit;
    end else if (pick_new || pick_follow_queue) begin
      flit.op        = BOP_REQ;
      flit.new_slot  = 1'b1;
      flit.pair      = pick_new && new_pair;
      flit.follower  = pick_follow_queue;
      flit.last_flit = in_head.last;
      flit.req       = in_head;
      flit.line      = in_head.line;
    end else if (pick_drain) begin
      flit.op    = drain_op;
      flit.entry = drain_entry;
      flit.way   = drain_way;
      flit.line  = drain_line;
    end else if (pick_tagfix) begin
      flit.op   = BOP_TAGFIX;
      flit.way  = tagfix_way_q;
      flit.line = tagfix_line_q;
    end else if (pick_scrub) begin
      flit.op   = BOP_SCRUB;
      flit.way  = scrub_way;
      flit.line = scrub_line;
    end else if (pick_sweep) begin
      flit = sweep_flit;
    end else if (pick_prefetch) begin
      flit.op         = BOP_REQ;
      flit.last_flit  = 1'b1;
      flit.req.src    = SRC_PREFETCH;
      flit.req.opcode = OP_PREFETCH;
      flit.req.line   = prefetch_line;
      flit.req.last   = 1'b1;
      flit.line       = prefetch_line;
    end
    flit.set = SET_W'(flit.line[BANK_BITS+:SET_BITS]);

    // a one-flit request may answer with a line, a two-flit one with one beat
    flit.rsp_credits = RSP_BEATS_NONE;
    if (flit.op == BOP_REQ && !flit.follower && !pick_prefetch) begin
      flit.rsp_credits = flit.pair ? RSP_BEATS_ONE : RSP_BEATS_LINE;
    end
    if (pick_recirc) flit.rsp_credits = RSP_BEATS_ONE;
  end

  assign flit_class   = pass_class(req_class(flit.req.src < SRC_W'(NUM_PORTS), flit.req.opcode),
                                   flit.walk.hashing, flit.walk.step, flit.walk.rewrite);
  assign is_hash_flit = (flit.op == BOP_REQ) && !flit.follower && is_hash_class(flit_class);

  assign uses_data   = (flit.op != BOP_NONE && flit.op != BOP_TAGFIX && !flit.follower);
  assign writes_tag  = (flit.op == BOP_DRAIN || flit.op == BOP_TAGFIX || flit.op == BOP_SWEEP);
  assign reads_tag   = (flit.op == BOP_REQ && !flit.follower) || flit.op == BOP_SCRUB || writes_tag;
  // a walk's next pass keeps the credit its first pass reserved
  assign rsp_reserve = (issue && !pick_recirc) ? flit.rsp_credits : '0;

  assign rd_en       = issue && reads_tag;
  assign rd_set      = flit.set[SET_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Two-beat messages and stage register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follower_queue_q  <= 1'b0;
      follower_replay_q <= 1'b0;
      b1_valid          <= 1'b0;
      b1_flit           <= '0;
    end else begin
      follower_queue_q  <= pick_new && new_pair;
      follower_replay_q <= pick_replay && rp_flit.pair;
      b1_valid          <= issue;
      b1_flit           <= flit;
    end
  end

endmodule
