// -----------------------------------------------------------------------------
// iv_mshr_chk.sv : line lock, wait list and write-back checks
// -----------------------------------------------------------------------------

module iv_mshr_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS  = 16,
    parameter int RB_SLOTS   = rb_slots(NUM_MSHRS),
    parameter int SLOT_DEPTH = 1 << $clog2(RB_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // transaction entries
    input logic    [  NUM_MSHRS-1:0] locked,
    input logic    [LINE_ADDR_W-1:0] line        [NUM_MSHRS],
    input logic    [  NUM_MSHRS-1:0] victim_valid,
    input logic    [LINE_ADDR_W-1:0] victim_line [NUM_MSHRS],
    input logic    [      SET_W-1:0] set         [NUM_MSHRS],
    input logic    [      WAY_W-1:0] way         [NUM_MSHRS],
    input logic    [  NUM_MSHRS-1:0] valid,
    input entry_kind_e               kind        [NUM_MSHRS],
    input logic    [  NUM_MSHRS-1:0] busy,
    input logic    [  NUM_MSHRS-1:0] pass_valid,
    input logic    [  NUM_MSHRS-1:0] chain_valid,
    input logic    [LINE_ADDR_W-1:0] chain_line  [NUM_MSHRS],
    input logic    [  NUM_MSHRS-1:0] keep_valid,
    input logic    [LINE_ADDR_W-1:0] keep_line   [NUM_MSHRS],
    input logic    [LINE_ADDR_W-1:0] pass_line   [NUM_MSHRS],
    input logic    [      SET_W-1:0] pass_set    [NUM_MSHRS],
    input logic    [      WAY_W-1:0] pass_way    [NUM_MSHRS],

    // ends of bucket pass locks
    input logic                      pass_end,
    // entry numbers are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [     MSHR_W-1:0] pass_end_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    // the checks read the allocation and list fields of the command
    /* verilator lint_off UNUSEDSIGNAL */
    input b3_cmd_t                   cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [LINE_ADDR_W-1:0] b3_line,
    // entries with a hash update or flagged Probe on their lock list
    input logic    [  NUM_MSHRS-1:0] lock_walker,

    // wait lists
    input logic     [      SLOT_DEPTH-1:0] slot_valid,
    input list_id_t                        slot_list [   SLOT_DEPTH],
    input logic     [$clog2(RB_SLOTS)-1:0] head      [2*NUM_MSHRS+4],
    input logic     [     2*NUM_MSHRS+3:0] filled,
    input logic     [              RB_W:0] rb_free,

    // replay offer
    input logic                            replay_valid,
    input logic                            replay_held,

    // write-back buffer
    input logic [ WB_ENTRIES-1:0] wb_valid,
    input logic [LINE_ADDR_W-1:0] wb_line [WB_ENTRIES],

    // handshakes
    input logic          job_valid,
    input iv_snoop_job_t job,
    input logic          job_ready,
    input logic          rd_valid,
    input iv_mem_rd_t    rd_req,
    input logic          rd_ready,
    input logic          wbq_valid,
    input iv_wb_beat_t   wbq_beat,
    input logic          wbq_ready
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  function automatic int list_number(list_id_t id);
    case (id.kind)
      LIST_LOCK:     return int'(id.index);
      LIST_WAY:      return NUM_MSHRS + int'(id.index);
      LIST_HOLD:     return 2 * NUM_MSHRS + 1;
      LIST_PIN_TURN: return 2 * NUM_MSHRS + 2;
      LIST_ORDER:    return 2 * NUM_MSHRS + 3;
      default:       return 2 * NUM_MSHRS;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // One lock per line and per way
  // ---------------------------------------------------------------------------
  // A HASH entry's line is a chain lock, which holds no way and may meet the
  // line lock of the walk's own fill or of an eviction of the head. Chain
  // locks are unique among themselves, and bucket pass locks count as line
  // and way locks.
  logic                   lock_conflict;
  logic                   way_conflict;
  logic                   chain_conflict;
  logic [NUM_MSHRS-1:0]   line_held;
  logic [NUM_MSHRS-1:0]   chain_held;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_held
    assign line_held[e]  = locked[e] && kind[e] != KIND_HASH;
    assign chain_held[e] = chain_valid[e];
  end

  always_comb begin
    lock_conflict  = 1'b0;
    way_conflict   = 1'b0;
    chain_conflict = 1'b0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      for (int f = 0; f < NUM_MSHRS; f++) begin
        if (e != f) begin
          if (line_held[e] && line_held[f] && line[e] == line[f]) lock_conflict = 1'b1;
          if (line_held[e] && locked[f] && victim_valid[f] && line[e] == victim_line[f]) begin
            lock_conflict = 1'b1;
          end
          if (locked[e] && locked[f] && victim_valid[e] && victim_valid[f] &&
              victim_line[e] == victim_line[f]) begin
            lock_conflict = 1'b1;
          end
          // the pass may start while the entry that served its bucket hands over
          if (pass_valid[e] && line_held[f] && busy[f] && pass_line[e] == line[f]) begin
            lock_conflict = 1'b1;
          end
          if (pass_valid[e] && locked[f] && victim_valid[f] && pass_line[e] == victim_line[f]) begin
            lock_conflict = 1'b1;
          end
          if (pass_valid[e] && pass_valid[f] && pass_line[e] == pass_line[f]) begin
            lock_conflict = 1'b1;
          end
          if (chain_held[e] && chain_held[f] && chain_line[e] == chain_line[f]) begin
            chain_conflict = 1'b1;
          end
          if (line_held[e] && line_held[f] && set[e] == set[f] && way[e] == way[f]) begin
            way_conflict = 1'b1;
          end
          if (pass_valid[e] && line_held[f] && busy[f] && pass_set[e] == set[f] &&
              pass_way[e] == way[f]) begin
            way_conflict = 1'b1;
          end
          if (pass_valid[e] && pass_valid[f] && pass_set[e] == pass_set[f] &&
              pass_way[e] == pass_way[f]) begin
            way_conflict = 1'b1;
          end
        end
      end
    end
  end

  // a kept bucket lock belongs to a walk in progress, and no line is kept
  // or chain-locked by two entries
  logic keep_conflict;

  always_comb begin
    keep_conflict = 1'b0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      for (int f = 0; f < NUM_MSHRS; f++) begin
        if (e != f && keep_valid[e] && keep_valid[f] && keep_line[e] == keep_line[f]) begin
          keep_conflict = 1'b1;
        end
        if (e != f && keep_valid[e] && chain_valid[f] && keep_line[e] == chain_line[f]) begin
          keep_conflict = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_keep
    a_keep_in_walk :
    assert property (@(posedge clk) disable iff (!active) keep_valid[e] |-> chain_valid[e]);
  end

  a_one_keep_per_line :
  assert property (@(posedge clk) disable iff (!active) !keep_conflict);

  a_one_chain_lock_per_line :
  assert property (@(posedge clk) disable iff (!active) !chain_conflict);

  // a bucket pass lock belongs to a HASH entry busy with its walk
  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_pass
    a_pass_lock_owner :
    assert property (@(posedge clk) disable iff (!active)
        pass_valid[e] |-> valid[e] && kind[e] == KIND_HASH && busy[e]);
  end

  // verilog_format: off
  a_pass_lock_ends_held :
  assert property (@(posedge clk) disable iff (!active)
      pass_end |-> pass_valid[pass_end_entry[$clog2(NUM_MSHRS)-1:0]]);
  // verilog_format: on

  a_one_lock_per_line :
  assert property (@(posedge clk) disable iff (!active) !lock_conflict);

  // A lock is held from its taking to its release. It ends only once its
  // work is done, its wait list is empty and no walk holds its chain, and
  // its line changes only when the entry is taken again.
  //
  // The nets used under |=> and $stable are vectors indexed by the loop
  // variable. For a |=> antecedent or a sampled argument that names only
  // loop-local nets, Verilator 5.052 keeps one sampled copy, and every
  // iteration reads the first iteration's copy.
  logic [NUM_MSHRS-1:0]                  taken;
  logic [NUM_MSHRS-1:0][LINE_ADDR_W-1:0] entry_line;

  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_lock_held
    assign taken[e]      = cmd.valid && cmd.alloc && cmd.entry[$clog2(NUM_MSHRS)-1:0] == e;
    assign entry_line[e] = line[e];

    a_lock_taken :
    assert property (@(posedge clk) disable iff (!active) taken[e] |=> locked[e] && valid[e]);

    a_lock_kept :
    assert property (@(posedge clk) disable iff (!active)
        locked[e] && !taken[e] && (busy[e] || filled[e] || chain_valid[e]) |=> locked[e]);

    // verilog_format: off
    a_lock_line_stable :
    assert property (@(posedge clk) disable iff (!active)
        locked[e] && !taken[e] |=> !locked[e] || $stable(entry_line[e]));
    // verilog_format: on

    a_lock_entry_valid :
    assert property (@(posedge clk) disable iff (!active) locked[e] |-> valid[e]);
  end

  a_one_lock_per_way :
  assert property (@(posedge clk) disable iff (!active) !way_conflict);

  // an entry in use is only converted by the head of its own lock list
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!active)
      cmd.valid && cmd.alloc && !cmd.own && valid[cmd.entry[$clog2(
      NUM_MSHRS
  )-1:0]] |-> locked[cmd.entry[$clog2(
      NUM_MSHRS
  )-1:0]] && cmd.from_list.kind == LIST_LOCK && cmd.from_list.index == cmd.entry);

  // a walk converts only the entry that holds its chain lock
  // verilog_format: off
  a_own_entry_holds_chain :
  assert property (@(posedge clk) disable iff (!active)
      cmd.valid && cmd.alloc && cmd.own |-> valid[cmd.entry[$clog2(NUM_MSHRS)-1:0]] &&
      chain_valid[cmd.entry[$clog2(NUM_MSHRS)-1:0]]);
  // verilog_format: on

  // A walk's own list replays only at the end of the walk, so only requests
  // to its head wait there, besides the walk itself at the front. A walk
  // that hands its bucket back keeps no free slot.
  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_walk_list
    logic joins;
    logic hands_back;

    assign joins = cmd.valid && cmd.push && !cmd.push_front && cmd.to_list.kind == LIST_LOCK &&
        cmd.to_list.index == MSHR_W'(e);
    assign hands_back = cmd.valid && cmd.alloc && cmd.own && cmd.kind == KIND_HASH &&
        cmd.push && cmd.entry == MSHR_W'(e);

    a_walk_list_head :
    assert property (@(posedge clk) disable iff (!active)
        joins && chain_valid[e] |-> b3_line == chain_line[e]);

    // Only requests to the entry's line join behind a walker that waits to
    // take the entry over, because they replay only after its walk.
    a_walker_list_line :
    assert property (@(posedge clk) disable iff (!active)
        joins && !chain_valid[e] && lock_walker[e] &&
        !(cmd.alloc && cmd.entry == MSHR_W'(e)) |-> b3_line == line[e]);

    a_hand_back_keeps_nothing :
    assert property (@(posedge clk) disable iff (!active) hands_back |=> ##1 !keep_valid[e]);
  end

  // ---------------------------------------------------------------------------
  // Wait lists well formed
  // ---------------------------------------------------------------------------
  logic orphan;
  int   parked;

  always_comb begin
    orphan = 1'b0;
    parked = 0;
    for (int i = 0; i < SLOT_DEPTH; i++) begin
      if (slot_valid[i]) begin
        parked++;
        // the order list is a set with no head
        if (slot_list[i].kind != LIST_ORDER && !filled[list_number(slot_list[i])]) orphan = 1'b1;
      end
    end
  end

  a_parked_on_live_list :
  assert property (@(posedge clk) disable iff (!active) !orphan);

  a_free_count :
  assert property (@(posedge clk) disable iff (!active) int'(rb_free) + parked == RB_SLOTS);

  a_unused_slots_empty :
  assert property (@(posedge clk) disable iff (!active) (slot_valid >> RB_SLOTS) == '0);

  // a replayed flit leaves its list only from the head
  a_pop_from_head :
  assert property (@(posedge clk) disable iff (!active)
      cmd.valid && cmd.pop && cmd.from_list.kind != LIST_ORDER |-> 32'(head[list_number(
      cmd.from_list
  )]) == 32'(cmd.slot));

  a_no_push_without_slot :
  assert property (@(posedge clk) disable iff (!active)
      cmd.valid && cmd.push && cmd.new_slot |-> rb_free != '0);

  // the holding register keeps only an offer that is still standing
  a_replay_held_offered :
  assert property (@(posedge clk) disable iff (!active) replay_held |-> replay_valid);

  // ---------------------------------------------------------------------------
  // Write-back buffer holds a line once
  // ---------------------------------------------------------------------------
  logic wb_twice;

  always_comb begin
    wb_twice = 1'b0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      for (int j = i + 1; j < WB_ENTRIES; j++) begin
        if (wb_valid[i] && wb_valid[j] && wb_line[i] == wb_line[j]) wb_twice = 1'b1;
      end
    end
  end

  a_wb_line_once :
  assert property (@(posedge clk) disable iff (!active) !wb_twice);

  // ---------------------------------------------------------------------------
  // Handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_job_stable :
  assert property (@(posedge clk) disable iff (!active)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!active)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_req
  ));

  a_wb_stable :
  assert property (@(posedge clk) disable iff (!active)
      wbq_valid && !wbq_ready |=> wbq_valid && $stable(
      wbq_beat
  ));

  a_wb_beats_in_order :
  assert property (@(posedge clk) disable iff (!active)
      wbq_valid && wbq_ready && !wbq_beat.last |=> wbq_valid && wbq_beat.beat && wbq_beat.last);

endmodule
