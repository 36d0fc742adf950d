// -----------------------------------------------------------------------------
// iv_xbar_snp.sv : snoop multicast from banks to engine ports
// -----------------------------------------------------------------------------

module iv_xbar_snp
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic        [NUM_BANKS-1:0] bank_valid,
    input  iv_snp_req_t [NUM_BANKS-1:0] bank_req,
    output logic        [NUM_BANKS-1:0] bank_ready,

    output logic        [NUM_PORTS-1:0] port_valid,
    output iv_snp_msg_t [NUM_PORTS-1:0] port_msg,
    input  logic        [NUM_PORTS-1:0] port_ready,

    // per bank, the held snoop and the ports that load it this cycle
    output logic        [NUM_BANKS-1:0]                held_valid,
    output iv_snp_req_t [NUM_BANKS-1:0]                held_req,
    output logic        [NUM_BANKS-1:0]                held_done,
    output logic        [NUM_BANKS-1:0][NUM_PORTS-1:0] take
);

  localparam int MSG_W = $bits(iv_snp_msg_t);

  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] targets;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] taken;
  logic [NUM_BANKS-1:0][    MSG_W-1:0] bank_msg;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] want_by_port;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] take_by_port;

  // ---------------------------------------------------------------------------
  // Per-bank multicast state
  // ---------------------------------------------------------------------------
  // The bank's snoop is first loaded into a hold register, so bank_ready is a
  // register output and never depends on the bank's own valid or on the port
  // arbiters. A bank can start one snoop every two cycles.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    iv_snp_msg_t msg;

    assign bank_ready[b] = !held_valid[b];

    always_ff @(posedge clk) begin
      if (!rst_n) held_valid[b] <= 1'b0;
      else if (held_valid[b]) held_valid[b] <= !held_done[b];
      else held_valid[b] <= bank_valid[b];
    end

    always_ff @(posedge clk) begin
      if (!held_valid[b]) held_req[b] <= bank_req[b];
    end

    assign targets[b]   = held_req[b].targets[NUM_PORTS-1:0];
    assign msg.bank     = BANK_W'(b);
    assign msg.line     = held_req[b].line;
    assign msg.kind     = held_req[b].kind;
    assign bank_msg[b]  = msg;

    // The snoop leaves the hold register in the cycle its last target loads it.
    assign held_done[b] = held_valid[b] && ((targets[b] & ~taken[b] & ~take[b]) == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) taken[b] <= '0;
      else if (held_done[b]) taken[b] <= '0;
      else taken[b] <= taken[b] | take[b];
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cross
      assign want_by_port[p][b] = held_valid[b] && targets[b][p] && !taken[b][p];
      assign take[b][p]         = take_by_port[p][b];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-port merge
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [MSG_W-1:0] out_data;

    iv_xbar_merge #(
        .NUM_IN(NUM_BANKS),
        .WIDTH (MSG_W)
    ) u_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (want_by_port[p]),
        .in_last  ({NUM_BANKS{1'b1}}),
        .in_data  (bank_msg),
        .in_ready (take_by_port[p]),
        .out_valid(port_valid[p]),
        .out_data (out_data),
        .out_ready(port_ready[p])
    );

    assign port_msg[p] = iv_snp_msg_t'(out_data);
  end

endmodule
