// -----------------------------------------------------------------------------
// iv_mem_rd_table.sv : per-bank read queue and master offers
// -----------------------------------------------------------------------------

module iv_mem_rd_table
  import iv_pkg::*;
#(
    parameter int MASTER_BIT = 3
) (
    input logic clk,
    input logic rst_n,

    // bank requests
    input logic                    rd_valid,
    input iv_mem_rd_t              rd_req,
    input logic                    promote_valid,
    input logic       [MSHR_W-1:0] promote_entry,

    // one offer per memory master
    output logic [NUM_MEM_MASTERS-1:0]                  offer_valid,
    output logic [NUM_MEM_MASTERS-1:0]                  offer_demand,
    output logic [NUM_MEM_MASTERS-1:0][     MSHR_W-1:0] offer_entry,
    output logic [NUM_MEM_MASTERS-1:0][LINE_ADDR_W-1:0] offer_line,
    input  logic [NUM_MEM_MASTERS-1:0]                  take,

    // line of an outstanding read, for error reports
    input  logic [NUM_MEM_MASTERS-1:0][     MSHR_W-1:0] lookup_entry,
    output logic [NUM_MEM_MASTERS-1:0][LINE_ADDR_W-1:0] lookup_line
);

  localparam int ENTRIES = MAX_MSHRS;

  // ---------------------------------------------------------------------------
  // Read table, one slot per transaction entry
  // ---------------------------------------------------------------------------
  // A slot is pending from the request until its read is taken by the
  // master. Its line stays valid until the entry's next request, which
  // cannot come before the fill completes, so error reports can read it.
  logic [ENTRIES-1:0]                  pending;
  logic [ENTRIES-1:0]                  prefetch;
  logic [ENTRIES-1:0]                  master;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] line;

  logic [ENTRIES-1:0]                  request_hit;
  logic [ENTRIES-1:0]                  promote_hit;
  logic [ENTRIES-1:0]                  take_hit;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      request_hit[e] = rd_valid && (rd_req.entry == MSHR_W'(e));
      promote_hit[e] = promote_valid && (promote_entry == MSHR_W'(e));
      take_hit[e]    = 1'b0;
      for (int m = 0; m < NUM_MEM_MASTERS; m++) begin
        take_hit[e] = take_hit[e] || (take[m] && offer_valid[m] && offer_entry[m] == MSHR_W'(e));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= '0;
      prefetch <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (request_hit[e]) begin
          pending[e]  <= 1'b1;
          prefetch[e] <= rd_req.prefetch && !promote_hit[e];
        end else begin
          if (take_hit[e]) pending[e] <= 1'b0;
          if (promote_hit[e]) prefetch[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (request_hit[e]) begin
        line[e]   <= rd_req.line;
        master[e] <= rd_req.line[MASTER_BIT];
      end
    end
  end

  for (genvar m = 0; m < NUM_MEM_MASTERS; m++) begin : g_lookup
    assign lookup_line[m] = line[lookup_entry[m]];
  end

  // ---------------------------------------------------------------------------
  // Offer per master
  // ---------------------------------------------------------------------------
  // The offer is a copy of one pending slot. It is refilled when empty or
  // taken, and replaced when it holds a prefetch while a demand read waits.
  // The next pick never depends on the take, which only enables the load.
  for (genvar m = 0; m < NUM_MEM_MASTERS; m++) begin : g_offer
    logic [    ENTRIES-1:0] offered;
    logic [    ENTRIES-1:0] candidates;
    logic [    ENTRIES-1:0] demand;
    logic [    ENTRIES-1:0] request;
    logic [    ENTRIES-1:0] grant;
    logic                   load;
    logic [     MSHR_W-1:0] grant_entry;
    logic [LINE_ADDR_W-1:0] grant_line;
    logic                   grant_prefetch;
    logic                   prefetch_q;

    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        offered[e] = offer_valid[m] && offer_entry[m] == MSHR_W'(e);
      end
    end

    assign candidates = pending & ~offered & (m == 0 ? ~master : master);
    assign demand     = candidates & ~prefetch;
    assign request    = (|demand) ? demand : candidates;
    assign load       = !offer_valid[m] || take[m] || (prefetch_q && (|demand));

    iv_rr_arb #(
        .N(ENTRIES)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (request),
        .grant  (grant),
        .advance(load)
    );

    always_comb begin
      grant_entry    = '0;
      grant_line     = '0;
      grant_prefetch = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        grant_entry    = grant_entry | (grant[e] ? MSHR_W'(e) : '0);
        grant_line     = grant_line | (grant[e] ? line[e] : '0);
        grant_prefetch = grant_prefetch | (grant[e] && prefetch[e] && !promote_hit[e]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        offer_valid[m] <= 1'b0;
        prefetch_q     <= 1'b0;
      end else if (load) begin
        offer_valid[m] <= |request;
        prefetch_q     <= grant_prefetch;
      end else begin
        if (promote_valid && promote_entry == offer_entry[m]) prefetch_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        offer_entry[m] <= grant_entry;
        offer_line[m]  <= grant_line;
      end
    end

    assign offer_demand[m] = offer_valid[m] && !prefetch_q;
  end

endmodule
