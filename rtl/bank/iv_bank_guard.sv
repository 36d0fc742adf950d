// -----------------------------------------------------------------------------
// iv_bank_guard.sv : lines read by Probes ahead of their turn
// -----------------------------------------------------------------------------

module iv_bank_guard
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_PORTS = 16
) (
    input logic clk,
    input logic rst_n,

    // a Probe reads its bucket at decide while its port has not cleared it,
    // or while an older guard holds the line
    input  logic                   take_valid,
    input  logic [LINE_ADDR_W-1:0] take_line,
    input  logic [     PORT_W-1:0] take_port,
    input  logic [       ID_W-1:0] take_id,
    input  logic                   take_clear,
    input  logic                   take_after,
    output logic                   room,

    // the line of the flit behind the decide flit, which the guards are
    // compared with a cycle ahead, and the decide flit's match
    input  logic [LINE_ADDR_W-1:0] next_line,
    output logic                   hit,
    output logic [    GUARD_W-1:0] hit_slot,

    // a hash answer pushed, and whether its notice waits for older guards
    input  logic              push_valid,
    input  logic [PORT_W-1:0] push_port,
    input  logic [  ID_W-1:0] push_id,
    output logic              push_held,

    // a notice owed to a Probe whose older guards have ended, sent when the
    // answer notices leave a cycle free
    output logic              owed_valid,
    output logic [PORT_W-1:0] owed_port,
    output logic [  ID_W-1:0] owed_id,
    input  logic              owed_take,

    // slots named by requests that wait on the order list
    input logic [GUARD_SLOTS-1:0] waited_on,

    // every port's hash operations clear to take effect
    input logic [MAX_PORTS-1:0][NUM_IDS-1:0] clear,

    // guards in force, and a guard ended in the previous cycle
    output logic [GUARD_SLOTS-1:0] active,
    output logic                   released
);

  logic [LINE_ADDR_W-1:0] line    [GUARD_SLOTS];
  logic [     PORT_W-1:0] port    [GUARD_SLOTS];
  logic [       ID_W-1:0] id      [GUARD_SLOTS];
  logic [GUARD_SLOTS-1:0] behind  [GUARD_SLOTS];
  logic [GUARD_SLOTS-1:0] cleared;
  logic [GUARD_SLOTS-1:0] owed;
  logic [GUARD_SLOTS-1:0] seen_clear;
  logic [GUARD_SLOTS-1:0] waiting;
  logic [GUARD_SLOTS-1:0] ending;
  logic [GUARD_SLOTS-1:0] usable;
  logic [GUARD_SLOTS-1:0] match;
  logic [GUARD_SLOTS-1:0] pushed;
  logic [GUARD_SLOTS-1:0] take_now;
  logic [GUARD_SLOTS-1:0] owed_pick;
  logic [    GUARD_W-1:0] free_slot;

  // ===========================================================================
  // Allocation
  // ===========================================================================
  // A slot that a waiter still names is not given out again, so the waiter
  // is launched by the end of the guard it parked behind.
  assign usable = ~active & ~waited_on;

  always_comb begin
    free_slot = '0;
    for (int s = GUARD_SLOTS - 1; s >= 0; s--) begin
      if (usable[s]) free_slot = GUARD_W'(s);
    end
  end

  assign room = |usable;

  always_comb begin
    take_now = '0;
    if (take_valid) take_now[free_slot] = 1'b1;
  end

  // ===========================================================================
  // Match
  // ===========================================================================
  // Each guard's line is compared with the line of the flit behind and
  // registered. A guard taken now holds the decide flit's line.
  logic [GUARD_SLOTS-1:0] line_same;
  logic                   take_line_next;

  assign take_line_next = (take_line == next_line);

  always_ff @(posedge clk) begin
    for (int s = 0; s < GUARD_SLOTS; s++) begin
      line_same[s] <= take_now[s] ? take_line_next : (line[s] == next_line);
    end
  end

  always_comb begin
    hit      = 1'b0;
    hit_slot = '0;
    for (int s = GUARD_SLOTS - 1; s >= 0; s--) begin
      match[s] = active[s] && line_same[s];
      if (match[s]) begin
        hit      = 1'b1;
        hit_slot = GUARD_W'(s);
      end
    end
  end

  // ===========================================================================
  // End of a guard
  // ===========================================================================
  // A guard ends once its Probe has shown clear and every older guard of the
  // line has ended, because the Probe takes effect after the older ones. The
  // port keeps a Probe open until it has shown clear, so the compare never
  // misses it. Only the ports of the build are decoded.
  always_comb begin
    for (int s = 0; s < GUARD_SLOTS; s++) begin
      seen_clear[s] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port[s] == PORT_W'(p)) seen_clear[s] = clear[p][id[s]];
      end
      waiting[s] = (behind[s] & active) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ending <= '0;
    else ending <= active & cleared & ~waiting & ~owed & ~take_now;
  end

  // ===========================================================================
  // Notices held back
  // ===========================================================================
  // A Probe behind an older guard must not settle before that guard ends. Its
  // answer carries a flag that keeps the port from settling it, and its
  // notice is owed until the older guards have ended.
  always_comb begin
    push_held = 1'b0;
    for (int s = 0; s < GUARD_SLOTS; s++) begin
      pushed[s] = push_valid && active[s] && waiting[s] && (port[s] == push_port) &&
          (id[s] == push_id);
      if (pushed[s]) push_held = 1'b1;
    end
  end

  always_comb begin
    owed_pick  = '0;
    owed_valid = 1'b0;
    owed_port  = '0;
    owed_id    = '0;
    for (int s = GUARD_SLOTS - 1; s >= 0; s--) begin
      if (owed[s] && !waiting[s]) begin
        owed_pick  = '0;
        owed_pick[s] = 1'b1;
        owed_valid = 1'b1;
        owed_port  = port[s];
        owed_id    = id[s];
      end
    end
  end

  // ===========================================================================
  // Slots
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= '0;
      cleared  <= '0;
      owed     <= '0;
      released <= 1'b0;
    end else begin
      for (int s = 0; s < GUARD_SLOTS; s++) begin
        if (take_now[s]) begin
          active[s]  <= 1'b1;
          cleared[s] <= take_clear;
          owed[s]    <= 1'b0;
        end else begin
          if (ending[s]) active[s] <= 1'b0;
          if (active[s] && seen_clear[s]) cleared[s] <= 1'b1;
          if (pushed[s]) owed[s] <= 1'b1;
          else if (owed_take && owed_pick[s]) owed[s] <= 1'b0;
        end
      end
      released <= |(ending & active);
    end
  end

  // An ended guard leaves every list of older guards before its slot can be
  // given out again.
  always_ff @(posedge clk) begin
    for (int s = 0; s < GUARD_SLOTS; s++) begin
      if (!rst_n) behind[s] <= '0;
      else if (take_now[s]) behind[s] <= take_after ? (match & ~(ending & active)) : '0;
      else behind[s] <= behind[s] & ~(ending & active);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < GUARD_SLOTS; s++) begin
      if (take_now[s]) begin
        line[s] <= take_line;
        port[s] <= take_port;
        id[s]   <= take_id;
      end
    end
  end

endmodule
