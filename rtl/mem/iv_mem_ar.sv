// -----------------------------------------------------------------------------
// iv_mem_ar.sv : read address channel of one memory master
// -----------------------------------------------------------------------------

module iv_mem_ar
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    // one offer per bank
    input  logic [NUM_BANKS-1:0]                  offer_valid,
    input  logic [NUM_BANKS-1:0]                  offer_demand,
    input  logic [NUM_BANKS-1:0][     MSHR_W-1:0] offer_entry,
    input  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] offer_line,
    output logic [NUM_BANKS-1:0]                  take,

    // AXI read address
    output logic                  arvalid,
    input  logic                  arready,
    output logic [M_AXI_ID_W-1:0] arid,
    output logic [    ADDR_W-1:0] araddr
);

  logic [  NUM_BANKS-1:0] request;
  logic [  NUM_BANKS-1:0] grant;
  logic                   load;
  logic [ M_AXI_ID_W-1:0] grant_id;
  logic [LINE_ADDR_W-1:0] grant_line;

  // ---------------------------------------------------------------------------
  // Demand offers first, round robin over banks
  // ---------------------------------------------------------------------------
  assign request = (|offer_demand) ? offer_demand : offer_valid;
  assign load    = !arvalid || arready;
  assign take    = load ? grant : '0;

  iv_rr_arb #(
      .N(NUM_BANKS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .grant  (grant),
      .advance(load)
  );

  always_comb begin
    grant_id   = '0;
    grant_line = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (grant[b]) begin
        grant_id   = grant_id | M_AXI_ID_W'({BANK_W'(b), offer_entry[b]});
        grant_line = grant_line | offer_line[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) arvalid <= 1'b0;
    else if (load) arvalid <= |request;
  end

  always_ff @(posedge clk) begin
    if (load && (|request)) begin
      arid   <= grant_id;
      araddr <= {grant_line, LINE_OFF_W'(0)};
    end
  end

endmodule
