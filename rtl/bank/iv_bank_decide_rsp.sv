// -----------------------------------------------------------------------------
// iv_bank_decide_rsp.sv : B3 responses, launches and data stage ops
// -----------------------------------------------------------------------------

module iv_bank_decide_rsp
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    parameter int BANK_INDEX = 0
) (
    input  action_e                           action,
    input  logic           [      MSHR_W-1:0] alloc_entry,
    input  logic                              alloc_miss,
    input  logic           [      MSHR_W-1:0] alloc_start_ticket,
    input  logic                              arrival,
    input  logic                              atomic_go,
    output logic                              atomic_launch,
    // the response reads a few fields of the shared flit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_flit_t                        b3_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [       WAY_W-1:0] b3_hit_way,
    input  logic                              bucket_alloc,
    output logic           [     TABLE_W-1:0] check_table,
    output logic           [      PORT_W-1:0] commit_port,
    output logic                              commit_valid,
    output data_op_t                          data_op,
    // the response reads a few fields of the directory decision
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_dir_out_t                       dir_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              entry_poison,
    input  logic                              from_engine,
    input  logic                              held,
    output logic           [      MSHR_W-1:0] image_entry,
    output logic                              image_valid,
    input  logic                              is_drain,
    input  logic                              is_req,
    input  logic                              is_snpwr,
    output iv_pin_status_e                    launch_pin_status,
    output walk_t                             launch_walk,
    output logic           [       WAY_W-1:0] launch_way,
    input  logic                              own_walk,
    output logic           [ LINE_ADDR_W-1:0] park_line,
    // the park line against the line of the flit behind
    input  logic           [ LINE_ADDR_W-1:0] next_line,
    output logic                              park_line_next,
    output iv_req_beat_t                      park_req,
    output walk_t                             park_walk,
    output logic                              pass_launch,
    input  logic                              passes,
    input  logic                              pin_answers,
    input  iv_result_e                        pin_result,
    input  iv_pin_status_e                    pin_status,
    input  logic           [PIN_TICKET_W-1:0] pin_turn_ticket,
    input  logic                              pin_turn_ticketed,
    input  iv_req_beat_t                      req,
    input  logic                              respond_data,
    input  logic                              respond_write,
    input  logic                              responds,
    input  iv_result_e                        result,
    output rsp_op_t                           rsp_op,
    output logic           [BEAT_COUNT_W-1:0] rsp_return,
    input  logic                              scrub_go,
    output logic           [     TABLE_W-1:0] start_table,
    output logic                              start_valid,
    input  data_op_t                          sweep_data_op,
    input  logic                              update_alloc,
    input  logic                              update_go,
    input  logic           [ LINE_ADDR_W-1:0] victim_line,
    input  logic           [       WAY_W-1:0] victim_way,
    input  logic                              victim_wb,
    input  logic           [        WB_W-1:0] wb_free,
    input  logic                              yield
);

  // ===========================================================================
  // Responses and directory commit
  // ===========================================================================
  logic [BEAT_COUNT_W-1:0] beats_used;
  logic                    hash_answer;

  // a bucket pass or an atomic keeps one credit for its later answer
  assign beats_used = (passes || atomic_go || update_go) ? RSP_BEATS_ONE :
      (!responds ? RSP_BEATS_NONE : (respond_data ? RSP_BEATS_LINE : RSP_BEATS_ONE));
  assign rsp_return = is_req ? (b3_flit.rsp_credits - beats_used) : RSP_BEATS_NONE;

  // hash answers are not counted for the snoop-after-response rule
  assign hash_answer  = is_hash_op(req.opcode);
  assign commit_valid = (responds || atomic_go) && from_engine && !hash_answer;

  // ===========================================================================
  // Launches and parked walks
  // ===========================================================================
  assign pass_launch       = passes || update_go;
  assign launch_pin_status = pin_status;

  always_comb begin
    launch_walk = b3_flit.walk;
    if (update_alloc) begin
      launch_walk              = '0;
      launch_walk.hashing      = 1'b1;
      launch_walk.entry        = alloc_entry;
      launch_walk.head         = b3_flit.line;
      launch_walk.counted      = b3_flit.walk.counted || arrival;
      launch_walk.alloc_ticket = arrival ? alloc_start_ticket : b3_flit.walk.alloc_ticket;
    end
    launch_walk.pin_ticketed = pin_turn_ticketed;
    launch_walk.pin_ticket   = pin_turn_ticket;
  end

  // The flit that installs a new bucket parks on that bucket's entry as the
  // pass that links the tail to it, and replays once the bucket is written.
  // A walk that hands its bucket back has written nothing yet. It lets go of
  // its kept free slot and starts again from its head when it replays, so
  // it holds no bucket while it waits.
  always_comb begin
    park_req  = req;
    park_walk = b3_flit.walk;
    if (arrival && !held) park_walk.counted = 1'b1;
    if (arrival && !held) park_walk.alloc_ticket = alloc_start_ticket;
    if (held) park_walk.waited = 1'b1;
    park_walk.pin_ticketed = pin_turn_ticketed;
    park_walk.pin_ticket   = pin_turn_ticket;
    park_line              = b3_flit.line;
    park_line_next         = (b3_flit.line == next_line);
    if (bucket_alloc && own_walk) begin
      park_req.line   = b3_flit.walk.other;
      park_walk.step  = STEP_LINK;
      park_walk.other = b3_flit.line;
      park_line       = b3_flit.walk.other;
      park_line_next  = (b3_flit.walk.other == next_line);
    end
    if (yield) begin
      park_req.line         = b3_flit.walk.head;
      park_walk.depth       = '0;
      park_walk.step        = STEP_WALK;
      park_walk.free_valid  = 1'b0;
      park_walk.rewrite     = 1'b0;
      park_walk.alloc_wait  = 1'b0;
      park_line             = b3_flit.walk.head;
      park_line_next        = (b3_flit.walk.head == next_line);
    end
  end

  assign image_valid   = bucket_alloc;
  assign image_entry   = alloc_entry;
  assign start_valid   = arrival && !held;
  assign start_table   = req.table_id;
  assign check_table   = req.table_id;
  assign atomic_launch = atomic_go;
  assign launch_way    = b3_hit_way;
  assign commit_port   = req.src[PORT_W-1:0];

  // ===========================================================================
  // Response header and data array operation
  // ===========================================================================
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
      data_op.word   = req.offset[WORD_OFF_W+:WORD_INDEX_W];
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

endmodule
