// -----------------------------------------------------------------------------
// iv_bank_issue.sv : B0 issue select and slot reservation
// -----------------------------------------------------------------------------

module iv_bank_issue
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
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

    // prefetches from the memory unit
    input  logic                   pf_valid,
    input  logic [LINE_ADDR_W-1:0] pf_line,
    output logic                   pf_ready,

    // replays and completions
    input  logic       rp_valid,
    input  bank_flit_t rp_flit,
    output logic       rp_take,

    // parking space and response queue
    input logic [RB_W:0] rb_free,
    input logic [$clog2(RSP_DEPTH+1)-1:0] rsp_credits,
    output logic [1:0] rsp_reserve,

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

  // Every line operation moves its two beats at issue plus 4 and 5, and a
  // tag write happens at issue plus 3.
  localparam int DATA_OFFSET = 4;
  localparam int TAGW_OFFSET = 3;
  localparam int HORIZON = DATA_OFFSET + 2;

  logic       [    HORIZON-1:0] data_busy_q;
  logic       [    HORIZON-1:0] tagw_busy_q;
  logic       [    HORIZON-1:0] data_claim;
  logic       [    HORIZON-1:0] tagw_claim;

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
  logic                         pick_replay;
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
  assign data_free      = !data_busy_q[DATA_OFFSET] && !data_busy_q[DATA_OFFSET+1];
  assign tag_read_free  = !tagw_busy_q[0];
  assign tag_write_free = !tagw_busy_q[TAGW_OFFSET];

  always_comb begin
    data_claim = '0;
    tagw_claim = '0;
    if (issue && uses_data) begin
      data_claim[DATA_OFFSET]   = 1'b1;
      data_claim[DATA_OFFSET+1] = 1'b1;
    end
    if (issue && writes_tag) tagw_claim[TAGW_OFFSET] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_busy_q <= '0;
      tagw_busy_q <= '0;
    end else begin
      data_busy_q <= (data_busy_q | data_claim) >> 1;
      tagw_busy_q <= (tagw_busy_q | tagw_claim) >> 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Parking space
  // ---------------------------------------------------------------------------
  // New flits in B1 to B3 may each still take a replay slot at decide.
  assign rb_reserved = (RB_W + 1)'(b1_valid && b1_flit.new_slot) + (RB_W + 1)'(b2_new) +
      (RB_W + 1)'(b3_new);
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
    pick_replay        = 1'b0;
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
    if (!blocked && rp_valid && data_free && tag_read_free && rsp_credits >= RSP_CNT_W'(2)) begin
      pick_replay = 1'b1;
      blocked     = 1'b1;
    end

    // hash recirculation attaches here

    // tag repair and maintenance steps
    if (!blocked && tagfix_pending_q && !tagfix_issued_q && tag_read_free && tag_write_free) begin
      pick_tagfix = 1'b1;
      blocked     = 1'b1;
    end

    // new requests
    if (!blocked && init_done && in_valid && data_free && tag_read_free &&
        rsp_credits >= RSP_CNT_W'(2) && (rb_free >= rb_reserved + new_need) &&
        (!new_pair || in_count >= 2)) begin
      pick_new = 1'b1;
      blocked  = 1'b1;
    end

    // prefetches
    if (!blocked && init_done && prefetch_held && data_free && tag_read_free) begin
      pick_prefetch = 1'b1;
    end
  end

  assign issue       = pick_follow_queue || pick_follow_replay || pick_drain || pick_tagfix ||
      pick_replay || pick_new || pick_prefetch;
  assign in_pop = pick_new || pick_follow_queue;
  assign rp_take = pick_replay || pick_follow_replay;
  assign drain_take = pick_drain;

  // ---------------------------------------------------------------------------
  // Issued flit
  // ---------------------------------------------------------------------------
  always_comb begin
    flit      = '0;
    flit.op   = BOP_NONE;
    flit.list = '0;
    if (pick_follow_replay || pick_replay) begin
      flit = rp_flit;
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

    // a request may answer with a line; the write-back ack needs one beat
    flit.rsp_credits = 2'd0;
    if (flit.op == BOP_REQ && !flit.follower && !pick_prefetch) begin
      flit.rsp_credits = flit.pair ? 2'd1 : 2'd2;
    end
  end

  assign uses_data   = (flit.op != BOP_NONE && flit.op != BOP_TAGFIX && !flit.follower);
  assign writes_tag  = (flit.op == BOP_DRAIN || flit.op == BOP_TAGFIX);
  assign reads_tag   = (flit.op == BOP_REQ && !flit.follower) || writes_tag;
  assign rsp_reserve = issue ? flit.rsp_credits : 2'd0;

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
