// -----------------------------------------------------------------------------
// iv_mshr_formal.sv : line-lock exclusivity and hold proofs
// -----------------------------------------------------------------------------

module iv_mshr_formal
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_WAYS  = 8,
    parameter int NUM_MSHRS = 4,
    parameter int RB_SLOTS  = rb_slots(NUM_MSHRS),
    // lines the environment may name, so that requests meet on one line
    parameter int NUM_LINES = 4,
    // 0: the decide stage keeps the lock rule; 1: it may break it, to show
    // that the exclusivity assertions can fail
    parameter bit FREE_ALLOC = 0
) (
    input logic clk,
    input logic rst_n,

    // free choices of the environment
    input b3_cmd_t                          cmd,
    input bank_flit_t                       b3_flit,
    // the line of the flit that decides in the next cycle
    input logic           [LINE_ADDR_W-1:0] b2_line,
    input iv_req_beat_t                     park_req,
    input walk_t                            park_walk,
    input logic           [LINE_ADDR_W-1:0] park_line,
    input logic                             image_we,
    input logic           [     MSHR_W-1:0] image_entry,
    input logic                             drain_done,
    input logic                             snpwr_done,
    input logic           [     MSHR_W-1:0] done_entry,
    input logic                             arm_valid,
    input logic           [     MSHR_W-1:0] arm_entry,
    input logic                             rmw_done,
    input logic           [     MSHR_W-1:0] rmw_entry,
    input logic                             pass_clear,
    input logic           [     MSHR_W-1:0] pass_clear_entry,
    input logic                             keep_set,
    input logic           [LINE_ADDR_W-1:0] keep_line_in,
    input logic                             walk_done,
    input logic           [     MSHR_W-1:0] walk_done_entry,
    input logic                             walk_done_late,
    input logic           [     MSHR_W-1:0] walk_done_late_entry,
    input logic                             pin_turn_advance,
    input logic                             maint_finish,
    input logic           [     MSHR_W-1:0] maint_finish_entry,
    input logic                             wb_keep,
    input logic           [  NUM_MSHRS-1:0] alloc_turn_ready,
    input logic                             drain_take,
    input logic                             rp_take,
    input logic                             move_we,
    input logic           [       WB_W-1:0] move_index,
    input logic                             move_beat,
    input logic           [     BEAT_W-1:0] move_data,
    input logic                             move_poison,
    input logic                             job_ready,
    input logic                             done_valid,
    input iv_snoop_done_t                   done,
    input logic                             snoop_valid,
    input iv_snoop_data_t                   snoop_data,
    input logic                             rd_ready,
    input logic                             fill_valid,
    input iv_fill_beat_t                    fill,
    input logic                             wb_ready,
    input logic                             wb_done_valid,
    input iv_wb_done_t                      wb_done,
    input logic                             pf_valid,
    input logic           [LINE_ADDR_W-1:0] pf_line
);

  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  // The solver starts from this value; nothing in the design relies on it.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Transaction table
  // ---------------------------------------------------------------------------
  logic           [  NUM_MSHRS-1:0] lock_match;
  logic           [  NUM_MSHRS-1:0] chain_match;
  logic                             free_valid;
  logic           [     MSHR_W-1:0] free_entry;
  iv_snoop_job_t                    token_job;
  logic           [LINE_ADDR_W-1:0] fill_line   [NUM_MSHRS];
  logic           [LINE_ADDR_W-1:0] parked_line [ RB_SLOTS];

  iv_bank_mem_if mem ();

  assign mem.rd_ready      = rd_ready;
  assign mem.fill_valid    = fill_valid;
  assign mem.fill          = fill;
  assign mem.wb_ready      = wb_ready;
  assign mem.wb_done_valid = wb_done_valid;
  assign mem.wb_done       = wb_done;
  assign mem.pf_valid      = pf_valid;
  assign mem.pf_line       = pf_line;

  /* verilator lint_off PINCONNECTEMPTY */
  iv_mshr #(
      .NUM_WAYS (NUM_WAYS),
      .NUM_MSHRS(NUM_MSHRS),
      .RB_SLOTS (RB_SLOTS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd                 (cmd),
      .b3_flit             (b3_flit),
      .b2_line             (b2_line),
      .lock_match          (lock_match),
      .chain_match         (chain_match),
      .way_locked          (),
      .way_owner_valid     (),
      .way_owner           (),
      .free_valid          (free_valid),
      .free_spare          (),
      .free_entry          (free_entry),
      .wb_free_valid       (),
      .wb_free             (),
      .wb_holds            (),
      .park_match          (),
      .park_list           (),
      .res_hash_match      (),
      .walk_lock           (),
      .token_done          (),
      .token_job           (token_job),
      .token_same          (),
      .token_outcome       (),
      .entry_poison        (),
      .pf_room             (),
      .entry_alloc         (),
      .park_req            (park_req),
      .park_walk           (park_walk),
      .park_line           (park_line),
      .park_line_next      (park_line == b2_line),
      .image_we            (image_we),
      .image_entry         (image_entry),
      .drain_done          (drain_done),
      .snpwr_done          (snpwr_done),
      .done_entry          (done_entry),
      .arm_valid           (arm_valid),
      .arm_entry           (arm_entry),
      .rmw_done            (rmw_done),
      .rmw_entry           (rmw_entry),
      .pass_clear          (pass_clear),
      .pass_clear_entry    (pass_clear_entry),
      .keep_set            (keep_set),
      .keep_line_in        (keep_line_in),
      .walk_done           (walk_done),
      .walk_done_entry     (walk_done_entry),
      .walk_done_late      (walk_done_late),
      .walk_done_late_entry(walk_done_late_entry),
      .pin_turn_advance    (pin_turn_advance),
      .maint_finish        (maint_finish),
      .maint_finish_entry  (maint_finish_entry),
      .wb_keep             (wb_keep),
      .alloc_turn_ready    (alloc_turn_ready),
      .maint_ready         (),
      .fill_busy           (),
      .fill_line           (fill_line),
      .parked              (),
      .parked_line         (parked_line),
      .wb_busy             (),
      .drain_valid         (),
      .drain_op            (),
      .drain_entry         (),
      .drain_way           (),
      .drain_line          (),
      .drain_take          (drain_take),
      .rp_valid            (),
      .rp_flit             (),
      .rp_take             (rp_take),
      .rb_free             (),
      .move_we             (move_we),
      .move_index          (move_index),
      .move_beat           (move_beat),
      .move_data           (move_data),
      .move_poison         (move_poison),
      .job_valid           (),
      .job                 (),
      .job_ready           (job_ready),
      .done_valid          (done_valid),
      .done                (done),
      .snoop_valid         (snoop_valid),
      .snoop_data          (snoop_data),
      .snoop_to_wb         (),
      .snoop_wb_ready      (),
      .mem                 (mem)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Entry state, by its hierarchical names
  // ---------------------------------------------------------------------------
  logic [  NUM_MSHRS-1:0]                  locked;
  logic [  NUM_MSHRS-1:0]                  valid;
  logic [  NUM_MSHRS-1:0]                  busy;
  logic [  NUM_MSHRS-1:0]                  hash_kind;
  logic [  NUM_MSHRS-1:0][LINE_ADDR_W-1:0] line;
  logic [  NUM_MSHRS-1:0]                  victim_valid;
  logic [  NUM_MSHRS-1:0][LINE_ADDR_W-1:0] victim_line;
  logic [  NUM_MSHRS-1:0]                  chain_valid;
  logic [  NUM_MSHRS-1:0][LINE_ADDR_W-1:0] chain_line;
  logic [  NUM_MSHRS-1:0]                  lock_empty;
  logic [  NUM_MSHRS-1:0]                  line_held;

  assign locked       = u_dut.locked;
  assign valid        = u_dut.valid;
  assign busy         = u_dut.busy;
  assign victim_valid = u_dut.victim_valid;
  assign chain_valid  = u_dut.chain_valid;
  assign lock_empty   = u_dut.lock_empty;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_entry
    assign hash_kind[e]   = u_dut.kind[e] == KIND_HASH;
    assign line[e]        = u_dut.line[e];
    assign victim_line[e] = u_dut.victim_line[e];
    assign chain_line[e]  = u_dut.chain_line[e];
    assign line_held[e]   = locked[e] && !hash_kind[e];
  end

  // ---------------------------------------------------------------------------
  // What the decide stage guarantees
  // ---------------------------------------------------------------------------
  logic [ENTRY_BITS-1:0] cmd_entry;
  logic [ENTRY_BITS-1:0] token_entry;
  logic [ENTRY_BITS-1:0] walk_entry;
  logic                  alloc;
  logic [ NUM_MSHRS-1:0] others;

  assign cmd_entry   = cmd.entry[ENTRY_BITS-1:0];
  assign token_entry = b3_flit.entry[ENTRY_BITS-1:0];
  assign walk_entry  = b3_flit.walk.entry[ENTRY_BITS-1:0];
  assign alloc       = cmd.valid && cmd.alloc;

  always_comb begin
    others = '1;
    others[cmd_entry] = 1'b0;
  end

  // the flit in B2 decides in the next cycle
  logic [LINE_ADDR_W-1:0] b2_line_q;
  /* verilator lint_off PROCASSINIT */
  logic                   b2_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    b2_line_q <= b2_line;
    b2_seen   <= started;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (b2_seen) assume (b3_flit.line == b2_line_q);

    // every command names the line of the flit in the decide stage
    assume (32'(b3_flit.line) < NUM_LINES && 32'(cmd.victim_line) < NUM_LINES);
    assume (cmd.line == b3_flit.line);

    if (alloc) begin
      // the entry taken: a free one, the token's own (same line) or a walk's own
      if (cmd.own)
        assume (cmd_entry == walk_entry && valid[cmd_entry] && chain_valid[cmd_entry]);
      else
        assume ((free_valid && cmd.entry == free_entry) ||
                (b3_flit.token && cmd_entry == token_entry && locked[cmd_entry] &&
                 !busy[cmd_entry] && token_job.line == b3_flit.line));

      // no other entry's lock or chain lock is on the line
      if (!FREE_ALLOC) assume (((lock_match | chain_match) & others) == '0);

      // The victim way is unlocked, so no entry holds the victim line.
      if (cmd.victim_valid) begin
        assume (cmd.victim_line != cmd.line);
        for (int e = 0; e < NUM_MSHRS; e++) begin
          if (e != 32'(cmd_entry) && locked[e])
            assume (!(line_held[e] && line[e] == cmd.victim_line) &&
                    !(victim_valid[e] && victim_line[e] == cmd.victim_line));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One lock per line
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && started) begin
      for (int e = 0; e < NUM_MSHRS; e++) begin
        for (int f = 0; f < NUM_MSHRS; f++) begin
          if (e != f) begin
            if (line_held[e] && line_held[f]) assert (line[e] != line[f]);
            if (line_held[e] && locked[f] && victim_valid[f]) assert (line[e] != victim_line[f]);
            if (locked[e] && locked[f] && victim_valid[e] && victim_valid[f])
              assert (victim_line[e] != victim_line[f]);
            if (chain_valid[e] && chain_valid[f]) assert (chain_line[e] != chain_line[f]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A lock is held from its taking to its release
  // ---------------------------------------------------------------------------
  // Previous-cycle copies: the entry's lock, line and whether it could end.
  logic [NUM_MSHRS-1:0]                  was_locked;
  logic [NUM_MSHRS-1:0]                  was_taken;
  logic [NUM_MSHRS-1:0]                  was_needed;
  logic [NUM_MSHRS-1:0][LINE_ADDR_W-1:0] was_line;
  logic                                  was_active;

  always_ff @(posedge clk) begin
    was_active <= rst_n && started;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      was_locked[e] <= locked[e];
      was_taken[e]  <= alloc && cmd_entry == ENTRY_BITS'(e);
      was_needed[e] <= busy[e] || !lock_empty[e] || chain_valid[e];
      was_line[e]   <= line[e];
    end
  end

  always_comb begin
    if (rst_n && started && was_active) begin
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (was_taken[e]) assert (locked[e] && valid[e]);
        if (was_locked[e] && !was_taken[e] && was_needed[e]) assert (locked[e]);
        if (was_locked[e] && !was_taken[e] && locked[e]) assert (line[e] == was_line[e]);
        if (locked[e]) assert (valid[e]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachable cases
  // ---------------------------------------------------------------------------
  logic two_lines;
  logic line_and_victim;
  logic two_chains;

  always_comb begin
    two_lines       = 1'b0;
    line_and_victim = 1'b0;
    two_chains      = 1'b0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      for (int f = 0; f < NUM_MSHRS; f++) begin
        if (e != f && line_held[e] && line_held[f]) two_lines = 1'b1;
        if (e != f && line_held[e] && locked[f] && victim_valid[f]) line_and_victim = 1'b1;
        if (e != f && chain_valid[e] && chain_valid[f]) two_chains = 1'b1;
      end
    end

    if (rst_n && started) begin
      cover (two_lines);
      cover (line_and_victim);
      cover (two_chains);
      cover (alloc && cmd.own && cmd.kind != KIND_HASH);
      cover (alloc && !cmd.own && b3_flit.token && cmd_entry == token_entry);
      cover (was_active && (was_locked & ~locked) != '0 && two_lines);
      cover (alloc && (lock_match & ~others) != '0);
    end
  end

endmodule
