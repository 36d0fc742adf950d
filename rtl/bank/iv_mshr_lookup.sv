// -----------------------------------------------------------------------------
// iv_mshr_lookup.sv : table lookups for the decide stage
// -----------------------------------------------------------------------------

module iv_mshr_lookup
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_WAYS  = 16,
    parameter int NUM_MSHRS = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // the lookup reads a few fields of the shared flit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_flit_t                       b3_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [      SET_W-1:0] b2_set,
    input  logic           [LINE_ADDR_W-1:0] b2_line,
    input  logic           [LINE_ADDR_W-1:0] chain_line     [NUM_MSHRS],
    output logic           [  NUM_MSHRS-1:0] chain_match,
    input  logic           [  NUM_MSHRS-1:0] chain_valid,
    // the lookup reads a few fields of the command
    /* verilator lint_off UNUSEDSIGNAL */
    input  b3_cmd_t                          cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             entry_alloc,
    output logic                             entry_poison,
    input  logic           [  NUM_MSHRS-1:0] fill_error,
    output logic           [     MSHR_W-1:0] free_entry,
    output logic                             free_valid,
    output logic                             free_spare,
    input  iv_snoop_e                        job_kind       [NUM_MSHRS],
    input  logic           [  MAX_PORTS-1:0] job_targets    [NUM_MSHRS],
    input  logic           [LINE_ADDR_W-1:0] keep_line      [NUM_MSHRS],
    input  logic                             keep_set,
    // entries are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [     MSHR_W-1:0] keep_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [LINE_ADDR_W-1:0] keep_line_in,
    input  logic           [  NUM_MSHRS-1:0] keep_valid,
    input  entry_kind_e                      kind           [NUM_MSHRS],
    input  logic           [LINE_ADDR_W-1:0] line           [NUM_MSHRS],
    // each entry's line and chain line against the decide flit's line
    output logic           [  NUM_MSHRS-1:0] line_same,
    output logic           [  NUM_MSHRS-1:0] chain_same,
    output logic           [  NUM_MSHRS-1:0] lock_match,
    input  logic           [  NUM_MSHRS-1:0] locked,
    input  logic           [  NUM_MSHRS-1:0] lock_walker,
    input  iv_snoop_done_t                   outcome        [NUM_MSHRS],
    input  logic           [  NUM_MSHRS-1:0] outcome_valid,
    input  logic           [LINE_ADDR_W-1:0] pass_line      [NUM_MSHRS],
    input  logic           [      SET_W-1:0] pass_set       [NUM_MSHRS],
    input  logic           [  NUM_MSHRS-1:0] pass_valid,
    input  logic           [      WAY_W-1:0] pass_way       [NUM_MSHRS],
    output logic                             pf_room,
    input  logic           [      SET_W-1:0] set            [NUM_MSHRS],
    output logic                             token_done,
    output iv_snoop_job_t                    token_job,
    output logic                             token_same,
    output iv_snoop_done_t                   token_outcome,
    input  logic           [  NUM_MSHRS-1:0] valid,
    input  logic           [LINE_ADDR_W-1:0] victim_line    [NUM_MSHRS],
    input  logic           [  NUM_MSHRS-1:0] victim_valid,
    output logic                             walk_lock,
    input  logic           [      WAY_W-1:0] way            [NUM_MSHRS],
    input  logic           [  NUM_MSHRS-1:0] way_busy,
    input  logic           [  NUM_MSHRS-1:0] way_empty,
    output logic           [   NUM_WAYS-1:0] way_locked,
    output logic           [     MSHR_W-1:0] way_owner,
    output logic                             way_owner_valid,
    // small builds use fewer ways than the buffer reports
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [   MAX_WAYS-1:0] wb_way_held
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  // ===========================================================================
  // Lookups for the decide stage
  // ===========================================================================
  logic [ NUM_MSHRS-1:0] holds_way;
  logic [ENTRY_BITS-1:0] query_entry;

  assign query_entry = b3_flit.entry[ENTRY_BITS-1:0];

  // The set of every entry and pass lock is compared with the flit's set in
  // B2 and registered, because the compare fans out from every entry into the
  // way checks of decide. An entry written at the end of B2 takes the set of
  // the flit then in B3, so the compare of the two flits' sets stands in.
  logic [NUM_MSHRS-1:0] set_early;
  logic [NUM_MSHRS-1:0] set_written;
  logic [NUM_MSHRS-1:0] pass_set_early;
  logic [NUM_MSHRS-1:0] pass_set_written;
  logic                 last_same_set;
  logic [NUM_MSHRS-1:0] set_hit;
  logic [NUM_MSHRS-1:0] pass_set_hit;

  always_ff @(posedge clk) begin
    last_same_set <= b2_set == b3_flit.set;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      set_early[e]        <= set[e] == b2_set;
      pass_set_early[e]   <= pass_set[e] == b2_set;
      set_written[e]      <= cmd.valid && cmd.alloc &&
          (cmd.entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e));
      pass_set_written[e] <= cmd.valid && cmd.pass_lock &&
          (cmd.pass_entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e));
    end
  end

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_set_hit
    assign set_hit[e]      = set_written[e] ? last_same_set : set_early[e];
    assign pass_set_hit[e] = pass_set_written[e] ? last_same_set : pass_set_early[e];
  end

  // The lines are compared with the B2 flit's line and registered too, as
  // the decide flit's line would otherwise fan out to every compare. A line
  // written at the end of B2 is compared as it is written: the command's
  // line, the entry's chain line, the victim line or the hash unit's kept
  // line.
  logic [NUM_MSHRS-1:0] victim_same;
  logic [NUM_MSHRS-1:0] pass_same;
  logic [NUM_MSHRS-1:0] keep_same;
  logic                 cmd_line_next;
  logic                 victim_line_next;
  logic                 keep_line_next;

  assign cmd_line_next    = (cmd.line == b2_line);
  assign victim_line_next = (cmd.victim_line == b2_line);
  assign keep_line_next   = (keep_line_in == b2_line);

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_MSHRS; e++) begin
      line_same[e]   <= (line[e] == b2_line);
      victim_same[e] <= (victim_line[e] == b2_line);
      chain_same[e]  <= (chain_line[e] == b2_line);
      pass_same[e]   <= (pass_line[e] == b2_line);
      keep_same[e]   <= (keep_line[e] == b2_line);
      if (cmd.valid && cmd.alloc && (cmd.entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e))) begin
        line_same[e]   <= (cmd.own && cmd.kind == KIND_HASH) ? (chain_line[e] == b2_line) :
            cmd_line_next;
        victim_same[e] <= victim_line_next;
      end
      if (cmd.valid && cmd.alloc && cmd.kind == KIND_HASH && !cmd.own &&
          (cmd.entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e))) begin
        chain_same[e] <= cmd_line_next;
      end
      if (cmd.valid && cmd.pass_lock && (cmd.pass_entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e))) begin
        pass_same[e] <= cmd_line_next;
      end
      if (keep_set && (keep_entry[ENTRY_BITS-1:0] == ENTRY_BITS'(e))) begin
        keep_same[e] <= keep_line_next;
      end
    end
  end

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_holds
    assign holds_way[e] = locked[e] && kind[e] != KIND_HASH;
  end

  // A line that another walk holds other than by its chain lock: a bucket
  // its entry fills, recalls or installs, that fill's victim, its pass lock
  // or its kept bucket. Each ends without waiting for the walk to finish,
  // so a request that meets one waits on the resource list and never on the
  // walk's own list, which replays only at the end of the walk.
  //
  // The victim lock of an entry that a walk will take over counts too. A
  // hash update or flagged Probe on the entry's list converts it to HASH
  // when it replays, and a victim waiter behind it would stay on the list
  // for the whole walk.
  logic [NUM_MSHRS-1:0] walk_side;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_walk_side
    assign walk_side[e] = !(b3_flit.walk.hashing && b3_flit.walk.entry == MSHR_W'(e)) && (
        ((chain_valid[e] || lock_walker[e]) && locked[e] && victim_valid[e] && victim_same[e]) ||
        (chain_valid[e] && (
        (locked[e] && kind[e] != KIND_HASH && line_same[e] && !chain_same[e]) ||
        (pass_valid[e] && pass_same[e] && !chain_same[e]) ||
        (keep_valid[e] && keep_same[e] && !chain_same[e]))));
  end

  assign walk_lock = |walk_side;

  always_comb begin
    way_locked      = '0;
    way_owner_valid = 1'b0;
    way_owner       = '0;
    free_valid      = 1'b0;
    free_entry      = '0;
    for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
      lock_match[e] = (locked[e] && (line_same[e] || (victim_valid[e] && victim_same[e]))) ||
          (pass_valid[e] && pass_same[e]);
      chain_match[e] = (chain_valid[e] && chain_same[e]) || (keep_valid[e] && keep_same[e]);
      if ((holds_way[e] && set_hit[e]) || (pass_valid[e] && pass_set_hit[e])) begin
        way_owner_valid = 1'b1;
        way_owner       = MSHR_W'(e);
      end
      if (!valid[e] && way_empty[e] && !way_busy[e]) begin
        free_valid = 1'b1;
        free_entry = MSHR_W'(e);
      end
    end
    way_locked = wb_way_held[NUM_WAYS-1:0];
    for (int e = 0; e < NUM_MSHRS; e++) begin
      if (holds_way[e] && set_hit[e]) way_locked[way[e][WAY_BITS-1:0]] = 1'b1;
      if (pass_valid[e] && pass_set_hit[e]) way_locked[pass_way[e][WAY_BITS-1:0]] = 1'b1;
    end
  end

  // A prefetch needs at least four free entries, and a new walk two while
  // pin requests wait for their turn. Both flags are registered from the
  // count less an allocation in the same cycle, and miss only releases, so
  // they never overstate the room.
  localparam int COUNT_W = $clog2(NUM_MSHRS + 1);
  localparam int PF_SPARE = 4;
  localparam int TURN_SPARE = 2;

  logic [COUNT_W-1:0] free_count;

  always_comb begin
    free_count = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      free_count = free_count + COUNT_W'(!valid[e] && way_empty[e] && !way_busy[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_room    <= 1'b0;
      free_spare <= 1'b0;
    end else begin
      pf_room    <= 32'(free_count) >= PF_SPARE + 32'(cmd.valid && cmd.alloc);
      free_spare <= 32'(free_count) >= TURN_SPARE + 32'(cmd.valid && cmd.alloc);
    end
  end

  assign token_done        = outcome_valid[query_entry];
  assign token_job.entry   = MSHR_W'(query_entry);
  assign token_job.line    = line[query_entry];
  assign token_same        = line_same[query_entry];
  assign token_job.kind    = job_kind[query_entry];
  assign token_job.targets = job_targets[query_entry];
  assign token_outcome     = outcome[query_entry];
  assign entry_poison      = fill_error[query_entry];
  assign entry_alloc       = (kind[query_entry] == KIND_ALLOC);

endmodule
