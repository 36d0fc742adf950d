// -----------------------------------------------------------------------------
// iv_bank_victim.sv : victim way choice and its attributes
// -----------------------------------------------------------------------------

module iv_bank_victim
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_PORTS  = 16,
    parameter int NUM_BANKS  = 8,
    parameter int NUM_WAYS   = 16,
    parameter int NUM_SETS   = 256,
    parameter int TAG_W      = 23,
    parameter int PLRU_W     = 15
) (
    input logic clk,

    iv_cfg_if.user cfg,

    // stage B2 requester, for its class mask
    input logic [SRC_W-1:0] b2_src,

    // stage B3 set contents
    input logic           [      $clog2(NUM_SETS)-1:0] set,
    input logic      [ tag_row_w(NUM_WAYS, TAG_W)-1:0] tag_row,
    input logic           [              NUM_WAYS-1:0] tag_valid,
    input iv_line_state_t                              way_state   [NUM_WAYS],
    input logic           [              NUM_WAYS-1:0] double_error,
    input logic           [                PLRU_W-1:0] plru_bits,
    input logic           [              NUM_WAYS-1:0] way_locked,

    // choice
    output logic                   victim_any,
    output logic                   widened,
    output logic [      WAY_W-1:0] victim_way,
    output logic                   victim_valid,
    output logic [LINE_ADDR_W-1:0] victim_line,
    output logic                   victim_wb,
    output logic                   victim_dirty,
    output logic                   victim_snoop,
    output logic [  MAX_PORTS-1:0] victim_targets
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int TAG_E_W = tag_entry_w(TAG_W);
  localparam logic [MAX_PORTS-1:0] ALL_PORTS = MAX_PORTS'((1 << NUM_PORTS) - 1);

  logic [NUM_WAYS-1:0] pinned;
  logic [NUM_WAYS-1:0] class_mask;
  logic [NUM_WAYS-1:0] open_ways;
  logic [NUM_WAYS-1:0] in_class;
  logic [NUM_WAYS-1:0] candidates;
  logic [NUM_WAYS-1:0] pick_from;
  logic [NUM_WAYS-1:0] victim_onehot;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_pinned
    assign pinned[w] = tag_valid[w] && way_state[w].pinned;
  end

  // The class mask is looked up a stage early to keep it off the victim path.
  logic [CLASS_W-1:0] b2_class;

  assign b2_class = (b2_src < SRC_W'(NUM_REQUESTERS)) ? cfg.req_class[b2_src] : '0;

  always_ff @(posedge clk) begin
    class_mask <= cfg.part_mask[b2_class][NUM_WAYS-1:0];
  end

  assign open_ways  = ~pinned & ~way_locked;
  assign in_class   = open_ways & class_mask;
  assign widened    = (in_class == '0) && (open_ways != '0);
  assign candidates = widened ? open_ways : in_class;
  assign pick_from  = ((candidates & ~tag_valid) != '0) ? (candidates & ~tag_valid) :
      candidates;

  iv_plru_pick #(
      .WAYS(NUM_WAYS)
  ) u_pick (
      .bits_in   (plru_bits),
      .candidates(pick_from),
      .victim    (victim_onehot),
      .any       (victim_any)
  );

  always_comb begin
    victim_way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (victim_onehot[w]) victim_way = victim_way | WAY_W'(w);
    end
  end

  // Victim attributes are formed per way and selected by the one-hot pick,
  // which is shorter than encoding the way and muxing its state. A way whose
  // state is uncorrectable is recalled from every port and written back.
  logic [ NUM_WAYS-1:0] way_wb;
  logic [ NUM_WAYS-1:0] way_dirty;
  logic [ NUM_WAYS-1:0] way_snoop;
  logic [MAX_PORTS-1:0] way_targets[NUM_WAYS];

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_victim_way
    assign way_dirty[w]   = way_state[w].dirty || double_error[w];
    assign way_wb[w]      = tag_valid[w] && (way_dirty[w] || way_state[w].exclusive);
    assign way_snoop[w]   = tag_valid[w] && (double_error[w] || way_state[w].sharers != '0);
    assign way_targets[w] = double_error[w] ? ALL_PORTS : way_state[w].sharers;
  end

  logic [TAG_W-1:0] victim_tag;

  always_comb begin
    victim_targets = '0;
    victim_tag     = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (victim_onehot[w]) begin
        victim_targets = victim_targets | way_targets[w];
        victim_tag     = victim_tag | tag_row[w*TAG_E_W+:TAG_W];
      end
    end
  end

  assign victim_valid = (victim_onehot & tag_valid) != '0;
  assign victim_wb    = (victim_onehot & way_wb) != '0;
  assign victim_dirty = (victim_onehot & way_dirty) != '0;
  assign victim_snoop = (victim_onehot & way_snoop) != '0;
  assign victim_line  = {victim_tag, set, BANK_BITS'(BANK_INDEX)};

endmodule
