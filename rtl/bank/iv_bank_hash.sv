// -----------------------------------------------------------------------------
// iv_bank_hash.sv : bucket passes between the bank pipeline and iv_hash
// -----------------------------------------------------------------------------

module iv_bank_hash
  import iv_pkg::*;
  import iv_hash_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_BANKS  = 8,
    parameter int NUM_SETS   = 256
) (
    input logic clk,
    input logic rst_n,

    iv_cfg_if.user cfg,

    // pass launch at decide
    input logic                       launch,
    // the request and set are kept, the other pipeline fields are not
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_flit_t                 launch_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input walk_t                      launch_walk,
    input logic           [WAY_W-1:0] launch_way,
    input iv_pin_status_e             launch_pin_status,

    // bucket beats, read at issue plus 4 and 5
    input logic                      rmw_valid,
    input logic                      rmw_beat,
    input logic [        BEAT_W-1:0] rmw_data,
    input logic [WORDS_PER_BEAT-1:0] rmw_double,

    // answer when the pass is decided
    output logic                      rsp_push,
    output iv_rsp_beat_t              rsp_beat,

    // walks to the next bucket, back into the issue stage
    output logic                      rc_valid,
    output bank_flit_t                rc_flit,
    input  logic                      rc_take,
    output logic       [RC_CNT_W-1:0] hash_live,

    // bucket rewrite at issue plus 10 and 11
    output logic               late_we,
    output logic [  SET_W-1:0] late_set,
    output logic [  WAY_W-1:0] late_way,
    output logic               late_beat,
    output logic [DCODE_W-1:0] late_code,

    // overflow allocation, asked a cycle before the pass is decided
    output logic                   alloc_valid,
    output logic [    TABLE_W-1:0] alloc_table,
    input  logic                   alloc_done,
    input  logic                   alloc_ok,
    input  logic [LINE_ADDR_W-1:0] alloc_line,
    output logic                   finish_valid,
    output logic [    TABLE_W-1:0] finish_table,

    // allocation turns in counting order
    output logic [MSHR_W-1:0] early_ticket,
    input  logic              early_turn,
    output logic              resolve_valid,
    output logic [MSHR_W-1:0] resolve_ticket,

    // pass lock release and the end of a walk
    output logic                   pass_clear,
    output logic [     MSHR_W-1:0] pass_clear_entry,
    output logic                   keep_set,
    output logic [LINE_ADDR_W-1:0] keep_line,
    output logic                   walk_done,
    output logic [     MSHR_W-1:0] walk_done_entry,
    output logic                   walk_done_late,
    output logic [     MSHR_W-1:0] walk_done_late_entry,
    // a flagged probe's walk ends without a pin pass
    output logic                   pin_turn_walk_end,

    // corrupt chain pointer
    output logic          err_valid,
    output iv_err_event_t err_event
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SET_BITS = $clog2(NUM_SETS);

  // ===========================================================================
  // Pass context
  // ===========================================================================
  // The request and walk state of each pass in flight are kept by tag from
  // decide until the pass is decided. At most RC_DEPTH passes are in flight.
  // A pass reaches the hash unit in the stage that reads its last beat, and
  // its first beat is kept from the stage that reads it.
  localparam int PASS_STAGE = HASH_READ_STAGES - 1;
  localparam int LOW_BEAT_STAGE = HASH_READ_STAGES - BEATS_PER_LINE;

  iv_req_beat_t                          ctx_req     [        CTX_TAGS];
  walk_t                                 ctx_walk    [        CTX_TAGS];
  logic           [           SET_W-1:0] ctx_set     [        CTX_TAGS];
  logic           [           WAY_W-1:0] ctx_way     [        CTX_TAGS];
  iv_pin_status_e                        ctx_pin     [        CTX_TAGS];
  logic           [           CTX_W-1:0] next_tag;
  logic           [HASH_READ_STAGES-1:0] stage_valid;
  logic           [           CTX_W-1:0] stage_tag   [HASH_READ_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag    <= '0;
      stage_valid <= '0;
    end else begin
      if (launch) next_tag <= next_tag + 1'b1;
      stage_valid <= {stage_valid[HASH_READ_STAGES-2:0], launch};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0] <= next_tag;
    for (int s = 1; s < HASH_READ_STAGES; s++) stage_tag[s] <= stage_tag[s-1];
    if (launch) begin
      ctx_req[next_tag]  <= launch_flit.req;
      ctx_walk[next_tag] <= launch_walk;
      ctx_set[next_tag]  <= launch_flit.set;
      ctx_way[next_tag]  <= launch_way;
      ctx_pin[next_tag]  <= launch_pin_status;
    end
  end

  // ===========================================================================
  // Bucket assembly
  // ===========================================================================
  logic [        BEAT_W-1:0] low_data;
  logic [WORDS_PER_BEAT-1:0] low_double;

  always_ff @(posedge clk) begin
    if (stage_valid[LOW_BEAT_STAGE] && rmw_valid && !rmw_beat) begin
      low_data   <= rmw_data;
      low_double <= rmw_double;
    end
  end

  iv_hash_if hash_if ();

  // a pass reads only the hash fields of its request, descriptor and walk
  /* verilator lint_off UNUSEDSIGNAL */
  iv_req_beat_t pass_req;
  iv_desc_t     pass_desc;
  walk_t        pass_walk;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_req  = ctx_req[stage_tag[PASS_STAGE]];
  assign pass_walk = ctx_walk[stage_tag[PASS_STAGE]];
  assign pass_desc = cfg.desc[pass_req.table_id];

  always_comb begin
    hash_if.pass_valid  = stage_valid[PASS_STAGE];
    hash_if.pass        = '0;
    hash_if.pass.tag    = HASH_TAG_W'(stage_tag[PASS_STAGE]);
    hash_if.pass.opcode = pass_req.opcode;
    unique case (pass_walk.step)
      STEP_REVISIT: hash_if.pass.mode = HASH_FILL;
      STEP_LINK:    hash_if.pass.mode = HASH_LINK;
      default:      hash_if.pass.mode = HASH_WALK;
    endcase
    hash_if.pass.link_line      = pass_walk.other;
    hash_if.pass.free_valid     = pass_walk.free_valid;
    hash_if.pass.free_line      = pass_walk.free_line;
    hash_if.pass.free_slot      = pass_walk.free_slot;
    hash_if.pass.key16          = pass_req.key16;
    hash_if.pass.chain_limit_m1 = pass_req.chain_limit_m1;
    hash_if.pass.depth          = pass_walk.depth;
    hash_if.pass.key            = pass_req.data[HREQ_KEY_LSB+:HASH_KEY_W];
    hash_if.pass.value          = pass_req.data[HREQ_VALUE_LSB+:HASH_VALUE_W];
    hash_if.pass.ovf_base_line  = pass_desc.ovf_base_line;
    hash_if.pass.ovf_lines      = pass_desc.ovf_lines;
    hash_if.pass.line           = pass_req.line;
    hash_if.pass.data           = {rmw_data, low_data};
    hash_if.pass.poison         = {rmw_double, low_double};
  end

  iv_hash #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS (NUM_BANKS)
  ) u_hash (
      .clk  (clk),
      .rst_n(rst_n),
      .hash (hash_if)
  );

  // ===========================================================================
  // Decision
  // ===========================================================================
  iv_req_beat_t             dec_req;
  walk_t                    dec_walk;
  logic                     dec_done;
  logic                     dec_next;
  logic                     dec_revisit;
  logic                     dec_new;
  logic                     dec_full;
  logic                     dec_write;
  logic                     dec_update;
  logic                     dec_pin;
  logic                     dec_retry;
  logic                     dec_wait;
  logic                     turn_q;
  logic         [CTX_W-1:0] dec_tag;
  walk_t                    held_walk;
  req_class_e               held_class;

  assign dec_tag     = hash_if.dec.tag[CTX_W-1:0];
  assign held_walk   = ctx_walk[dec_tag];
  assign held_class  = pass_class(CLS_UPDATE, held_walk.hashing, held_walk.step, held_walk.rewrite);
  assign dec_req     = ctx_req[dec_tag];
  assign dec_update  = held_walk.hashing;
  assign dec_revisit = hash_if.dec_valid && (hash_if.dec.kind == HASH_REVISIT);
  assign dec_new     = hash_if.dec_valid && (hash_if.dec.kind == HASH_NEW_BUCKET);
  // A pass that needs a line before its turn takes none. It parks on its own
  // entry and reads its tail again once every older ticket is resolved.
  assign dec_wait = dec_new && !turn_q;
  assign dec_full = dec_new && !alloc_ok && !dec_wait;
  // A flagged probe that hits goes back to the same bucket, still locked, for
  // the pass that pins it and answers.
  assign dec_pin = hash_if.dec_valid && dec_update && (dec_req.opcode == OP_PROBE) &&
      dec_req.pin && !held_walk.pin_pass && (hash_if.dec.kind == HASH_DONE) &&
      (hash_if.dec.result == RES_HIT);
  // A pass that claimed no rewrite slots and must write goes round again to
  // the same bucket, this time with them.
  assign dec_retry = hash_if.dec_valid && (hash_if.dec.kind == HASH_DONE) &&
      (hash_if.dec.write_beats != '0) && dec_update && (held_class != CLS_UPDATE);
  assign dec_next  = (hash_if.dec_valid && (hash_if.dec.kind == HASH_NEXT)) || dec_revisit ||
      (dec_new && alloc_ok) || dec_pin || dec_retry || dec_wait;
  assign dec_done  = hash_if.dec_valid && !dec_next;
  assign dec_write = dec_done && dec_update && (hash_if.dec.kind == HASH_DONE) &&
      (hash_if.dec.write_beats != '0);

  always_comb begin
    dec_walk            = held_walk;
    dec_walk.depth      = hash_if.dec.depth;
    dec_walk.free_valid = hash_if.dec.free_valid;
    dec_walk.free_line  = hash_if.dec.free_line;
    dec_walk.free_slot  = hash_if.dec.free_slot;
    dec_walk.step       = dec_revisit ? STEP_REVISIT : STEP_WALK;
    dec_walk.rewrite    = 1'b0;
    dec_walk.alloc_wait = 1'b0;
    if (dec_new) begin
      dec_walk.step           = STEP_ALLOC;
      dec_walk.other          = hash_if.dec.line;
      dec_walk.alloc_resolved = 1'b1;
    end
    if (dec_pin) begin
      dec_walk.depth    = held_walk.depth;
      dec_walk.pin_pass = 1'b1;
    end
    if (dec_retry) begin
      dec_walk         = held_walk;
      dec_walk.rewrite = 1'b1;
    end
    if (dec_wait) begin
      dec_walk            = held_walk;
      dec_walk.step       = STEP_WALK;
      dec_walk.rewrite    = 1'b0;
      dec_walk.alloc_wait = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow allocation
  // ---------------------------------------------------------------------------
  // tags count passes in flight, which fit in the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HASH_TAG_W-1:0] early_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign early_tag    = hash_if.early_tag;
  assign early_ticket = ctx_walk[early_tag[CTX_W-1:0]].alloc_ticket;
  assign alloc_valid  = hash_if.early_new && early_turn;
  assign alloc_table  = ctx_req[early_tag[CTX_W-1:0]].table_id;
  assign finish_valid = dec_done && held_walk.counted;
  assign finish_table = dec_req.table_id;

  always_ff @(posedge clk) begin
    if (!rst_n) turn_q <= 1'b0;
    else turn_q <= early_turn;
  end

  // A ticket resolves once: when its pass takes a line or TABLE_FULL, or
  // else when the operation is answered.
  assign resolve_valid  = held_walk.counted && !held_walk.alloc_resolved &&
      ((dec_new && !dec_wait) || dec_done);
  assign resolve_ticket = held_walk.alloc_ticket;

  // the answer arrives with the decision
  logic unused_alloc_done;

  assign unused_alloc_done = alloc_done;

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  always_comb begin
    rsp_push            = dec_done;
    rsp_beat            = '0;
    rsp_beat.dst        = dec_req.src;
    rsp_beat.bank       = BANK_W'(BANK_INDEX);
    rsp_beat.id         = dec_req.id;
    rsp_beat.opcode     = dec_req.opcode;
    rsp_beat.result     = dec_full ? RES_TABLE_FULL : hash_if.dec.result;
    rsp_beat.state      = MESI_I;
    rsp_beat.pin_status = ctx_pin[dec_tag];
    rsp_beat.last       = 1'b1;
    if (!dec_full) begin
      rsp_beat.data[HRSP_PAYLOAD_LSB+:HASH_VALUE_W] = hash_if.dec.payload;
      rsp_beat.data[HRSP_VERSION_LSB+:HASH_VER_W]   = hash_if.dec.version;
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket rewrite
  // ---------------------------------------------------------------------------
  // Both beats are encoded when the pass is decided and written in the two
  // slots that the pass reserved at issue. The bucket holds no poisoned word,
  // because a poisoned bucket is never rewritten.
  logic [BEATS_PER_LINE*DCODE_W-1:0] bucket_code;

  iv_secded_beat_enc #(
      .WORDS (BEATS_PER_LINE * WORDS_PER_BEAT),
      .WORD_W(WORD_W)
  ) u_beat_enc (
      .data  (hash_if.dec.data),
      .poison('0),
      .code  (bucket_code)
  );

  logic                              write0_q;
  logic                              write1_q;
  logic [BEATS_PER_LINE*DCODE_W-1:0] code_q;
  logic [                 SET_W-1:0] write_set_q;
  logic [                 WAY_W-1:0] write_way_q;
  logic [                MSHR_W-1:0] write_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write0_q <= 1'b0;
      write1_q <= 1'b0;
    end else begin
      write0_q <= dec_write;
      write1_q <= write0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_write) begin
      code_q        <= bucket_code;
      write_set_q   <= ctx_set[dec_tag];
      write_way_q   <= ctx_way[dec_tag];
      write_entry_q <= held_walk.entry;
    end
  end

  assign late_we   = write0_q || write1_q;
  assign late_set  = write_set_q;
  assign late_way  = write_way_q;
  assign late_beat = write1_q;
  assign late_code = write1_q ? code_q[DCODE_W+:DCODE_W] : code_q[0+:DCODE_W];

  // ---------------------------------------------------------------------------
  // Locks
  // ---------------------------------------------------------------------------
  // The pass lock ends when the pass is decided, or with the rewrite, which
  // also ends the walk.
  assign pass_clear       = dec_next && dec_update && !dec_pin;
  assign pass_clear_entry = held_walk.entry;

  // The bucket that holds the first free slot, and a tail that a new bucket
  // will be linked to, stay locked by line until the walk writes them, so no
  // later request to them takes effect before the update.
  assign keep_set  = dec_next && dec_update && ((dec_new && !dec_wait) ||
      (hash_if.dec.free_valid && !held_walk.free_valid));
  assign keep_line = dec_new ? hash_if.dec.line : hash_if.dec.free_line;

  assign walk_done            = dec_done && dec_update && !dec_write;
  assign walk_done_entry      = held_walk.entry;
  assign walk_done_late       = write1_q;
  assign walk_done_late_entry = write_entry_q;

  // A flagged probe that hits hands the turn on when its pin pass commits.
  assign pin_turn_walk_end = dec_done && held_walk.pin_ticketed && !held_walk.pin_pass;

  // ---------------------------------------------------------------------------
  // Next bucket
  // ---------------------------------------------------------------------------
  logic       [       LINE_ADDR_W-1:0] next_line;
  bank_flit_t                          next_flit;
  // the checker asserts the ready
  logic                                rc_push_ready;
  // occupancy is bounded by hash_live
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [          RC_CNT_W-1:0] rc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign next_line = (dec_pin || dec_wait) ? dec_req.line :
      (dec_new ? alloc_line : hash_if.dec.line);

  always_comb begin
    next_flit           = '0;
    next_flit.op        = BOP_REQ;
    next_flit.new_slot  = 1'b1;
    next_flit.last_flit = 1'b1;
    next_flit.req       = dec_req;
    next_flit.req.line  = next_line;
    next_flit.line      = next_line;
    next_flit.set       = SET_W'(next_line[BANK_BITS+:SET_BITS]);
    next_flit.walk      = dec_walk;
  end

  // The head of the queue is a register, so the issue select starts from a
  // flop instead of the FIFO's read multiplexer.
  iv_fifo_head #(
      .WIDTH($bits(bank_flit_t)),
      .DEPTH(RC_DEPTH)
  ) u_recirc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dec_next),
      .push_ready(rc_push_ready),
      .push_data (next_flit),
      .flush     (1'b0),
      .pop_valid (rc_valid),
      .pop_ready (rc_take),
      .pop_data  (rc_flit),
      .count     (rc_count)
  );

  // passes from decide until decided or re-issued
  always_ff @(posedge clk) begin
    if (!rst_n) hash_live <= '0;
    else hash_live <= hash_live + RC_CNT_W'(launch) - RC_CNT_W'(dec_done) - RC_CNT_W'(rc_take);
  end

  // ---------------------------------------------------------------------------
  // Corrupt chain pointer
  // ---------------------------------------------------------------------------
  assign err_valid = hash_if.err_valid;
  assign err_event = hash_if.err;

endmodule
