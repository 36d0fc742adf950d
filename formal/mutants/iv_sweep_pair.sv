// -----------------------------------------------------------------------------
// iv_sweep_pair.sv : sweep step and sweep unit joined by the result
// -----------------------------------------------------------------------------

// The sweep result is driven only by the step and read only by the sweep unit.
// Between them it is a plain net through the decide stage and the bank, so
// this pair holds every place where its encoding matters. The pair's other
// connections are left as free ports, which only widens the proof.
module iv_sweep_pair
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_BANKS  = 2,
    parameter int NUM_WAYS   = 8,
    parameter int NUM_MSHRS  = 4,
    parameter int NUM_SETS   = 16,
    parameter int RB_SLOTS   = rb_slots(NUM_MSHRS),
    parameter int TAG_W      = LINE_ADDR_W - $clog2(NUM_BANKS) - $clog2(NUM_SETS)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // step inputs
    input bank_flit_t           b3_flit,
    input logic                 b3_valid,
    input logic                 hit,
    input logic [    WAY_W-1:0] hit_way,
    input logic                 hit_double,
    input logic                 locked,
    input iv_line_state_t       state,
    input logic                 applied,
    input logic                 snoop,
    input iv_snoop_e            snoop_kind,
    input logic [MAX_PORTS-1:0] snoop_targets,
    input logic                 free_valid,
    input logic [   MSHR_W-1:0] free_entry,
    input logic                 wb_free_valid,
    input logic [     WB_W-1:0] wb_free,
    input logic                 wb_holds,

    // step outputs
    output logic                 active,
    output b3_cmd_t              cmd,
    output data_op_t             data_op,
    output logic                 state_write,
    output iv_line_state_t       state_next,
    output logic                 drop,
    output logic                 keep,
    output logic                 arm,
    output logic                 finish_entry,
    output logic    [MSHR_W-1:0] entry,
    output logic                 step_scan_valid,
    output logic                 step_result_valid,
    output logic                 step_pinned,

    // sweep unit
    input  logic                   sweep_start,
    input  logic [            1:0] sweep_op,
    input  logic [LINE_ADDR_W-1:0] range0_lo,
    input  logic [LINE_ADDR_W-1:0] range0_hi,
    input  logic [LINE_ADDR_W-1:0] range1_lo,
    input  logic [LINE_ADDR_W-1:0] range1_hi,
    output logic                   sweep_done,
    output logic                   pinned_valid,
    output logic [LINE_ADDR_W-1:0] pinned_line,
    output logic                   sweep_valid,
    output bank_flit_t             sweep_flit,
    input  logic                   sweep_take,
    input  logic                          scan_valid,
    input  logic [tag_row_w(NUM_WAYS, TAG_W)-1:0] scan_tag_row,
    input  logic [          NUM_WAYS-1:0] scan_tag_valid,
    input  logic                          result_valid,
    input  logic [            MSHR_W-1:0] result_entry,
    input  logic                          result_pinned,
    input  logic [       LINE_ADDR_W-1:0] result_line,
    input  logic [ NUM_MSHRS-1:0] maint_ready,
    input  logic [ NUM_MSHRS-1:0] fill_busy,
    input  logic [LINE_ADDR_W-1:0] fill_line [NUM_MSHRS],
    input  logic [   RB_SLOTS-1:0] parked,
    input  logic [LINE_ADDR_W-1:0] parked_line [RB_SLOTS],
    input  logic [ WB_ENTRIES-1:0] wb_busy
);

  sweep_result_e result;

  iv_ras_sweep_step u_step (
      .b3_valid      (b3_valid),
      .b3_flit       (b3_flit),
      .hit           (hit),
      .hit_way       (hit_way),
      .hit_double    (hit_double),
      .locked        (locked),
      .state         (state),
      .applied       (applied),
      .snoop         (snoop),
      .snoop_kind    (snoop_kind),
      .snoop_targets (snoop_targets),
      .free_valid    (free_valid),
      .free_entry    (free_entry),
      .wb_free_valid (wb_free_valid),
      .wb_free       (wb_free),
      .wb_holds      (wb_holds),
      .active        (active),
      .cmd           (cmd),
      .data_op       (data_op),
      .state_write   (state_write),
      .state_next    (state_next),
      .drop          (drop),
      .keep          (keep),
      .arm           (arm),
      .finish_entry  (finish_entry),
      .entry         (entry),
      .scan_valid    (step_scan_valid),
      .result_valid  (step_result_valid),
      .result        (result),
      .pinned        (step_pinned)
  );

  iv_ras_sweep #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS (NUM_BANKS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_MSHRS (NUM_MSHRS),
      .NUM_SETS  (NUM_SETS),
      .RB_SLOTS  (RB_SLOTS),
      .TAG_W     (TAG_W)
  ) u_sweep (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .sweep_start    (sweep_start),
      .sweep_op       (sweep_op),
      .range0_lo      (range0_lo),
      .range0_hi      (range0_hi),
      .range1_lo      (range1_lo),
      .range1_hi      (range1_hi),
      .sweep_done     (sweep_done),
      .pinned_valid   (pinned_valid),
      .pinned_line    (pinned_line),
      .sweep_valid    (sweep_valid),
      .sweep_flit     (sweep_flit),
      .sweep_take     (sweep_take),
      .scan_valid     (scan_valid),
      .scan_tag_row   (scan_tag_row),
      .scan_tag_valid (scan_tag_valid),
      .result_valid   (result_valid),
      .result         (result),
      .result_entry   (result_entry),
      .result_pinned  (result_pinned),
      .result_line    (result_line),
      .maint_ready    (maint_ready),
      .fill_busy      (fill_busy),
      .fill_line      (fill_line),
      .parked         (parked),
      .parked_line    (parked_line),
      .wb_busy        (wb_busy)
  );

endmodule
