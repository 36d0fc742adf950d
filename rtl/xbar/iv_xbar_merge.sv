// -----------------------------------------------------------------------------
// iv_xbar_merge.sv : fair N-to-1 merge with registered output
// -----------------------------------------------------------------------------

module iv_xbar_merge #(
    parameter int NUM_IN = 8,
    parameter int WIDTH  = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_IN-1:0]            in_valid,
    input  logic [NUM_IN-1:0]            in_last,
    input  logic [NUM_IN-1:0][WIDTH-1:0] in_data,
    output logic [NUM_IN-1:0]            in_ready,

    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             out_ready
);

  logic              locked;
  logic [NUM_IN-1:0] lock_sel;
  logic [NUM_IN-1:0] arb_req;
  logic [NUM_IN-1:0] grant;
  logic              load_en;
  logic              fire;
  logic              fire_last;
  logic [ WIDTH-1:0] grant_data;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  // A message keeps the grant from its first beat to its last, so its beats
  // leave back to back.
  assign arb_req = locked ? (in_valid & lock_sel) : in_valid;

  iv_rr_arb #(
      .N(NUM_IN)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .grant  (grant),
      .advance(fire && fire_last)
  );

  assign load_en  = !out_valid || out_ready;
  assign in_ready = grant & {NUM_IN{load_en}};
  assign fire     = |(in_ready & in_valid);

  always_comb begin
    grant_data = '0;
    fire_last  = 1'b0;
    for (int i = 0; i < NUM_IN; i++) begin
      if (grant[i]) begin
        grant_data = grant_data | in_data[i];
        fire_last  = fire_last | in_last[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked   <= 1'b0;
      lock_sel <= '0;
    end else if (fire) begin
      locked   <= !fire_last;
      lock_sel <= grant;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (load_en) out_valid <= fire;
  end

  always_ff @(posedge clk) begin
    if (fire) out_data <= grant_data;
  end

endmodule
