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

    // free entries other than the held one, with last cycle's events applied
    output logic [NUM_ENTRIES-1:0] free
);

  // The held entry is never in the free set, and the free set is empty
  // whenever no entry is held, so the table is full exactly when held_valid
  // is low. The late take and give signals reach only the held entry and two
  // event registers. The bitmap applies those events a cycle later, from
  // registers, so no late signal fans out to its 256 flops.
  localparam int GROUP = (NUM_ENTRIES >= 16) ? 16 : NUM_ENTRIES;
  localparam int NUM_GROUPS = NUM_ENTRIES / GROUP;
  localparam int LOCAL_W = $clog2(GROUP);
  localparam int GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // ---------------------------------------------------------------------------
  // Free set
  // ---------------------------------------------------------------------------
  // An entry moved into the held register last cycle leaves the bitmap now,
  // and an entry returned last cycle joins it now.
  logic [NUM_ENTRIES-1:0] bitmap;
  logic                   moved;
  logic                   returned;
  logic [    ENTRY_W-1:0] returned_index;
  logic [NUM_ENTRIES-1:0] moved_onehot;
  logic [NUM_ENTRIES-1:0] returned_onehot;

  always_comb begin
    moved_onehot                    = '0;
    moved_onehot[held_index]        = moved;
    returned_onehot                 = '0;
    returned_onehot[returned_index] = returned;
  end

  assign free = (bitmap | returned_onehot) & ~moved_onehot;

  // ---------------------------------------------------------------------------
  // Lowest free entry, two levels
  // ---------------------------------------------------------------------------
  logic [NUM_GROUPS-1:0]              group_any;
  logic [NUM_GROUPS-1:0][LOCAL_W-1:0] local_index;
  logic                               first_valid;
  logic [   ENTRY_W-1:0]              first_index;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [GROUP-1:0] bits;
    assign bits = free[g*GROUP+:GROUP];
    assign group_any[g] = |bits;

    always_comb begin
      local_index[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (bits[i]) local_index[g] = LOCAL_W'(i);
      end
    end
  end

  if (NUM_GROUPS > 1) begin : g_wide
    logic [GROUP_W-1:0] first_group;

    always_comb begin
      first_group = '0;
      for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
        if (group_any[g]) first_group = GROUP_W'(g);
      end
    end

    assign first_index = {first_group, local_index[first_group]};
  end else begin : g_narrow
    assign first_index = local_index[0];
  end

  assign first_valid = |group_any;

  // ---------------------------------------------------------------------------
  // Held entry
  // ---------------------------------------------------------------------------
  // The held entry is refilled when it is taken or empty. A returned entry
  // goes straight to the held register when nothing else can refill it, and
  // to the bitmap otherwise.
  logic               refill;
  logic               held_valid_next;
  logic [ENTRY_W-1:0] held_index_next;
  logic               moved_next;
  logic               returned_next;

  assign refill = take || !held_valid;

  always_comb begin
    held_valid_next = held_valid;
    held_index_next = held_index;
    moved_next      = 1'b0;
    returned_next   = give;
    if (refill) begin
      if (first_valid) begin
        held_valid_next = 1'b1;
        held_index_next = first_index;
        moved_next      = 1'b1;
      end else begin
        held_valid_next = give;
        returned_next   = 1'b0;
        if (give) held_index_next = give_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b1;
      held_index <= '0;
      moved      <= 1'b0;
      returned   <= 1'b0;
      bitmap     <= {{(NUM_ENTRIES - 1) {1'b1}}, 1'b0};
    end else begin
      held_valid <= held_valid_next;
      held_index <= held_index_next;
      moved      <= moved_next;
      returned   <= returned_next;
      bitmap     <= free;
    end
  end

  always_ff @(posedge clk) begin
    returned_index <= give_index;
  end

endmodule
