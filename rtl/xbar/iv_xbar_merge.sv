// -----------------------------------------------------------------------------
// iv_xbar_merge.sv : fair N-to-1 merge with registered output
// -----------------------------------------------------------------------------

module iv_xbar_merge #(
    parameter int NUM_IN    = 8,
    parameter int WIDTH     = 32,
    // 1: the grant is chosen a cycle ahead and held in a register, so in_ready
    // does not depend on in_valid or in_data
    parameter bit GRANT_REG = 1'b0,
    // 1: a second output register takes the beat that arrives while the first
    // is stalled, so in_ready does not depend on out_ready
    parameter bit SKID      = 1'b0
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
  logic [NUM_IN-1:0] arb_req;
  logic [NUM_IN-1:0] grant;
  logic              load_en;
  logic              fire;
  logic              fire_last;
  logic [ WIDTH-1:0] grant_data;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  // Round robin from the input above the last grant. The pointer is derived
  // from a register that holds the last grant, so no input path reaches it.
  // A message keeps the grant from its first beat to its last, so its beats
  // leave back to back.
  function automatic logic [NUM_IN-1:0] rr_pick(logic [NUM_IN-1:0] req, logic [NUM_IN-1:0] above);
    logic [NUM_IN-1:0] masked_req;
    logic [NUM_IN-1:0] masked_pick;
    logic [NUM_IN-1:0] plain_pick;
    logic              seen_masked;
    logic              seen_plain;
    masked_req  = req & above;
    seen_masked = 1'b0;
    seen_plain  = 1'b0;
    for (int i = 0; i < NUM_IN; i++) begin
      masked_pick[i] = masked_req[i] && !seen_masked;
      plain_pick[i]  = req[i] && !seen_plain;
      seen_masked    = seen_masked || masked_req[i];
      seen_plain     = seen_plain || req[i];
    end
    return seen_masked ? masked_pick : plain_pick;
  endfunction

  function automatic logic [NUM_IN-1:0] above_of(logic [NUM_IN-1:0] last_grant);
    logic [NUM_IN-1:0] above;
    logic              below;
    below = 1'b0;
    for (int i = 0; i < NUM_IN; i++) begin
      above[i] = below;
      below    = below || last_grant[i];
    end
    return above;
  endfunction

  if (GRANT_REG) begin : g_grant_reg
    logic [NUM_IN-1:0] grant_q;
    logic [NUM_IN-1:0] last_grant;
    logic              keep;

    // An input that is valid stays valid until it is taken, and only the
    // granted input can be taken, so a grant picked now still finds its input
    // valid in the next cycle. The granted input is left out of the pick, so
    // after a message it waits for the next round.
    assign keep = (fire && !fire_last) || (locked && !fire) || (|(grant_q & in_valid) && !fire);
    assign arb_req = in_valid & ~grant_q;
    assign grant = grant_q;

    always_ff @(posedge clk) begin
      if (!rst_n) grant_q <= '0;
      else if (!keep) grant_q <= rr_pick(arb_req, above_of(last_grant));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) last_grant <= '0;
      else if (grant_q != '0) last_grant <= grant_q;
    end
  end else begin : g_grant_now
    logic [NUM_IN-1:0] lock_sel;

    assign arb_req = locked ? (in_valid & lock_sel) : in_valid;
    assign grant   = rr_pick(arb_req, above_of(lock_sel));

    always_ff @(posedge clk) begin
      if (!rst_n) lock_sel <= '0;
      else if (fire) lock_sel <= grant;
    end
  end

  logic accept_en;
  logic skid_valid;

  assign load_en   = !out_valid || out_ready;
  assign accept_en = SKID ? !skid_valid : load_en;
  assign in_ready  = grant & {NUM_IN{accept_en}};

  // Without the registered grant, some input is granted whenever any input
  // requests, so the transfer does not wait for the pick.
  if (GRANT_REG) begin : g_fire_reg
    assign fire = |(in_ready & in_valid);
  end else begin : g_fire_now
    assign fire = accept_en && (|arb_req);
  end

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
    if (!rst_n) locked <= 1'b0;
    else if (fire) locked <= !fire_last;
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  if (SKID) begin : g_skid
    logic [WIDTH-1:0] skid_data;

    // The skid register fills only while the output is stalled, and it empties
    // into the output register before any new input is taken.
    always_ff @(posedge clk) begin
      if (!rst_n) skid_valid <= 1'b0;
      else if (skid_valid) skid_valid <= !out_ready;
      else skid_valid <= fire && !load_en;
    end

    always_ff @(posedge clk) begin
      if (!skid_valid) skid_data <= grant_data;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) out_valid <= 1'b0;
      else if (load_en) out_valid <= skid_valid || fire;
    end

    always_ff @(posedge clk) begin
      if (load_en) out_data <= skid_valid ? skid_data : grant_data;
    end
  end else begin : g_single
    assign skid_valid = 1'b0;

    always_ff @(posedge clk) begin
      if (!rst_n) out_valid <= 1'b0;
      else if (load_en) out_valid <= fire;
    end

    // Loaded on every free cycle rather than on fire, to keep the pick out of
    // the enable of the wide data register.
    always_ff @(posedge clk) begin
      if (load_en) out_data <= grant_data;
    end
  end

endmodule
