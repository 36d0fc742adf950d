// -----------------------------------------------------------------------------
// iv_bank_decide_cmd.sv : B3 list actions and table command
// -----------------------------------------------------------------------------

module iv_bank_decide_cmd
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    parameter int NUM_PORTS = 16
) (
    input  action_e                       action,
    input  logic        [     MSHR_W-1:0] alloc_entry,
    input  logic                          alloc_miss,
    input  logic                          alloc_turn_park,
    input  logic                          applied,
    input  logic                          atomic_go,
    // the command reads a few fields of the shared flit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_flit_t                    b3_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [      WAY_W-1:0] b3_hit_way,
    output logic                          b3_new,
    input  logic                          b3_valid,
    input  logic                          bucket_alloc,
    output b3_cmd_t                       cmd,
    // the command reads a few fields of the directory decision
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_dir_out_t                   dir_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          held,
    input  logic                          is_lead,
    input  logic                          is_prefetch,
    input  logic                          is_req,
    input  logic                          is_scrub,
    input  logic                          own_walk,
    input  list_id_t                      park_list,
    input  logic                          park_match,
    input  list_id_t                      park_to,
    input  logic                          passes,
    input  logic                          pin_turn_wait,
    input  list_id_t                      prev_list,
    input  logic                          prev_push,
    input  logic                          prev_stay,
    input  logic                          recall,
    input  logic                          responds,
    input  logic                          scrub_go,
    input  logic                          sweep_active,
    input  b3_cmd_t                       sweep_cmd,
    input  logic                          update_alloc,
    input  logic                          update_go,
    input  logic                          victim_dirty,
    input  logic        [LINE_ADDR_W-1:0] victim_line,
    input  logic                          victim_snoop,
    input  logic        [  MAX_PORTS-1:0] victim_targets,
    input  logic                          victim_valid,
    input  logic        [      WAY_W-1:0] victim_way,
    input  logic                          victim_wb,
    output list_id_t                      wait_list,
    input  logic        [       WB_W-1:0] wb_free,
    input  logic                          yield
);

  localparam logic [MAX_PORTS-1:0] ALL_PORTS = MAX_PORTS'((1 << NUM_PORTS) - 1);

  // ---------------------------------------------------------------------------
  // Transaction table command
  // ---------------------------------------------------------------------------
  logic waits;
  logic stays;

  always_comb begin
    waits     = is_lead && !responds && !passes && !atomic_go && !update_go && !is_prefetch;
    wait_list = park_to;
    if (is_req && b3_flit.follower) begin
      waits     = prev_push || prev_stay;
      wait_list = prev_list;
    end else if (action == ACT_COHERENT || action == ACT_FILL || action == ACT_ALLOC) begin
      wait_list = '{kind: LIST_LOCK, index: alloc_entry};
    end
  end

  // A replayed flit that waits again on its own list keeps its place, unless
  // it waits for an older request to its line that was queued behind it
  // there. It then moves to the tail, behind that request.
  logic requeue;

  assign requeue = (action == ACT_PARK) && park_match && b3_flit.replay && !held &&
      !pin_turn_wait && (park_list == b3_flit.list);

  // A follower repeats what its first flit did. The resource list is served
  // from its head, so a head that must wait again goes to the tail, behind
  // requests that the freed resource may suit.
  assign stays = b3_flit.follower ? prev_stay :
      (waits && b3_flit.replay && (wait_list == b3_flit.list) && !requeue &&
      (wait_list.kind != LIST_RES));

  always_comb begin
    cmd = '0;

    // list actions
    // a scrub step is valid, but takes an entry only when it goes ahead
    cmd.valid             = is_req || is_scrub;
    cmd.from_list         = b3_flit.list;
    cmd.to_list           = wait_list;
    cmd.slot              = b3_flit.slot;
    cmd.new_slot          = !b3_flit.replay;
    cmd.slot_valid_replay = b3_flit.replay;
    cmd.stay              = is_req && stays;
    cmd.pop               = is_req && b3_flit.replay && !stays;
    cmd.push              = is_req && waits && !stays;
    cmd.push_new          = is_req && waits && !b3_flit.replay;
    cmd.push_front        = own_walk && (action == ACT_COHERENT || action == ACT_FILL ||
        action == ACT_ALLOC || alloc_turn_park);
    cmd.release_list      = is_req && b3_flit.replay && b3_flit.last_flit;

    // entry
    cmd.alloc = (action == ACT_COHERENT) || (action == ACT_FILL) || (action == ACT_ATOMIC) ||
        update_go || bucket_alloc || (action == ACT_MERGE) || yield || scrub_go;
    cmd.own   = own_walk;
    cmd.entry = alloc_entry;
    if (action == ACT_FILL) cmd.kind = KIND_FILL;
    else if (action == ACT_ATOMIC) cmd.kind = KIND_ATOMIC;
    else if (update_go || yield) cmd.kind = KIND_HASH;
    else if (bucket_alloc) cmd.kind = KIND_ALLOC;
    else if (action == ACT_MERGE) cmd.kind = KIND_IO;
    else if (scrub_go) cmd.kind = KIND_MAINT;
    else cmd.kind = KIND_COHERENT;

    // line, victim and snoop job
    cmd.line = b3_flit.line;
    cmd.set = b3_flit.set;
    cmd.way = (action == ACT_FILL || alloc_miss) ? victim_way : b3_hit_way;
    cmd.victim_valid = (action == ACT_FILL || alloc_miss) && victim_valid;
    cmd.victim_line = victim_line;
    cmd.job = (action == ACT_COHERENT) || ((action == ACT_FILL || alloc_miss) && victim_snoop);
    cmd.job_kind = (action == ACT_FILL || alloc_miss || recall) ? SNP_INVALIDATE :
        dir_out.snoop_kind;
    cmd.job_targets = (action == ACT_FILL || alloc_miss) ? victim_targets :
        (recall ? ALL_PORTS : dir_out.targets);
    cmd.wb_alloc = (action == ACT_FILL || alloc_miss) && victim_wb;
    cmd.arm_later = (action == ACT_FILL) || alloc_miss;
    cmd.wb = wb_free;
    cmd.wb_dirty = victim_dirty;

    // job outcome and bucket pass lock
    cmd.consume_done = applied && (action == ACT_RESPOND || action == ACT_COHERENT ||
        action == ACT_PASS || action == ACT_ATOMIC || action == ACT_UPDATE ||
        action == ACT_ALLOC || action == ACT_MERGE || yield);
    cmd.pass_lock    = update_go;
    cmd.pass_entry   = update_alloc ? alloc_entry : b3_flit.walk.entry;
    cmd.pass_way     = b3_hit_way;
    cmd.prefetch     = is_prefetch;

    // a sweep step brings its own command
    if (sweep_active) cmd = sweep_cmd;
  end

  assign b3_new = b3_valid && b3_flit.new_slot;

endmodule
