// -----------------------------------------------------------------------------
// iv_bank.sv : one cache bank
// -----------------------------------------------------------------------------

module iv_bank
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_PORTS  = 16,
    parameter int NUM_BANKS  = 8,
    parameter int NUM_WAYS   = 16,
    parameter int NUM_MSHRS  = 16,
    parameter int NUM_SETS   = 256
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        init_done,
    iv_cfg_if.user      cfg,
    iv_bank_xbar_if     xbar,
    iv_bank_mem_if.bank mem,
    iv_bump_if.bank     bump,
    iv_maint_if.bank    maint,
    iv_err_if.src       err
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int TAG_W = LINE_ADDR_W - BANK_BITS - SET_BITS;
  localparam int TAG_ROW_W = tag_row_w(NUM_WAYS, TAG_W);
  localparam int STATE_ROW_W = NUM_WAYS * STATE_CODE_W;
  localparam int PLRU_W = (1 << $clog2(NUM_WAYS)) - 1;
  localparam int RB_SLOTS = rb_slots(NUM_MSHRS);
  localparam int IN_DEPTH = 4;
  localparam int RSP_DEPTH = 8;

  // ===========================================================================
  // Directory engine
  // ===========================================================================
  iv_dir_if dir_if ();

  iv_dir #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_dir (
      .clk  (clk),
      .rst_n(rst_n),
      .dir  (dir_if),
      .xbar (xbar)
  );

  // ===========================================================================
  // Input and response queues
  // ===========================================================================
  logic                                   init_next;
  logic                                   in_valid;
  iv_req_beat_t                           in_head;
  logic         [ $clog2(IN_DEPTH+1)-1:0] in_count;
  logic                                   in_pop;
  logic         [$clog2(RSP_DEPTH+1)-1:0] rsp_credits;
  logic         [       BEAT_COUNT_W-1:0] rsp_reserve;
  logic         [       BEAT_COUNT_W-1:0] rsp_return;
  logic                                   rsp_push;
  iv_rsp_beat_t                           rsp_beat;
  logic                                   line_rsp_push;
  iv_rsp_beat_t                           line_rsp_beat;
  logic                                   atomic_rsp_push;
  iv_rsp_beat_t                           atomic_rsp_beat;
  logic                                   hash_rsp_push;
  iv_rsp_beat_t                           hash_rsp_beat;

  iv_bank_queues #(
      .IN_DEPTH (IN_DEPTH),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_queues (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_next  (init_next),
      .xbar       (xbar),
      .in_valid   (in_valid),
      .in_head    (in_head),
      .in_count   (in_count),
      .in_pop     (in_pop),
      .rsp_credits(rsp_credits),
      .rsp_reserve(rsp_reserve),
      .rsp_return (rsp_return),
      .rsp_push   (rsp_push),
      .rsp_beat   (rsp_beat)
  );

  // ===========================================================================
  // B0 issue
  // ===========================================================================
  logic                         drain_valid;
  bank_op_e                     drain_op;
  logic       [     MSHR_W-1:0] drain_entry;
  logic       [      WAY_W-1:0] drain_way;
  logic       [LINE_ADDR_W-1:0] drain_line;
  logic                         drain_take;
  logic                         tagfix_req;
  logic       [LINE_ADDR_W-1:0] tagfix_line;
  logic       [      WAY_W-1:0] tagfix_way;
  logic                         tagfix_done;
  logic                         scrub_step_valid;
  logic       [LINE_ADDR_W-1:0] scrub_step_line;
  logic       [      WAY_W-1:0] scrub_step_way;
  logic                         scrub_step_take;
  logic                         rp_valid;
  bank_flit_t                   rp_flit;
  logic                         rp_take;
  logic       [         RB_W:0] rb_free;
  logic                         rd_en;
  logic       [   SET_BITS-1:0] rd_set;
  logic                         b1_valid;
  bank_flit_t                   b1_flit;
  logic                         b2_new;
  logic       [      SET_W-1:0] b2_set;
  logic                         b3_new;
  logic                         rc_valid;
  bank_flit_t                   rc_flit;
  logic                         rc_take;
  logic       [   RC_CNT_W-1:0] hash_live;
  logic                         sweep_valid;
  bank_flit_t                   sweep_flit;
  logic                         sweep_take;

  iv_bank_issue #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS),
      .NUM_SETS (NUM_SETS),
      .IN_DEPTH (IN_DEPTH),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .in_valid   (in_valid),
      .in_head    (in_head),
      .in_count   (in_count),
      .in_pop     (in_pop),
      .drain_valid(drain_valid),
      .drain_op   (drain_op),
      .drain_entry(drain_entry),
      .drain_way  (drain_way),
      .drain_line (drain_line),
      .drain_take (drain_take),
      .tagfix_req (tagfix_req),
      .tagfix_line(tagfix_line),
      .tagfix_way (tagfix_way),
      .tagfix_done(tagfix_done),
      .scrub_valid(scrub_step_valid),
      .scrub_line (scrub_step_line),
      .scrub_way  (scrub_step_way),
      .scrub_take (scrub_step_take),
      .sweep_valid(sweep_valid),
      .sweep_flit (sweep_flit),
      .sweep_take (sweep_take),
      .pf_valid   (mem.pf_valid),
      .pf_line    (mem.pf_line),
      .pf_ready   (mem.pf_ready),
      .rp_valid   (rp_valid),
      .rp_flit    (rp_flit),
      .rp_take    (rp_take),
      .rc_valid   (rc_valid),
      .rc_flit    (rc_flit),
      .rc_take    (rc_take),
      .hash_live  (hash_live),
      .rb_free    (rb_free),
      .rsp_credits(rsp_credits),
      .rsp_reserve(rsp_reserve),
      .rd_en      (rd_en),
      .rd_set     (rd_set),
      .b1_valid   (b1_valid),
      .b1_flit    (b1_flit),
      .b2_new     (b2_new),
      .b3_new     (b3_new)
  );

  // ===========================================================================
  // Tag and state arrays
  // ===========================================================================
  logic [  TAG_ROW_W-1:0] tag_row;
  logic [STATE_ROW_W-1:0] state_row;
  logic [     PLRU_W-1:0] plru_row;
  logic                   tag_we;
  logic [   SET_BITS-1:0] tag_set;
  logic [  TAG_ROW_W-1:0] tag_wrow;
  logic [   WAY_BITS-1:0] tag_way;
  logic                   tag_fill;
  logic                   b4_state_we;
  logic [   SET_BITS-1:0] b4_state_set;
  logic [STATE_ROW_W-1:0] b4_state_wrow;
  logic [     PLRU_W-1:0] b4_plru_wrow;
  logic [  TAG_ROW_W-1:0] tag_flip;
  logic [STATE_ROW_W-1:0] state_flip;

  iv_bank_arrays #(
      .NUM_SETS   (NUM_SETS),
      .TAG_ROW_W  (TAG_ROW_W),
      .STATE_ROW_W(STATE_ROW_W),
      .PLRU_W     (PLRU_W)
  ) u_arrays (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .init_next (init_next),
      .rd_en     (rd_en),
      .rd_set    (rd_set),
      .tag_row   (tag_row),
      .state_row (state_row),
      .plru_row  (plru_row),
      .tag_we    (tag_we),
      .tag_set   (tag_set),
      .tag_wrow  (tag_wrow),
      .state_we  (b4_state_we),
      .state_set (b4_state_set),
      .state_wrow(b4_state_wrow),
      .plru_wrow (b4_plru_wrow),
      .tag_flip  (tag_flip),
      .state_flip(state_flip)
  );

  // ===========================================================================
  // B1 and B2 lookup
  // ===========================================================================
  logic                         b3_valid;
  bank_flit_t                   b3_flit;
  logic       [  TAG_ROW_W-1:0] b3_tag_row;
  logic       [STATE_ROW_W-1:0] b3_state_code;
  logic       [     PLRU_W-1:0] b3_plru;
  logic                         b3_same_set;
  logic                         b2_valid;
  bank_flit_t                   b2_flit;
  logic                         b2_fill_read;
  logic       [     MSHR_W-1:0] b2_fill_entry;
  logic                         b3_fill_read;
  logic       [   NUM_WAYS-1:0] b3_tag_valid;
  logic       [   NUM_WAYS-1:0] b3_tag_error;
  logic       [   NUM_WAYS-1:0] b3_state_single;
  logic       [   NUM_WAYS-1:0] b3_state_double;
  logic                         b3_hit;
  logic       [      WAY_W-1:0] b3_hit_way;

  iv_bank_lookup #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_WAYS (NUM_WAYS),
      .NUM_SETS (NUM_SETS),
      .TAG_W    (TAG_W),
      .PLRU_W   (PLRU_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .b1_valid       (b1_valid),
      .b1_flit        (b1_flit),
      .b1_state_row   (state_row),
      .b1_plru_row    (plru_row),
      .b2_tag_row     (tag_row),
      .b3_tag_we      (tag_we),
      .b3_tag_set     (tag_set),
      .b3_tag_wrow    (tag_wrow),
      .b3_tag_way     (tag_way),
      .b3_tag_fill    (tag_fill),
      .b4_state_we    (b4_state_we),
      .b4_state_set   (b4_state_set),
      .b4_state_wrow  (b4_state_wrow),
      .b4_plru_wrow   (b4_plru_wrow),
      .b2_new         (b2_new),
      .b2_flit_set    (b2_set),
      .b2_valid       (b2_valid),
      .b2_flit        (b2_flit),
      .b2_fill_read   (b2_fill_read),
      .b2_fill_entry  (b2_fill_entry),
      .b3_valid       (b3_valid),
      .b3_flit        (b3_flit),
      .b3_tag_row     (b3_tag_row),
      .b3_state_code  (b3_state_code),
      .b3_plru        (b3_plru),
      .b3_same_set    (b3_same_set),
      .b3_tag_valid   (b3_tag_valid),
      .b3_tag_error   (b3_tag_error),
      .b3_state_single(b3_state_single),
      .b3_state_double(b3_state_double),
      .b3_hit         (b3_hit),
      .b3_hit_way     (b3_hit_way)
  );

  // ===========================================================================
  // Pin table
  // ===========================================================================
  iv_pin_if pin_if ();

  iv_pin #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_WAYS  (NUM_WAYS)
  ) u_pin (
      .clk  (clk),
      .rst_n(rst_n),
      .quota(cfg.quota[NUM_PORTS-1:0]),
      .pin  (pin_if)
  );

  // ===========================================================================
  // B3 decide
  // ===========================================================================
  logic           [NUM_MSHRS-1:0] lock_match;
  logic           [NUM_MSHRS-1:0] chain_match;
  logic           [ NUM_WAYS-1:0] way_locked;
  logic                           way_owner_valid;
  logic           [   MSHR_W-1:0] way_owner;
  logic                           free_valid;
  logic                           free_spare;
  logic           [   MSHR_W-1:0] free_entry;
  logic                           wb_free_valid;
  logic           [     WB_W-1:0] wb_free;
  logic                           wb_holds;
  logic                           park_match;
  logic                           res_hash_match;
  logic                           walk_lock;
  list_id_t                       park_list;
  logic                           token_done;
  iv_snoop_job_t                  token_job;
  logic                           token_same;
  iv_snoop_done_t                 token_outcome;
  logic                           entry_poison;
  logic                           pf_room;
  b3_cmd_t                        cmd;
  logic                           drain_done;
  logic                           snpwr_done;
  logic           [   MSHR_W-1:0] done_entry;
  logic                           arm_valid;
  logic           [   MSHR_W-1:0] arm_entry;
  data_op_t                       b4_data_op;
  rsp_op_t                        b4_rsp_op;
  logic                           lookup_err_valid;
  iv_err_event_t                  lookup_err_event;
  logic                           lookup_count_valid;
  iv_err_event_t                  lookup_count_event;
  logic                           b3_commit_valid;
  logic           [   PORT_W-1:0] b3_commit_port;
  logic                           pass_launch;
  walk_t                          launch_walk;
  iv_pin_status_e                 launch_pin_status;
  logic                           entry_alloc;
  logic                           alloc_hold;
  logic                           order_hold;
  logic                           arrival_hold;
  logic           [   MSHR_W-1:0] alloc_start_ticket;
  logic                           alloc_turn_park;
  logic           [NUM_MSHRS-1:0] alloc_turn_ready;
  logic                           image_room;
  logic                           image_valid;
  logic           [   MSHR_W-1:0] image_entry;
  iv_req_beat_t                   park_req;
  walk_t                          park_walk;
  logic         [LINE_ADDR_W-1:0] park_line;
  logic                           park_line_next;
  logic                           finish_valid;
  logic           [  TABLE_W-1:0] finish_table;
  logic                           pin_turn_walk_end;
  logic                           pin_turn_advance;
  logic                           settle_valid;
  logic [             PORT_W-1:0] settle_port;
  logic [               ID_W-1:0] settle_id;
  logic                           park_any;
  logic                           park_guard;
  logic [            GUARD_W-1:0] park_guard_slot;
  logic                           park_order;
  logic                           guard_take;
  logic                           guard_clear;
  logic                           guard_after;
  logic                           guard_push_held;
  logic                           owed_valid;
  logic [             PORT_W-1:0] owed_port;
  logic [               ID_W-1:0] owed_id;
  logic                           done_push;
  iv_rsp_beat_t                   hash_answer_beat;
  logic                           guard_room;
  logic                           guard_hit;
  logic [            GUARD_W-1:0] guard_hit_slot;
  logic [        GUARD_SLOTS-1:0] guard_active;
  logic [        GUARD_SLOTS-1:0] guard_waited_on;
  logic                           guard_released;
  logic [        STATE_ROW_W-1:0] b3_state_row;
  logic                           start_valid;
  logic           [  TABLE_W-1:0] start_table;
  logic           [  TABLE_W-1:0] check_table;
  logic                           image_we;
  logic           [   MSHR_W-1:0] image_we_entry;
  logic                           atomic_launch;
  logic           [    WAY_W-1:0] launch_way;
  logic                           io_full;
  logic                           io_launch;
  logic                           scrub_go;
  logic                           scrub_drop;
  logic                           scrub_retry;
  logic                           state_way_we;
  logic   [ $clog2(NUM_WAYS)-1:0] state_way;
  logic                           sweep_scan;
  logic                           sweep_result_valid;
  sweep_result_e                  sweep_result;
  logic           [   MSHR_W-1:0] sweep_entry;
  logic                           sweep_pinned;
  logic                           sweep_finish;
  logic                           sweep_keep;

  iv_bank_decide #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_BANKS (NUM_BANKS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_MSHRS (NUM_MSHRS),
      .NUM_SETS  (NUM_SETS),
      .TAG_W     (TAG_W),
      .PLRU_W    (PLRU_W)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .pin               (pin_if),
      .b2_valid          (b2_valid),
      .b2_flit           (b2_flit),
      .b3_valid          (b3_valid),
      .b3_flit           (b3_flit),
      .b3_tag_row        (b3_tag_row),
      .b3_state_code     (b3_state_code),
      .b3_plru           (b3_plru),
      .b3_same_set       (b3_same_set),
      .b3_tag_valid      (b3_tag_valid),
      .b3_tag_error      (b3_tag_error),
      .b3_state_single   (b3_state_single),
      .b3_state_double   (b3_state_double),
      .b3_hit            (b3_hit),
      .b3_hit_way        (b3_hit_way),
      .lock_match        (lock_match),
      .chain_match       (chain_match),
      .way_locked        (way_locked),
      .way_owner_valid   (way_owner_valid),
      .way_owner         (way_owner),
      .free_valid        (free_valid),
      .free_spare        (free_spare),
      .free_entry        (free_entry),
      .wb_free_valid     (wb_free_valid),
      .wb_free           (wb_free),
      .wb_holds          (wb_holds),
      .park_match        (park_match),
      .res_hash_match    (res_hash_match),
      .walk_lock         (walk_lock),
      .park_list         (park_list),
      .token_done        (token_done),
      .token_job         (token_job),
      .token_same        (token_same),
      .token_outcome     (token_outcome),
      .entry_poison      (entry_poison),
      .pf_room           (pf_room),
      .entry_alloc       (entry_alloc),
      .alloc_hold        (arrival_hold),
      .finish_valid      (finish_valid),
      .finish_table      (finish_table),
      .image_room        (image_room),
      .alloc_start_ticket(alloc_start_ticket),
      .alloc_turn_park   (alloc_turn_park),
      .io_full           (io_full),
      .pin_turn_walk_end (pin_turn_walk_end),
      .pin_turn_advance  (pin_turn_advance),
      .clear             (xbar.clear),
      .guard_room        (guard_room),
      .guard_hit         (guard_hit),
      .guard_hit_slot    (guard_hit_slot),
      .park_any          (park_any),
      .park_guard        (park_guard),
      .park_guard_slot   (park_guard_slot),
      .park_order        (park_order),
      .guard_take        (guard_take),
      .guard_clear       (guard_clear),
      .guard_after       (guard_after),
      .b3_state_row      (b3_state_row),
      .settle_valid      (settle_valid),
      .settle_port       (settle_port),
      .settle_id         (settle_id),
      .cmd               (cmd),
      .drain_done        (drain_done),
      .snpwr_done        (snpwr_done),
      .done_entry        (done_entry),
      .arm_valid         (arm_valid),
      .arm_entry         (arm_entry),
      .tag_we            (tag_we),
      .tag_set           (tag_set),
      .tag_wrow          (tag_wrow),
      .tag_way           (tag_way),
      .tag_fill          (tag_fill),
      .b4_state_we       (b4_state_we),
      .b4_state_set      (b4_state_set),
      .b4_state_wrow     (b4_state_wrow),
      .b4_plru_wrow      (b4_plru_wrow),
      .b4_data_op        (b4_data_op),
      .b4_rsp_op         (b4_rsp_op),
      .commit_valid      (b3_commit_valid),
      .commit_port       (b3_commit_port),
      .pass_launch       (pass_launch),
      .launch_walk       (launch_walk),
      .launch_pin_status (launch_pin_status),
      .image_valid       (image_valid),
      .image_entry       (image_entry),
      .park_req          (park_req),
      .park_walk         (park_walk),
      .park_line         (park_line),
      .park_line_next    (park_line_next),
      .start_valid       (start_valid),
      .start_table       (start_table),
      .check_table       (check_table),
      .atomic_launch     (atomic_launch),
      .launch_way        (launch_way),
      .rsp_return        (rsp_return),
      .io_launch         (io_launch),
      .b3_new            (b3_new),
      .tagfix_req        (tagfix_req),
      .tagfix_line       (tagfix_line),
      .tagfix_way        (tagfix_way),
      .tagfix_done       (tagfix_done),
      .scrub_go          (scrub_go),
      .scrub_drop        (scrub_drop),
      .scrub_retry       (scrub_retry),
      .state_way_we      (state_way_we),
      .state_way         (state_way),
      .sweep_scan        (sweep_scan),
      .sweep_result_valid(sweep_result_valid),
      .sweep_result      (sweep_result),
      .sweep_entry       (sweep_entry),
      .sweep_pinned      (sweep_pinned),
      .sweep_finish      (sweep_finish),
      .sweep_keep        (sweep_keep),
      .err_valid         (lookup_err_valid),
      .err_event         (lookup_err_event),
      .count_valid       (lookup_count_valid),
      .count_event       (lookup_count_event)
  );

  // ===========================================================================
  // Set groups with lines an L1 may own
  // ===========================================================================
  iv_bank_owners #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_owners (
      .clk          (clk),
      .rst_n        (rst_n),
      .b3_row       (b3_state_row),
      .b4_state_we  (b4_state_we),
      .b4_state_set (b4_state_set),
      .b4_state_wrow(b4_state_wrow),
      .owners       (xbar.owners)
  );

  // ===========================================================================
  // Guarded lines
  // ===========================================================================
  iv_bank_guard #(
      .NUM_PORTS(NUM_PORTS)
  ) u_guard (
      .clk       (clk),
      .rst_n     (rst_n),
      .take_valid(guard_take),
      .take_line (b3_flit.line),
      .take_port (settle_port),
      .take_id   (settle_id),
      .take_clear(guard_clear),
      .take_after(guard_after),
      .room      (guard_room),
      .next_line (b2_flit.line),
      .hit       (guard_hit),
      .hit_slot  (guard_hit_slot),
      .push_valid(done_push),
      .push_port (hash_rsp_beat.dst[PORT_W-1:0]),
      .push_id   (hash_rsp_beat.id),
      .push_held (guard_push_held),
      .owed_valid(owed_valid),
      .owed_port (owed_port),
      .owed_id   (owed_id),
      .owed_take (!(done_push && !guard_push_held)),
      .waited_on (guard_waited_on),
      .clear     (xbar.clear),
      .active    (guard_active),
      .released  (guard_released)
  );

  // ===========================================================================
  // Settle notices
  // ===========================================================================
  // Notices leave from registers, because the crossbar decodes them into the
  // port's settled flags. A hash answer is pushed once the operation's effect
  // is fixed, so its push is a notice of its own, a few cycles before the
  // answer reaches the port. The answer of a Probe behind an older guard is
  // flagged instead, and its notice follows when the older guards end, in a
  // cycle with no answer notice.
  assign done_push = hash_rsp_push && is_hash_op(
      hash_rsp_beat.opcode
  ) && (hash_rsp_beat.dst < SRC_W'(NUM_PORTS));

  always_comb begin
    hash_answer_beat      = hash_rsp_beat;
    hash_answer_beat.held = done_push && guard_push_held;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xbar.settle_valid <= 1'b0;
      xbar.settle_port  <= '0;
      xbar.settle_id    <= '0;
      xbar.done_valid   <= 1'b0;
      xbar.done_port    <= '0;
      xbar.done_id      <= '0;
    end else begin
      xbar.settle_valid <= settle_valid;
      xbar.settle_port  <= settle_port;
      xbar.settle_id    <= settle_id;
      if (done_push && !guard_push_held) begin
        xbar.done_valid <= 1'b1;
        xbar.done_port  <= hash_rsp_beat.dst[PORT_W-1:0];
        xbar.done_id    <= hash_rsp_beat.id;
      end else begin
        xbar.done_valid <= owed_valid;
        xbar.done_port  <= owed_port;
        xbar.done_id    <= owed_id;
      end
    end
  end

  // ===========================================================================
  // B4 to B6 data
  // ===========================================================================
  logic                               fb_snoop_ready;
  logic                               move_we;
  logic          [          WB_W-1:0] move_index;
  logic                               move_beat;
  logic          [        BEAT_W-1:0] move_data;
  logic                               move_poison;
  logic                               data_err_valid;
  iv_err_event_t                      data_err_event;
  logic                               snoop_to_wb;
  logic                               snoop_wb_ready;
  logic                               rmw_valid;
  logic                               rmw_beat;
  logic          [        BEAT_W-1:0] rmw_data;
  logic          [WORDS_PER_BEAT-1:0] rmw_double;
  logic                               late_we;
  logic          [         SET_W-1:0] late_set;
  logic          [         WAY_W-1:0] late_way;
  logic                               late_beat;
  logic          [       DCODE_W-1:0] late_code;
  logic                               corrected_valid;
  logic          [   LINE_ADDR_W-1:0] corrected_line;
  logic          [         WAY_W-1:0] corrected_way;
  logic          [        BEAT_W-1:0] read_data;
  logic          [WORDS_PER_BEAT-1:0] read_uncorr;
  logic          [       DCODE_W-1:0] data_flip;
  logic                               array_write;

  assign b3_fill_read = b3_valid && (b3_flit.op == BOP_DRAIN || b3_flit.op == BOP_SNPWR);

  iv_bank_data #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_MSHRS (NUM_MSHRS),
      .NUM_SETS  (NUM_SETS)
  ) u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .b2_fill_read   (b2_fill_read),
      .b2_fill_entry  (b2_fill_entry),
      .b3_fill_read   (b3_fill_read),
      .b3_fill_entry  (b3_flit.entry),
      .b3_fill_poison (b3_fill_read && b3_flit.op == BOP_DRAIN && entry_poison),
      .b3_write_data  (b3_flit.req.data),
      .b4_data_op     (b4_data_op),
      .b4_rsp_op      (b4_rsp_op),
      .fill_valid     (mem.fill_valid),
      .fill           (mem.fill),
      .snoop_valid    (dir_if.data_valid && !snoop_to_wb),
      .snoop_data     (dir_if.data),
      .snoop_ready    (fb_snoop_ready),
      .image_valid    (image_valid),
      .image_entry    (image_entry),
      .image_req      (b3_flit.req),
      .image_io       (b3_flit.req.src == SRC_IO),
      .image_room     (image_room),
      .image_we       (image_we),
      .image_we_entry (image_we_entry),
      .rsp_push       (line_rsp_push),
      .rsp_beat       (line_rsp_beat),
      .rmw_valid      (rmw_valid),
      .rmw_beat       (rmw_beat),
      .rmw_data       (rmw_data),
      .rmw_double     (rmw_double),
      .late_we        (late_we),
      .late_set       (late_set),
      .late_way       (late_way),
      .late_beat      (late_beat),
      .late_code      (late_code),
      .wb_we          (move_we),
      .wb_index       (move_index),
      .wb_beat        (move_beat),
      .wb_data        (move_data),
      .wb_poison      (move_poison),
      .err_valid      (data_err_valid),
      .err_event      (data_err_event),
      .corrected_valid(corrected_valid),
      .corrected_line (corrected_line),
      .corrected_way  (corrected_way),
      .read_data      (read_data),
      .read_uncorr    (read_uncorr),
      .inject_flip    (data_flip),
      .array_write    (array_write)
  );

  // ===========================================================================
  // Atomics
  // ===========================================================================
  logic               atomic_late_we;
  logic [  SET_W-1:0] atomic_late_set;
  logic [  WAY_W-1:0] atomic_late_way;
  logic               atomic_late_beat;
  logic [DCODE_W-1:0] atomic_late_code;
  logic               rmw_done;
  logic [ MSHR_W-1:0] rmw_entry;
  logic               atomic_done;
  logic [ MSHR_W-1:0] atomic_done_entry;

  iv_bank_atomic #(
      .BANK_INDEX(BANK_INDEX)
  ) u_atomic (
      .clk         (clk),
      .rst_n       (rst_n),
      .launch      (atomic_launch),
      .launch_req  (b3_flit.req),
      .launch_set  (b3_flit.set),
      .launch_way  (launch_way),
      .launch_entry(cmd.entry),
      .rmw_valid   (rmw_valid),
      .rmw_data    (rmw_data),
      .rmw_double  (rmw_double),
      .rsp_push    (atomic_rsp_push),
      .rsp_beat    (atomic_rsp_beat),
      .late_we     (atomic_late_we),
      .late_set    (atomic_late_set),
      .late_way    (atomic_late_way),
      .late_beat   (atomic_late_beat),
      .late_code   (atomic_late_code),
      .done_valid  (atomic_done),
      .done_entry  (atomic_done_entry)
  );

  // ===========================================================================
  // Host write merge
  // ===========================================================================
  logic               io_late_we;
  logic [  SET_W-1:0] io_late_set;
  logic [  WAY_W-1:0] io_late_way;
  logic               io_late_beat;
  logic [DCODE_W-1:0] io_late_code;
  logic               io_done;
  logic [ MSHR_W-1:0] io_done_entry;

  iv_bank_io u_io (
      .clk         (clk),
      .rst_n       (rst_n),
      .b1_valid    (b1_valid),
      .b1_strobe   (b1_flit.req.strobe),
      .b3_valid    (b3_valid),
      .b3_strobe   (b3_flit.req.strobe),
      .b3_data     (b3_flit.req.data),
      .full_line   (io_full),
      .launch      (io_launch),
      .launch_set  (b3_flit.set),
      .launch_way  (launch_way),
      .launch_entry(cmd.entry),
      .rmw_valid   (rmw_valid),
      .rmw_beat    (rmw_beat),
      .rmw_data    (rmw_data),
      .rmw_double  (rmw_double),
      .late_we     (io_late_we),
      .late_set    (io_late_set),
      .late_way    (io_late_way),
      .late_beat   (io_late_beat),
      .late_code   (io_late_code),
      .done_valid  (io_done),
      .done_entry  (io_done_entry)
  );

  // ===========================================================================
  // Hash engine
  // ===========================================================================
  logic                            hash_err_valid;
  iv_err_event_t                   hash_err_event;
  logic                            hash_late_we;
  logic          [      SET_W-1:0] hash_late_set;
  logic          [      WAY_W-1:0] hash_late_way;
  logic                            hash_late_beat;
  logic          [    DCODE_W-1:0] hash_late_code;
  logic                            pass_clear;
  logic          [     MSHR_W-1:0] pass_clear_entry;
  logic                            keep_set;
  logic          [LINE_ADDR_W-1:0] keep_line;
  logic                            walk_done;
  logic          [     MSHR_W-1:0] walk_done_entry;
  logic                            walk_done_late;
  logic          [     MSHR_W-1:0] walk_done_late_entry;
  logic                            alloc_valid;
  logic          [    TABLE_W-1:0] alloc_table;
  logic                            alloc_done;
  logic                            alloc_ok;
  logic          [LINE_ADDR_W-1:0] alloc_line;
  logic          [     MSHR_W-1:0] early_ticket;
  logic                            early_turn;
  logic                            resolve_valid;
  logic          [     MSHR_W-1:0] resolve_ticket;

  iv_bank_hash #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS (NUM_BANKS),
      .NUM_SETS  (NUM_SETS)
  ) u_hash (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .launch              (pass_launch),
      .launch_flit         (b3_flit),
      .launch_walk         (launch_walk),
      .launch_way          (launch_way),
      .launch_pin_status   (launch_pin_status),
      .rmw_valid           (rmw_valid),
      .rmw_beat            (rmw_beat),
      .rmw_data            (rmw_data),
      .rmw_double          (rmw_double),
      .rsp_push            (hash_rsp_push),
      .rsp_beat            (hash_rsp_beat),
      .rc_valid            (rc_valid),
      .rc_flit             (rc_flit),
      .rc_take             (rc_take),
      .hash_live           (hash_live),
      .late_we             (hash_late_we),
      .late_set            (hash_late_set),
      .late_way            (hash_late_way),
      .late_beat           (hash_late_beat),
      .late_code           (hash_late_code),
      .pass_clear          (pass_clear),
      .pass_clear_entry    (pass_clear_entry),
      .keep_set            (keep_set),
      .keep_line           (keep_line),
      .walk_done           (walk_done),
      .walk_done_entry     (walk_done_entry),
      .walk_done_late      (walk_done_late),
      .walk_done_late_entry(walk_done_late_entry),
      .pin_turn_walk_end   (pin_turn_walk_end),
      .alloc_valid         (alloc_valid),
      .alloc_table         (alloc_table),
      .alloc_done          (alloc_done),
      .alloc_ok            (alloc_ok),
      .alloc_line          (alloc_line),
      .finish_valid        (finish_valid),
      .finish_table        (finish_table),
      .early_ticket        (early_ticket),
      .early_turn          (early_turn),
      .resolve_valid       (resolve_valid),
      .resolve_ticket      (resolve_ticket),
      .err_valid           (hash_err_valid),
      .err_event           (hash_err_event)
  );

  // ===========================================================================
  // Scrub queue
  // ===========================================================================
  logic               scrub_late_we;
  logic [  SET_W-1:0] scrub_late_set;
  logic [  WAY_W-1:0] scrub_late_way;
  logic               scrub_late_beat;
  logic [DCODE_W-1:0] scrub_late_code;
  logic               scrub_done;
  logic [ MSHR_W-1:0] scrub_entry;
  // a full queue drops the line, whose next corrected read queues it again
  /* verilator lint_off UNUSEDSIGNAL */
  logic               scrub_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  iv_ras_scrub u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .corrected_valid(corrected_valid),
      .corrected_line (corrected_line),
      .corrected_way  (corrected_way),
      .dropped        (scrub_dropped),
      .step_valid     (scrub_step_valid),
      .step_line      (scrub_step_line),
      .step_way       (scrub_step_way),
      .step_take      (scrub_step_take),
      .step_go        (scrub_go),
      .step_drop      (scrub_drop),
      .step_retry     (scrub_retry),
      .step_entry     (cmd.entry),
      .step_set       (b3_flit.set),
      .read_data      (read_data),
      .read_double    (read_uncorr),
      .late_we        (scrub_late_we),
      .late_set       (scrub_late_set),
      .late_way       (scrub_late_way),
      .late_beat      (scrub_late_beat),
      .late_code      (scrub_late_code),
      .done_valid     (scrub_done),
      .done_entry     (scrub_entry)
  );

  // ===========================================================================
  // Error injection
  // ===========================================================================
  iv_ras_inject #(
      .NUM_WAYS(NUM_WAYS),
      .TAG_W   (TAG_W)
  ) u_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm         (maint.inject_arm),
      .target      (maint.inject_target),
      .double_flip (maint.inject_double),
      .done        (maint.inject_done),
      .tag_we      (tag_we),
      .tag_way     (b3_flit.way),
      .tag_valid   (b3_tag_valid),
      .tag_flip    (tag_flip),
      .state_way_we(state_way_we),
      .state_way   (state_way),
      .state_flip  (state_flip),
      .data_we     (array_write),
      .data_flip   (data_flip)
  );

  // ===========================================================================
  // Late rewrites and read-modify-write ends
  // ===========================================================================
  iv_bank_late u_late (
      .atomic_late_we   (atomic_late_we),
      .atomic_late_set  (atomic_late_set),
      .atomic_late_way  (atomic_late_way),
      .atomic_late_beat (atomic_late_beat),
      .atomic_late_code (atomic_late_code),
      .atomic_done      (atomic_done),
      .atomic_done_entry(atomic_done_entry),
      .hash_late_we     (hash_late_we),
      .hash_late_set    (hash_late_set),
      .hash_late_way    (hash_late_way),
      .hash_late_beat   (hash_late_beat),
      .hash_late_code   (hash_late_code),
      .io_late_we       (io_late_we),
      .io_late_set      (io_late_set),
      .io_late_way      (io_late_way),
      .io_late_beat     (io_late_beat),
      .io_late_code     (io_late_code),
      .io_done          (io_done),
      .io_done_entry    (io_done_entry),
      .scrub_late_we    (scrub_late_we),
      .scrub_late_set   (scrub_late_set),
      .scrub_late_way   (scrub_late_way),
      .scrub_late_beat  (scrub_late_beat),
      .scrub_late_code  (scrub_late_code),
      .late_we          (late_we),
      .late_set         (late_set),
      .late_way         (late_way),
      .late_beat        (late_beat),
      .late_code        (late_code),
      .rmw_done         (rmw_done),
      .rmw_entry        (rmw_entry)
  );

  // ===========================================================================
  // Responses, commits and snoop data
  // ===========================================================================
  iv_bank_merge u_merge (
      .line_rsp_push  (line_rsp_push),
      .line_rsp_beat  (line_rsp_beat),
      .atomic_rsp_push(atomic_rsp_push),
      .atomic_rsp_beat(atomic_rsp_beat),
      .hash_rsp_push  (hash_rsp_push),
      .hash_rsp_beat  (hash_answer_beat),
      .rsp_push       (rsp_push),
      .rsp_beat       (rsp_beat),
      .b3_commit_valid(b3_commit_valid),
      .b3_commit_port (b3_commit_port),
      .commit_valid   (dir_if.commit_valid),
      .commit_port    (dir_if.commit_port),
      .snoop_to_wb    (snoop_to_wb),
      .snoop_wb_ready (snoop_wb_ready),
      .fb_snoop_ready (fb_snoop_ready),
      .snoop_ready    (dir_if.data_ready)
  );

  // ===========================================================================
  // Transaction table
  // ===========================================================================
  logic [  NUM_MSHRS-1:0] maint_ready;
  logic [  NUM_MSHRS-1:0] fill_busy;
  logic [LINE_ADDR_W-1:0] fill_line [NUM_MSHRS];
  logic [   RB_SLOTS-1:0] parked;
  logic [LINE_ADDR_W-1:0] parked_line [RB_SLOTS];
  logic  [WB_ENTRIES-1:0] wb_busy;

  iv_mshr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_WAYS (NUM_WAYS),
      .NUM_MSHRS(NUM_MSHRS),
      .RB_SLOTS (RB_SLOTS)
  ) u_mshr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd                 (cmd),
      .b3_flit             (b3_flit),
      .b2_set              (b2_set),
      .b2_line             (b2_flit.line),
      .lock_match          (lock_match),
      .chain_match         (chain_match),
      .way_locked          (way_locked),
      .way_owner_valid     (way_owner_valid),
      .way_owner           (way_owner),
      .free_valid          (free_valid),
      .free_spare          (free_spare),
      .free_entry          (free_entry),
      .wb_free_valid       (wb_free_valid),
      .wb_free             (wb_free),
      .wb_holds            (wb_holds),
      .park_match          (park_match),
      .res_hash_match      (res_hash_match),
      .walk_lock           (walk_lock),
      .park_list           (park_list),
      .park_any            (park_any),
      .park_guard          (park_guard),
      .park_guard_slot     (park_guard_slot),
      .park_order          (park_order),
      .token_done          (token_done),
      .token_job           (token_job),
      .token_same          (token_same),
      .token_outcome       (token_outcome),
      .entry_poison        (entry_poison),
      .pf_room             (pf_room),
      .entry_alloc         (entry_alloc),
      .park_req            (park_req),
      .park_walk           (park_walk),
      .park_line           (park_line),
      .park_line_next      (park_line_next),
      .image_we            (image_we),
      .image_entry         (image_we_entry),
      .drain_done          (drain_done),
      .snpwr_done          (snpwr_done),
      .done_entry          (done_entry),
      .arm_valid           (arm_valid),
      .arm_entry           (arm_entry),
      .rmw_done            (rmw_done || scrub_done),
      .rmw_entry           (scrub_done ? scrub_entry : rmw_entry),
      .pass_clear          (pass_clear),
      .pass_clear_entry    (pass_clear_entry),
      .keep_set            (keep_set),
      .keep_line_in        (keep_line),
      .walk_done           (walk_done),
      .walk_done_entry     (walk_done_entry),
      .walk_done_late      (walk_done_late),
      .walk_done_late_entry(walk_done_late_entry),
      .pin_turn_advance    (pin_turn_advance),
      .clear               (xbar.clear),
      .guard_active        (guard_active),
      .guard_released      (guard_released),
      .guard_waited_on     (guard_waited_on),
      .maint_finish        (sweep_finish),
      .maint_finish_entry  (sweep_entry),
      .wb_keep             (sweep_keep),
      .alloc_turn_ready    (alloc_turn_ready),
      .maint_ready         (maint_ready),
      .fill_busy           (fill_busy),
      .fill_line           (fill_line),
      .parked              (parked),
      .parked_line         (parked_line),
      .wb_busy             (wb_busy),
      .drain_valid         (drain_valid),
      .drain_op            (drain_op),
      .drain_entry         (drain_entry),
      .drain_way           (drain_way),
      .drain_line          (drain_line),
      .drain_take          (drain_take),
      .rp_valid            (rp_valid),
      .rp_flit             (rp_flit),
      .rp_take             (rp_take),
      .rb_free             (rb_free),
      .move_we             (move_we),
      .move_index          (move_index),
      .move_beat           (move_beat),
      .move_data           (move_data),
      .move_poison         (move_poison),
      .job_valid           (dir_if.job_valid),
      .job                 (dir_if.job),
      .job_ready           (dir_if.job_ready),
      .done_valid          (dir_if.done_valid),
      .done                (dir_if.done),
      .snoop_valid         (dir_if.data_valid),
      .snoop_data          (dir_if.data),
      .snoop_to_wb         (snoop_to_wb),
      .snoop_wb_ready      (snoop_wb_ready),
      .mem                 (mem)
  );

  // ===========================================================================
  // Sweeps
  // ===========================================================================
  iv_ras_sweep #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS (NUM_BANKS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_MSHRS (NUM_MSHRS),
      .NUM_SETS  (NUM_SETS),
      .RB_SLOTS  (RB_SLOTS),
      .TAG_W     (TAG_W)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .sweep_start   (maint.sweep_start),
      .sweep_op      (maint.sweep_op),
      .range0_lo     (maint.range0_lo),
      .range0_hi     (maint.range0_hi),
      .range1_lo     (maint.range1_lo),
      .range1_hi     (maint.range1_hi),
      .sweep_done    (maint.sweep_done),
      .pinned_valid  (maint.pinned_valid),
      .pinned_line   (maint.pinned_line),
      .sweep_valid   (sweep_valid),
      .sweep_flit    (sweep_flit),
      .sweep_take    (sweep_take),
      .scan_valid    (sweep_scan),
      .scan_tag_row  (b3_tag_row),
      .scan_tag_valid(b3_tag_valid),
      .result_valid  (sweep_result_valid),
      .result        (sweep_result),
      .result_entry  (sweep_entry),
      .result_pinned (sweep_pinned),
      .result_line   (b3_flit.line),
      .maint_ready   (maint_ready),
      .fill_busy     (fill_busy),
      .fill_line     (fill_line),
      .parked        (parked),
      .parked_line   (parked_line),
      .wb_busy       (wb_busy)
  );

  // ===========================================================================
  // Overflow allocation
  // ===========================================================================
  iv_hash_alloc #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS (NUM_BANKS)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bump        (bump),
      .alloc_valid (alloc_valid),
      .alloc_table (alloc_table),
      .alloc_done  (alloc_done),
      .alloc_ok    (alloc_ok),
      .alloc_line  (alloc_line),
      .start_valid (start_valid),
      .start_table (start_table),
      .finish_valid(finish_valid),
      .finish_table(finish_table),
      .check_table (check_table),
      .hold        (alloc_hold)
  );

  // ===========================================================================
  // Allocation order
  // ===========================================================================
  logic b3_lead;

  assign b3_lead = b3_valid && (b3_flit.op == BOP_REQ) && !b3_flit.follower;

  iv_bank_order #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .alloc_start_ticket(alloc_start_ticket),
      .finish_valid      (finish_valid),
      .hold              (order_hold),
      .b3_lead           (b3_lead),
      .b3_walk           (b3_flit.walk),
      .alloc_turn_park   (alloc_turn_park),
      .early_ticket      (early_ticket),
      .early_turn        (early_turn),
      .resolve_valid     (resolve_valid),
      .resolve_ticket    (resolve_ticket),
      .alloc_turn_ready  (alloc_turn_ready)
  );

  assign arrival_hold = alloc_hold || order_hold;

  // ===========================================================================
  // Error events
  // ===========================================================================
  // a dropped event is still counted, as a log overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic err_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  // the directory's busy mask is copied here but has no reader
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_MSHRS-1:0] dir_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dir_busy = dir_if.busy;

  iv_bank_err #(
      .BANK_INDEX(BANK_INDEX)
  ) u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_err_valid),
      .lookup_event(lookup_err_event),
      .count_valid (lookup_count_valid),
      .count_event (lookup_count_event),
      .data_valid  (data_err_valid),
      .data_event  (data_err_event),
      .hash_valid  (hash_err_valid),
      .hash_event  (hash_err_event),
      .pin_valid   (pin_if.valid && pin_if.err_valid),
      .pin_event   (pin_if.err),
      .err         (err),
      .dropped     (err_dropped)
  );

endmodule
