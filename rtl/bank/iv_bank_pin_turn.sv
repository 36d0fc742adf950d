// -----------------------------------------------------------------------------
// iv_bank_pin_turn.sv : pin request turns in acceptance order
// -----------------------------------------------------------------------------

module iv_bank_pin_turn
  import iv_pkg::*;
  import iv_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // stage B3 request
    input logic                    lead,
    input logic                    from_engine,
    input iv_opcode_e              opcode,
    input logic                    flag,
    input logic                    ticketed_in,
    input logic [PIN_TICKET_W-1:0] ticket_in,

    // the holder's pin decision commits at B3, or its probe walk ends
    // without one
    input logic pin_commit,
    input logic walk_end,

    output logic                    pin_request,
    output logic                    turn_wait,
    output logic                    ticketed,
    output logic [PIN_TICKET_W-1:0] ticket,
    output logic                    advance,
    output logic                    pending
);

  // ===========================================================================
  // Classification
  // ===========================================================================
  logic flagged;

  assign flagged = flag && ((opcode == OP_READ_SHARED) || (opcode == OP_READ_UNIQUE) ||
      (opcode == OP_PROBE));
  assign pin_request = lead && from_engine &&
      ((opcode == OP_PIN) || (opcode == OP_UNPIN) || flagged);

  // ===========================================================================
  // Ticket and serve counters
  // ===========================================================================
  logic [PIN_TICKET_W-1:0] next_ticket;
  logic [PIN_TICKET_W-1:0] serve_ticket;
  logic                    take;

  assign take     = pin_request && !ticketed_in;
  assign ticketed = ticketed_in || take;
  assign ticket   = ticketed_in ? ticket_in : next_ticket;

  // Both counters change only at the end of B3, so a request decided in the
  // next cycle already sees the advance.
  assign turn_wait = pin_request && (ticket != serve_ticket);
  assign advance   = pin_commit || walk_end;
  assign pending   = next_ticket != serve_ticket;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ticket  <= '0;
      serve_ticket <= '0;
    end else begin
      if (take) next_ticket <= next_ticket + 1'b1;
      if (advance) serve_ticket <= serve_ticket + 1'b1;
    end
  end

endmodule
