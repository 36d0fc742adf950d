// -----------------------------------------------------------------------------
// iv_port_chk.sv : engine port assertions
// -----------------------------------------------------------------------------

module iv_port_chk
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int SLOTS     = REQ_CREDITS
) (
    input logic clk,
    input logic rst_n,
    input logic block_ready,

    // credits and buffers
    input logic                       eng_req_credit,
    input logic [$clog2(SLOTS+1)-1:0] engine_credits,
    input logic [$clog2(SLOTS+1)-1:0] return_pending,
    input logic [$clog2(SLOTS+1)-1:0] local_count,
    input logic [          SLOTS-1:0] slot_busy,
    input logic                       take,
    input logic                       alloc_possible,
    input logic                       local_overflow,
    input logic [        NUM_IDS-1:0] id_in_use,

    // requests to the crossbar
    input logic         [NUM_BANKS-1:0] req_valid,
    input iv_req_beat_t [NUM_BANKS-1:0] req_beat,
    input logic         [NUM_BANKS-1:0] req_ready,
    input logic         [NUM_BANKS-1:0] delivered,

    // responses
    input logic                      rsp_valid,
    input iv_rsp_beat_t              rsp_beat,
    input logic                      rsp_ready,
    input logic                      eng_rsp_valid,
    input logic                      eng_rsp_ready,
    input logic         [  ID_W-1:0] eng_rsp_id,
    input logic                      eng_rsp_last,
    input logic         [BEAT_W-1:0] eng_rsp_data,

    // snoops and answers
    input logic                               snp_valid,
    input iv_snp_msg_t                        snp,
    input logic                               snp_ready,
    input logic                               eng_snp_valid,
    input logic                               eng_snp_ready,
    input logic                               eng_snp_kind,
    input logic             [LINE_ADDR_W-1:0] eng_snp_line,
    input logic                               eng_snpr_valid,
    input logic                               eng_snpr_ready,
    input logic             [LINE_ADDR_W-1:0] eng_snpr_line,
    input logic             [     MESI_W-1:0] eng_snpr_state,
    input logic                               eng_snpr_last,
    input logic                               snpr_valid,
    input iv_snp_rsp_beat_t                   snpr_beat,
    input logic                               snpr_ready
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int SUM_W = $clog2(SLOTS + 1) + 3;

  logic [SUM_W-1:0] credits_held;

  always_comb begin
    credits_held = SUM_W'(engine_credits) + SUM_W'(return_pending) + SUM_W'(local_count);
    for (int i = 0; i < SLOTS; i++) credits_held = credits_held + SUM_W'(slot_busy[i]);
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  a_credits_engine :
  assert property (@(posedge clk) disable iff (!active) engine_credits <= ($clog2(
      SLOTS + 1
  ))'(SLOTS));

  a_credits_total :
  assert property (@(posedge clk) disable iff (!active) credits_held <= SUM_W'(SLOTS));

  a_credit_after_ready :
  assert property (@(posedge clk) disable iff (!active) !block_ready |-> !eng_req_credit);

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  a_slot_free_on_take :
  assert property (@(posedge clk) disable iff (!active) take |-> alloc_possible);

  a_local_queue_room :
  assert property (@(posedge clk) disable iff (!active) !local_overflow);

  // ---------------------------------------------------------------------------
  // Request IDs
  // ---------------------------------------------------------------------------
  a_rsp_id_in_use :
  assert property (@(posedge clk) disable iff (!active)
      rsp_valid && rsp_ready |-> id_in_use[rsp_beat.id]);

  a_eng_rsp_id_in_use :
  assert property (@(posedge clk) disable iff (!active)
      eng_rsp_valid && eng_rsp_ready |-> id_in_use[eng_rsp_id]);

  a_delivered_single :
  assert property (@(posedge clk) disable iff (!active) $onehot0(delivered));

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  // Each hold is compared with a registered copy of the cycle before and
  // judged one edge later, only while the checker is active at the hold's
  // start, in the next cycle and on the judging edge. Both simulators then read
  // sampled values only. Verilator samples a $past argument or a |=> antecedent
  // that names only generate-loop nets once for the whole loop, and it reads a
  // disable iff before the edge's updates where the simulator reads it after.
  logic               [NUM_BANKS-1:0] req_held_q;
  logic               [NUM_BANKS-1:0] req_first_q;
  iv_req_beat_t       [NUM_BANKS-1:0] req_beat_q;
  logic                               rsp_held_q;
  iv_rsp_beat_t                       rsp_beat_q;
  logic                               eng_rsp_held_q;
  logic                    [ID_W-1:0] eng_rsp_id_q;
  logic                               eng_rsp_last_q;
  logic                  [BEAT_W-1:0] eng_rsp_data_q;
  logic                               snp_held_q;
  iv_snp_msg_t                        snp_q;
  logic                               eng_snp_held_q;
  logic                               eng_snp_kind_q;
  logic             [LINE_ADDR_W-1:0] eng_snp_line_q;
  logic                               eng_snpr_held_q;
  logic             [LINE_ADDR_W-1:0] eng_snpr_line_q;
  logic                  [MESI_W-1:0] eng_snpr_state_q;
  logic                               eng_snpr_last_q;
  logic                               snpr_held_q;
  logic                               snpr_first_q;
  iv_snp_rsp_beat_t                   snpr_beat_q;

  always_ff @(posedge clk) begin
    req_held_q       <= {NUM_BANKS{active}} & req_valid & ~req_ready;
    rsp_held_q       <= active && rsp_valid && !rsp_ready;
    eng_rsp_held_q   <= active && eng_rsp_valid && !eng_rsp_ready;
    snp_held_q       <= active && snp_valid && !snp_ready;
    eng_snp_held_q   <= active && eng_snp_valid && !eng_snp_ready;
    eng_snpr_held_q  <= active && eng_snpr_valid && !eng_snpr_ready;
    snpr_held_q      <= active && snpr_valid && !snpr_ready;
    snpr_first_q     <= active && snpr_valid && snpr_ready && !snpr_beat.last;
    for (int b = 0; b < NUM_BANKS; b++) begin
      req_first_q[b] <= active && req_valid[b] && req_ready[b] && !req_beat[b].last;
    end

    req_beat_q       <= req_beat;
    rsp_beat_q       <= rsp_beat;
    eng_rsp_id_q     <= eng_rsp_id;
    eng_rsp_last_q   <= eng_rsp_last;
    eng_rsp_data_q   <= eng_rsp_data;
    snp_q            <= snp;
    eng_snp_kind_q   <= eng_snp_kind;
    eng_snp_line_q   <= eng_snp_line;
    eng_snpr_line_q  <= eng_snpr_line;
    eng_snpr_state_q <= eng_snpr_state;
    eng_snpr_last_q  <= eng_snpr_last;
    snpr_beat_q      <= snpr_beat;
  end

  // holds kept in this cycle, the second WriteBack beat right behind the first
  logic [NUM_BANKS-1:0] req_kept;
  logic [NUM_BANKS-1:0] req_second;
  logic                 rsp_kept;
  logic                 eng_rsp_kept;
  logic                 snp_kept;
  logic                 eng_snp_kept;
  logic                 eng_snpr_kept;
  logic                 snpr_kept;
  logic                 snpr_second;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      req_kept[b]   = !req_held_q[b] || (req_valid[b] && (req_beat[b] === req_beat_q[b]));
      req_second[b] = !req_first_q[b] || (req_valid[b] && req_beat[b].beat);
    end
    rsp_kept      = !rsp_held_q || (rsp_valid && (rsp_beat === rsp_beat_q));
    eng_rsp_kept  = !eng_rsp_held_q || (eng_rsp_valid && (eng_rsp_id === eng_rsp_id_q) &&
                    (eng_rsp_last === eng_rsp_last_q) && (eng_rsp_data === eng_rsp_data_q));
    snp_kept      = !snp_held_q || (snp_valid && (snp === snp_q));
    eng_snp_kept  = !eng_snp_held_q || (eng_snp_valid && (eng_snp_kind === eng_snp_kind_q) &&
                    (eng_snp_line === eng_snp_line_q));
    eng_snpr_kept = !eng_snpr_held_q || (eng_snpr_valid && (eng_snpr_line === eng_snpr_line_q) &&
                    (eng_snpr_state === eng_snpr_state_q) && (eng_snpr_last === eng_snpr_last_q));
    snpr_kept     = !snpr_held_q || (snpr_valid && (snpr_beat === snpr_beat_q));
    snpr_second   = !snpr_first_q || (snpr_valid && snpr_beat.beat);
  end

  // broken holds, judged at the next edge
  logic [NUM_BANKS-1:0] req_broken_q;
  logic [NUM_BANKS-1:0] req_second_broken_q;
  logic                 rsp_broken_q;
  logic                 eng_rsp_broken_q;
  logic                 snp_broken_q;
  logic                 eng_snp_broken_q;
  logic                 eng_snpr_broken_q;
  logic                 snpr_broken_q;
  logic                 snpr_second_broken_q;

  always_ff @(posedge clk) begin
    req_broken_q         <= {NUM_BANKS{active}} & ~req_kept;
    req_second_broken_q  <= {NUM_BANKS{active}} & ~req_second;
    rsp_broken_q         <= active && !rsp_kept;
    eng_rsp_broken_q     <= active && !eng_rsp_kept;
    snp_broken_q         <= active && !snp_kept;
    eng_snp_broken_q     <= active && !eng_snp_kept;
    eng_snpr_broken_q    <= active && !eng_snpr_kept;
    snpr_broken_q        <= active && !snpr_kept;
    snpr_second_broken_q <= active && !snpr_second;
  end

  a_req_stable :
  assert property (@(posedge clk) active |-> req_broken_q == '0);

  a_req_second_beat :
  assert property (@(posedge clk) active |-> req_second_broken_q == '0);

  a_rsp_stable :
  assert property (@(posedge clk) active |-> !rsp_broken_q);

  a_eng_rsp_stable :
  assert property (@(posedge clk) active |-> !eng_rsp_broken_q);

  a_snp_stable :
  assert property (@(posedge clk) active |-> !snp_broken_q);

  a_eng_snp_stable :
  assert property (@(posedge clk) active |-> !eng_snp_broken_q);

  a_eng_snpr_stable :
  assert property (@(posedge clk) active |-> !eng_snpr_broken_q);

  a_snpr_stable :
  assert property (@(posedge clk) active |-> !snpr_broken_q);

  a_snpr_second_beat :
  assert property (@(posedge clk) active |-> !snpr_second_broken_q);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_credits_all_out :
  cover property (@(posedge clk) disable iff (!active) engine_credits == ($clog2(
      SLOTS + 1
  ))'(SLOTS));

  c_slots_full :
  cover property (@(posedge clk) disable iff (!active) &slot_busy);

  c_req_blocked :
  cover property (@(posedge clk) disable iff (!active) |(req_valid & ~req_ready));

endmodule
