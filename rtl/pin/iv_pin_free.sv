// -----------------------------------------------------------------------------
// iv_pin_free.sv : pin table free bitmap and held entry
// -----------------------------------------------------------------------------

module iv_pin_free #(
    parameter int NUM_ENTRIES = 256,
    parameter int ENTRY_W     = $clog2(NUM_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // the held entry is allocated
    input logic take,

    // an entry returns
    input logic               give,
    input logic [ENTRY_W-1:0] give_index,

    // next entry to allocate, picked a cycle ahead
    output logic               held_valid,
    output logic [ENTRY_W-1:0] held_index,

    // free entries other than the held one
    output logic [NUM_ENTRIES-1:0] free
);

  // The held entry is never in the bitmap, and the bitmap is empty whenever no
  // entry is held, so the table is full exactly when held_valid is low. Only
  // take and give arrive late in the cycle. The pick itself runs between
  // registers.
  localparam int GROUP = (NUM_ENTRIES >= 16) ? 16 : NUM_ENTRIES;
  localparam int NUM_GROUPS = NUM_ENTRIES / GROUP;
  localparam int LOCAL_W = $clog2(GROUP);
  localparam int GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // ---------------------------------------------------------------------------
  // Lowest free entry, two levels
  // ---------------------------------------------------------------------------
  logic [ NUM_GROUPS-1:0]              group_any;
  logic [ NUM_GROUPS-1:0]              group_first;
  logic [ NUM_GROUPS-1:0][  GROUP-1:0] local_first;
  logic [ NUM_GROUPS-1:0][LOCAL_W-1:0] local_index;
  logic [NUM_ENTRIES-1:0]              first_onehot;
  logic                                first_valid;
  logic [    ENTRY_W-1:0]              first_index;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [GROUP-1:0] bits;
    assign bits = free[g*GROUP+:GROUP];
    assign group_any[g] = |bits;

    always_comb begin
      local_first[g] = '0;
      local_index[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (bits[i]) begin
          local_first[g]    = '0;
          local_first[g][i] = 1'b1;
          local_index[g]    = LOCAL_W'(i);
        end
      end
    end
  end

  if (NUM_GROUPS > 1) begin : g_wide
    logic [GROUP_W-1:0] first_group;

    always_comb begin
      group_first = '0;
      first_group = '0;
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (group_any[g]) begin
          group_first    = '0;
          group_first[g] = 1'b1;
          first_group    = GROUP_W'(g);
        end
      end
    end

    assign first_index = {first_group, local_index[first_group]};
  end else begin : g_narrow
    assign group_first = 1'b1;
    assign first_index = local_index[0];
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_onehot
    assign first_onehot[g*GROUP+:GROUP] = group_first[g] ? local_first[g] : '0;
  end

  assign first_valid = |group_any;

  // ---------------------------------------------------------------------------
  // Held entry and bitmap
  // ---------------------------------------------------------------------------
  logic [NUM_ENTRIES-1:0] give_onehot;
  logic [NUM_ENTRIES-1:0] free_next;
  logic                   held_valid_next;
  logic [    ENTRY_W-1:0] held_index_next;

  always_comb begin
    give_onehot             = '0;
    give_onehot[give_index] = give;
  end

  always_comb begin
    free_next       = free;
    held_valid_next = held_valid;
    held_index_next = held_index;
    if (take) begin
      if (first_valid) begin
        held_index_next = first_index;
        free_next       = (free & ~first_onehot) | give_onehot;
      end else begin
        held_valid_next = give;
        held_index_next = give_index;
      end
    end else if (give) begin
      if (held_valid) begin
        free_next = free | give_onehot;
      end else begin
        held_valid_next = 1'b1;
        held_index_next = give_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b1;
      held_index <= '0;
      free       <= {{(NUM_ENTRIES - 1) {1'b1}}, 1'b0};
    end else begin
      held_valid <= held_valid_next;
      held_index <= held_index_next;
      free       <= free_next;
    end
  end

endmodule
